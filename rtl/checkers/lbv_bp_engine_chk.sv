// Assertions bound to the BP engine.
module lbv_bp_engine_chk
  import lbv_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      sch_eng_start_valid,
    input logic                      sch_eng_start_ready,
    input job_t                      sch_eng_start_job,
    input logic                      sch_eng_start_half,
    input logic                      sch_eng_start_buf,
    input logic       [         1:0] sch_eng_start_sol,
    input logic                      eng_sch_done_valid,
    input logic       [         1:0] gs_eng_layout_error,
    input logic       [         1:0] gs_eng_filled,
    input logic                      gs_eng_issue_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the flags are checked here
    input issue_rec_t                gs_eng_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // the export fields are not checked here
    input sweep_cmd_t                eng_vnu_sweep,
    input sweep_status_t             vnu_eng_sweep,
    input osd_step_t                 eng_vnu_osd,
    input osd_step_status_t          vnu_eng_osd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      pipe_vnu_valid_t14,
    input logic       [  NumCnp-1:0] cnp_vnu_valid,
    input lane_wr_t   [NumBanks-1:0] wnb_bank,
    input logic                      pipe_eng_wb_valid,
    input bank_addr_t [NumBanks-1:0] pipe_eng_wb_addr,
    input osd_pass_e                 pipe_vnu_wr_pass,
    input logic                      ctl_osd_busy,
    input logic                      osd_ctl_row_overflow,
    input logic                      osd_ctl_solve_done,
    input logic                      osd_ctl_consistent,
    input events_t                   eng_regs_events
);

  // Windows started and not yet reported.
  logic [1:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 2'(sch_eng_start_valid && sch_eng_start_ready) -
          2'(eng_sch_done_valid);
    end
  end

  // Records issued in the last LatPipe-2 cycles, the first stages of the delay line.
  logic [LatPipe-2:1] issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issued <= '0;
    else issued <= {issued[LatPipe-3:1], gs_eng_issue_valid};
  end

  // Leg gap, from the last issue of a leg to the first issue of the leg that
  // its restart sweep starts. A leg without issue (an iteration limit of 0)
  // leaves the gap after it unmeasured. Below GapMinWords the next leg's own
  // record fetch, whose first check waits for three records or the end of
  // fetch, can set the gap instead of the sweep.
  localparam int unsigned GapW = 16;
  localparam int unsigned GapMinWords = 18;

  logic [GapW-1:0] idle_cycles;  // since the last issue
  logic            gap_armed;
  logic [ WordW:0] gap_words;
  logic [GapW-1:0] gap;
  logic [GapW-1:0] gap_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles <= '0;
      gap_armed   <= 1'b0;
      gap_words   <= '0;
    end else begin
      if (gs_eng_issue_valid) idle_cycles <= '0;
      else if (idle_cycles != '1) idle_cycles <= idle_cycles + 1'b1;
      if (eng_vnu_sweep.start) begin
        gap_armed <= eng_vnu_sweep.leg_end && eng_vnu_sweep.restart && !gap_armed;
        gap_words <= eng_vnu_sweep.load_words;
      end else if (gs_eng_issue_valid) begin
        gap_armed <= 1'b0;
      end
    end
  end

  assign gap = idle_cycles + 1'b1;
  assign gap_limit = GapW'(LatPipe) +
      ((gap_words > GapMinWords) ? GapW'(gap_words) : GapW'(GapMinWords));


  // Tables reported since the last window was accepted.
  logic graph_seen;
  logic leg_seen;
  logic graph_event;
  logic leg_event;

  assign graph_event = eng_regs_events.parity_error && (eng_regs_events.parity_table == TblGraph);
  assign leg_event   = eng_regs_events.parity_error && (eng_regs_events.parity_table == TblLeg);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      graph_seen <= 1'b0;
      leg_seen   <= 1'b0;
    end else if (sch_eng_start_valid && sch_eng_start_ready) begin
      graph_seen <= 1'b0;
      leg_seen   <= 1'b0;
    end else begin
      if (graph_event) graph_seen <= 1'b1;
      if (leg_event) leg_seen <= 1'b1;
    end
  end

  // A window holds the engine from the cycle after its start to the cycle
  // before its done. It waits for its detectors from the end of the
  // sweep that loads it until its buffer is filled, unless it was taken
  // aborted or with a layout error. The count lags the engine by one cycle.
  logic engine_busy;
  logic load_sweep;
  logic load_decode;
  logic load_buffer;
  logic detector_phase;
  logic detector_buffer;
  logic detector_wait;
  logic decode_expected;
  logic osd_expected;

  assign engine_busy = (outstanding != '0) && !((outstanding == 2'd1) && eng_sch_done_valid) &&
      !ctl_osd_busy;
  assign detector_wait = detector_phase && !gs_eng_filled[detector_buffer];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_sweep      <= 1'b0;
      load_decode     <= 1'b0;
      load_buffer     <= 1'b0;
      detector_phase  <= 1'b0;
      detector_buffer <= 1'b0;
      decode_expected <= 1'b0;
      osd_expected    <= 1'b0;
    end else begin
      decode_expected <= engine_busy && !detector_wait;
      osd_expected    <= ctl_osd_busy;
      if (detector_phase && gs_eng_filled[detector_buffer]) detector_phase <= 1'b0;
      if (vnu_eng_sweep.done && load_sweep) begin
        load_sweep      <= 1'b0;
        detector_phase  <= load_decode;
        detector_buffer <= load_buffer;
      end
      if (sch_eng_start_valid && sch_eng_start_ready) begin
        load_sweep  <= 1'b1;
        load_decode <= !sch_eng_start_job.flags.aborted && !gs_eng_layout_error[sch_eng_start_buf];
        load_buffer <= sch_eng_start_buf;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // the disable condition samples the asynchronous reset

  // START AND DONE
  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_eng_start_valid && !sch_eng_start_ready |=> sch_eng_start_valid &&
      $stable(
      {sch_eng_start_job, sch_eng_start_half, sch_eng_start_buf, sch_eng_start_sol}
  ));

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sch_done_valid |-> outstanding != '0);

  a_two_windows_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 2'd2);

  // SWEEP AGAINST THE PIPELINE
  // A sweep's first read, in the cycle after its start, may share a cycle
  // with the last bank write.
  a_sweep_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) eng_vnu_sweep.start |->
      !gs_eng_issue_valid && (issued == '0));

  // PIPELINE ALIGNMENT
  a_processors_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnp_vnu_valid == {NumCnp{pipe_vnu_valid_t14}});

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    a_write_lane_matches_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        pipe_eng_wb_valid && (pipe_vnu_wr_pass == PassNone) |-> $past(
        wnb_bank[b].valid
    ) == pipe_eng_wb_addr[b].valid);
  end

  // POST-PROCESSOR
  // Passes issue as a first iteration with the mark parity, and no start is
  // taken while the post-processor runs.
  a_pass_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      gs_eng_issue_valid && (gs_eng_issue.flags.pass != PassNone) |->
      gs_eng_issue.flags.first_iter && gs_eng_issue.flags.iter_parity);

  a_no_start_in_osd :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_osd_busy |-> !sch_eng_start_ready);

  a_osd_cycle_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_regs_events.osd_cycle == osd_expected);

  a_osd_outcome_with_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_regs_events.osd_window |-> eng_regs_events.window &&
      $onehot({eng_regs_events.osd_solved, eng_regs_events.osd_overflow,
               eng_regs_events.osd_failed}));

  a_osd_outcome_needs_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (eng_regs_events.osd_solved || eng_regs_events.osd_overflow ||
       eng_regs_events.osd_failed) |-> eng_regs_events.osd_window);

  // POST-PROCESSOR STEPS
  cover property (@(posedge clk) disable iff (!rst_n)
      gs_eng_issue_valid && (gs_eng_issue.flags.pass == PassGrow));
  cover property (@(posedge clk) disable iff (!rst_n)
      vnu_eng_osd.walk_done && vnu_eng_osd.walk_overflow && !eng_vnu_osd.walk_gen);
  cover property (@(posedge clk) disable iff (!rst_n)
      vnu_eng_osd.walk_done && vnu_eng_osd.walk_overflow && eng_vnu_osd.walk_gen);
  cover property (@(posedge clk) disable iff (!rst_n) $rose(osd_ctl_row_overflow));
  cover property (@(posedge clk) disable iff (!rst_n)
      osd_ctl_solve_done && !osd_ctl_consistent && eng_vnu_osd.walk_gen);
  cover property (@(posedge clk) disable iff (!rst_n)
      osd_ctl_solve_done && !osd_ctl_consistent && !eng_vnu_osd.walk_gen);

  // LEG GAP
  a_leg_gap :
  // A relay leg of no iteration arms the check at its restart sweep, and the
  // post-processor's first pass then follows the tag clear, so passes are not timed.
  assert property (@(posedge clk) disable iff (!rst_n)
      gs_eng_issue_valid && gap_armed && (gs_eng_issue.flags.pass == PassNone) |->
      gap <= gap_limit)
  else $error("leg gap %0d cycles for %0d words, limit %0d", gap, gap_words, gap_limit);

  // PARITY REPORTS
  a_graph_report_once :
  assert property (@(posedge clk) disable iff (!rst_n) graph_event |-> !graph_seen);

  a_leg_report_once :
  assert property (@(posedge clk) disable iff (!rst_n) leg_event |-> !leg_seen);

  // DECODE COUNT
  a_decode_held_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      detector_wait |=> !eng_regs_events.decode_cycle);

  a_decode_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_busy && !detector_wait |=> eng_regs_events.decode_cycle);

  a_decode_only_on_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_regs_events.decode_cycle |-> decode_expected);

endmodule

bind lbv_bp_engine lbv_bp_engine_chk u_lbv_bp_engine_chk (.*);
