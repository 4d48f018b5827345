// Assertions bound to the variable-node update.
module lbv_vnu_chk
  import lbv_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    eng_vnu_leg_load,
    input logic                    eng_vnu_rd_valid,
    input logic                    eng_vnu_first_iter,
    input osd_pass_e               eng_vnu_pass,
    input logic                    eng_vnu_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the starts and dones are checked
    input sweep_cmd_t              eng_vnu_sweep,
    input sweep_status_t           vnu_eng_sweep,
    input osd_step_t               eng_vnu_osd,
    input osd_step_status_t        vnu_eng_osd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    sweep_active,
    input logic                    sweep_wr_en,
    input logic                    sweep_wr_next_en,
    input logic                    cnp_vnu_valid,
    input lane_rd_t [NumBanks-1:0] vnu_rdn_bank,
    input logic                    vnu_pg_rd_en,
    input llr_t     [NumBanks-1:0] pg_vnu_rd_prior,
    input logic                    vnu_sol_wr_en,
    input logic                    osd_active,
    input osd_pass_e               pipe_vnu_wr_pass,
    input logic   [NumBanks-1:0]   vnu_pm_wr_en,
    input post_word_t [NumBanks-1:0] vnu_pm_wr_data,
    input logic   [NumBanks-1:0]   osd_wr_en,
    input logic                    vnu_osd_col_valid,
    input logic                    osd_vnu_flip_valid
);

  // Sweeps in flight, counted from start to done.
  logic sweep_busy;
  logic clear_busy;
  logic walk_busy;
  logic flip_open;
  logic [2:0] pass_line;  // passes among the reads of the last three cycles

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_busy <= 1'b0;
    else if (eng_vnu_sweep.start) sweep_busy <= 1'b1;
    else if (vnu_eng_sweep.done) sweep_busy <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_busy <= 1'b0;
      walk_busy  <= 1'b0;
      flip_open  <= 1'b0;
      pass_line  <= '0;
    end else begin
      if (eng_vnu_osd.clear_start) clear_busy <= 1'b1;
      else if (vnu_eng_osd.clear_done) clear_busy <= 1'b0;
      if (eng_vnu_osd.walk_start) walk_busy <= 1'b1;
      else if (vnu_eng_osd.walk_done) walk_busy <= 1'b0;
      if (eng_vnu_osd.flip_start) flip_open <= 1'b1;
      else if (eng_vnu_sweep.start || eng_vnu_osd.clear_start || eng_vnu_osd.walk_start) flip_open <= 1'b0;
      pass_line <= {pass_line[1:0], eng_vnu_rd_valid && (eng_vnu_pass != PassNone)};
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // the disable condition samples the asynchronous reset

  // CONTROL KNOWN
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {eng_vnu_leg_load, eng_vnu_rd_valid, eng_vnu_wr_valid, eng_vnu_sweep.start, cnp_vnu_valid}
  ));

  // SWEEP
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eng_vnu_sweep.start |->
      !sweep_busy || vnu_eng_sweep.done);

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) vnu_eng_sweep.done |-> sweep_busy);

  // A sweep's first read may meet the last pipeline write, which the bank
  // forwarding path serves. The next leg's first read may come one cycle
  // before the sweep's last write, and the restart forward serves it only on
  // a first-iteration read outside a pass. The memory-value banks do not
  // forward, and a leg's first iteration does not read them.
  a_sweep_reads_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sweep_active || eng_vnu_sweep.start) |-> !eng_vnu_rd_valid);

  a_no_write_after_sweep_read :
  assert property (@(posedge clk) disable iff (!rst_n) eng_vnu_wr_valid && sweep_active |-> !$past(
      sweep_active
  ));

  a_no_write_clash :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_wr_en |-> !eng_vnu_wr_valid);

  a_forward_first_iter :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_vnu_rd_valid && sweep_wr_next_en |-> eng_vnu_first_iter && (eng_vnu_pass == PassNone));

  a_no_memory_read_in_sweep_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_vnu_rd_valid && !eng_vnu_first_iter |-> !sweep_wr_en);

  a_sweep_writes_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sweep_active || sweep_wr_en || vnu_sol_wr_en) |-> sweep_busy);

  a_prior_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) vnu_pg_rd_en ##1 1'b1 |-> !$isunknown(
      pg_vnu_rd_prior
  ));

  // POST-PROCESSOR STEPS
  // They own the bank ports, so the pipeline must be empty and no sweep may run.
  a_pass_first_iter :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_vnu_rd_valid && eng_vnu_pass != PassNone |-> eng_vnu_first_iter);

  a_steps_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (clear_busy && !vnu_eng_osd.clear_done || walk_busy && !vnu_eng_osd.walk_done)
      |-> !eng_vnu_rd_valid && !eng_vnu_wr_valid && !sweep_busy);

  a_steps_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(clear_busy && walk_busy) && !((clear_busy || walk_busy) && osd_vnu_flip_valid));

  a_step_ports_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (osd_active || osd_wr_en != '0) |-> !sweep_active && !sweep_wr_en);

  a_column_inside_walk :
  assert property (@(posedge clk) disable iff (!rst_n) vnu_osd_col_valid |-> walk_busy);

  a_flip_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      osd_vnu_flip_valid |-> flip_open || eng_vnu_osd.flip_start);

  // PIPELINE
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    a_post_saturated :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        vnu_rdn_bank[b].valid
    ) && !pass_line[2] |-> vnu_rdn_bank[b].post != post_t'(-512));

    a_write_saturated :
    assert property (@(posedge clk) disable iff (!rst_n)
        vnu_pm_wr_en[b] && !osd_wr_en[b] && (sweep_wr_en || pipe_vnu_wr_pass == PassNone)
        |-> vnu_pm_wr_data[b].post != post_t'(-512));

    a_prior_not_min :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        vnu_pg_rd_en
    ) |-> pg_vnu_rd_prior[b] != llr_t'(-128));
  end

endmodule

bind lbv_vnu lbv_vnu_chk u_lbv_vnu_chk (.*);
