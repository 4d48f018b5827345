// Cover points of the test plan, seen at the block ports and the engine events.
module lbv_top_cov
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx = 8
) (
    /* verilator lint_off UNUSEDSIGNAL */  // each cover point reads a few fields only
    input logic                 clk,
    input logic                 rst_n_sync,
    input logic                 s_axis_syn_tvalid,
    input logic                 s_axis_syn_tready,
    input logic                 m_axis_res_tvalid,
    input logic                 m_axis_res_tready,
    input logic    [      63:0] m_axis_res_tdata,
    input logic                 m_axis_res_tlast,
    input logic                 s_axil_awvalid,
    input logic                 s_axil_arvalid,
    input logic                 m_axi_arvalid,
    input logic                 m_axi_arready,
    input logic                 m_axi_rvalid,
    input logic                 m_axi_rready,
    input logic    [       1:0] m_axi_rresp,
    input logic                 m_axi_rlast,
    input logic                 irq,
    input events_t              eng_regs_events,
    input events_t              sch_regs_events,
    input logic                 ing_regs_form_valid,
    input logic    [NumCtx-1:0] regs_ing_tbl_bank,
    input logic                 sch_regs_struct_grant,
    input logic                 ing_sch_job_valid,
    input logic                 ing_sch_job_ready,
    input job_t                 ing_sch_job,
    input logic                 sch_eng_start_valid,
    input logic                 sch_eng_start_ready,
    input job_t                 sch_eng_start_job,
    input logic    [       1:0] sch_eng_start_sol,
    input logic                 eng_sol_swap_valid,
    input logic    [       1:0] eng_sol_swap_buf
    /* verilator lint_on UNUSEDSIGNAL */
);

  // RESULT PACKET SHAPE
  logic     beat;
  logic     first_beat_q;
  logic     second_beat_q;
  res_hdr_t header;

  assign beat   = m_axis_res_tvalid && m_axis_res_tready;
  assign header = res_hdr_t'(m_axis_res_tdata);

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      first_beat_q  <= 1'b1;
      second_beat_q <= 1'b0;
    end else if (beat) begin
      first_beat_q  <= m_axis_res_tlast;
      second_beat_q <= first_beat_q && !m_axis_res_tlast;
    end
  end

  // STREAMS
  cover property (@(posedge clk) disable iff (!rst_n_sync) s_axis_syn_tvalid && !s_axis_syn_tready);
  cover property (@(posedge clk) disable iff (!rst_n_sync) m_axis_res_tvalid && !m_axis_res_tready);
  cover property (@(posedge clk) !rst_n_sync && s_axis_syn_tvalid);

  // RESULTS
  cover property (@(posedge clk) disable iff (!rst_n_sync) beat && first_beat_q && header.converged);
  cover property (@(posedge clk) disable iff (!rst_n_sync)
                  beat && first_beat_q && !header.converged && !header.aborted && !header.graph_error &&
                  (header.legs != '0));
  cover property (@(posedge clk) disable iff (!rst_n_sync) beat && first_beat_q && header.truncated);
  cover property (@(posedge clk) disable iff (!rst_n_sync) beat && first_beat_q && header.aborted);
  cover property (@(posedge clk) disable iff (!rst_n_sync) beat && first_beat_q && header.graph_error);
  cover property (@(posedge clk) disable iff (!rst_n_sync) beat && first_beat_q && header.parity_error);
  cover property (@(posedge clk) disable iff (!rst_n_sync)
                  beat && first_beat_q && header.converged && (header.legs > LegW'(1)));
  cover property (@(posedge clk) disable iff (!rst_n_sync)
                  beat && first_beat_q && !header.converged && (header.legs == LegW'(MaxLegs)));
  cover property (@(posedge clk) disable iff (!rst_n_sync) beat && second_beat_q && !m_axis_res_tlast);

  // POST-PROCESSOR OUTCOMES
  cover property (@(posedge clk) disable iff (!rst_n_sync) beat && first_beat_q && header.osd);
  cover property (@(posedge clk) disable iff (!rst_n_sync) beat && first_beat_q && header.osd_overflow);
  cover property (@(posedge clk) disable iff (!rst_n_sync) beat && first_beat_q && header.osd_failed);

  // RELAY LEGS
  // A window that ends after leg k reports k + 1 legs.
  for (genvar k = 1; k < MaxLegs; k++) begin : g_leg
    cover property (@(posedge clk) disable iff (!rst_n_sync)
                    beat && first_beat_q && (header.legs == LegW'(k + 1)));
  end : g_leg

  // A later converged leg lighter than the kept one takes its buffer again in the same window.
  logic [3:0] sol_taken_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      sol_taken_q <= '0;
    end else begin
      for (int b = 0; b < 4; b++) begin
        if (sch_eng_start_valid && sch_eng_start_ready && (sch_eng_start_sol == 2'(b))) begin
          sol_taken_q[b] <= 1'b0;
        end else if (eng_sol_swap_valid && (eng_sol_swap_buf == 2'(b))) begin
          sol_taken_q[b] <= 1'b1;
        end
      end
    end
  end

  cover property (@(posedge clk) disable iff (!rst_n_sync)
                  eng_sol_swap_valid && sol_taken_q[eng_sol_swap_buf]);

  // ENGINE
  cover property (@(posedge clk) disable iff (!rst_n_sync) eng_regs_events.stall);
  cover property (@(posedge clk) disable iff (!rst_n_sync) sch_regs_events.idle_carry);

  // DEADLINE ORDER
  // A decode starts ahead of a job of another context that was formed before it and has a later
  // deadline. Jobs are kept by the low bits of their sequence number, which is enough because a
  // context never has eight jobs formed and not started.
  localparam int unsigned SlotBits = 3;
  localparam int unsigned CtxSelW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  logic [NumCtx-1:0][(1<<SlotBits)-1:0][31:0] formed_at_q;
  logic [NumCtx-1:0][(1<<SlotBits)-1:0][DeadlineW-1:0] formed_deadline_q;
  logic [NumCtx-1:0][SlotBits-1:0] next_start_q;
  logic [NumCtx-1:0][3:0] waiting_q;
  logic [31:0] cycle_q;
  logic push;
  logic start;
  logic [CtxSelW-1:0] push_ctx;
  logic [CtxSelW-1:0] start_ctx;
  logic overtakes;

  assign push      = ing_sch_job_valid && ing_sch_job_ready;
  assign start     = sch_eng_start_valid && sch_eng_start_ready;
  assign push_ctx  = CtxSelW'(ing_sch_job.ctx);
  assign start_ctx = CtxSelW'(sch_eng_start_job.ctx);

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      cycle_q      <= '0;
      next_start_q <= '0;
      waiting_q    <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      for (int c = 0; c < NumCtx; c++) begin
        waiting_q[c] <= waiting_q[c] + 4'(push && (push_ctx == CtxSelW'(c))) -
            4'(start && (start_ctx == CtxSelW'(c)));
        if (push && (push_ctx == CtxSelW'(c)) && (waiting_q[c] == '0) &&
            !(start && (start_ctx == CtxSelW'(c)))) begin
          next_start_q[c] <= ing_sch_job.win_seq[SlotBits-1:0];
        end
        if (start && (start_ctx == CtxSelW'(c))) begin
          next_start_q[c] <= sch_eng_start_job.win_seq[SlotBits-1:0] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      formed_at_q[push_ctx][ing_sch_job.win_seq[SlotBits-1:0]] <= cycle_q;
      formed_deadline_q[push_ctx][ing_sch_job.win_seq[SlotBits-1:0]] <= ing_sch_job.deadline;
    end
  end

  always_comb begin
    logic [31:0] own_at;
    logic [DeadlineW-1:0] own_deadline;
    own_at = formed_at_q[start_ctx][sch_eng_start_job.win_seq[SlotBits-1:0]];
    own_deadline = sch_eng_start_job.deadline;
    overtakes = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      logic [31:0] other_at;
      logic [DeadlineW-1:0] other_deadline;
      logic [DeadlineW-1:0] ahead;
      other_at = formed_at_q[c][next_start_q[c]];
      other_deadline = formed_deadline_q[c][next_start_q[c]];
      ahead = other_deadline - own_deadline;
      if ((CtxSelW'(c) != start_ctx) && (waiting_q[c] != '0) && (other_at < own_at) &&
          (ahead != '0) && !ahead[DeadlineW-1]) begin
        overtakes = 1'b1;
      end
    end
  end

  cover property (@(posedge clk) disable iff (!rst_n_sync) start && overtakes);

  // TABLE SWAP AT A WINDOW BOUNDARY
  // A context's window is handed on with another bank selection than the context's window
  // before it, so a swap fell between two windows of one context.
  logic [NumCtx-1:0] pushed_once_q;
  logic [NumCtx-1:0] push_bank_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      pushed_once_q <= '0;
      push_bank_q   <= '0;
    end else if (push) begin
      pushed_once_q[push_ctx] <= 1'b1;
      push_bank_q[push_ctx]   <= regs_ing_tbl_bank[push_ctx];
    end
  end

  cover property (@(posedge clk) disable iff (!rst_n_sync)
                  push && pushed_once_q[push_ctx] &&
                  (regs_ing_tbl_bank[push_ctx] != push_bank_q[push_ctx]));

  // STRUCTURAL UPDATE UNDER TRAFFIC
  cover property (@(posedge clk) disable iff (!rst_n_sync)
                  sch_regs_struct_grant && s_axis_syn_tvalid && s_axis_syn_tready);

  // HOST
  cover property (@(posedge clk) disable iff (!rst_n_sync) $rose(irq));
  cover property (@(posedge clk) disable iff (!rst_n_sync) s_axil_awvalid && s_axil_arvalid);
  cover property (@(posedge clk) disable iff (!rst_n_sync) m_axi_arvalid && !m_axi_arready);
  cover property (@(posedge clk) disable iff (!rst_n_sync) m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);

  // A read error on a beat inside a burst, after its first beat and before its last
  logic r_first_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      r_first_q <= 1'b1;
    end else if (m_axi_rvalid && m_axi_rready) begin
      r_first_q <= m_axi_rlast;
    end
  end

  cover property (@(posedge clk) disable iff (!rst_n_sync)
                  m_axi_rvalid && m_axi_rready && m_axi_rresp[1] && !r_first_q && !m_axi_rlast);

endmodule

bind lbv_top lbv_top_cov #(
    .NumCtx(NumCtx)
) u_top_cov (
    .clk                  (clk),
    .rst_n_sync           (rst_n_sync),
    .s_axis_syn_tvalid    (s_axis_syn_tvalid),
    .s_axis_syn_tready    (s_axis_syn_tready),
    .m_axis_res_tvalid    (m_axis_res_tvalid),
    .m_axis_res_tready    (m_axis_res_tready),
    .m_axis_res_tdata     (m_axis_res_tdata),
    .m_axis_res_tlast     (m_axis_res_tlast),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_arvalid       (s_axil_arvalid),
    .m_axi_arvalid        (m_axi_arvalid),
    .m_axi_arready        (m_axi_arready),
    .m_axi_rvalid         (m_axi_rvalid),
    .m_axi_rready         (m_axi_rready),
    .m_axi_rresp          (m_axi_rresp),
    .m_axi_rlast          (m_axi_rlast),
    .irq                  (irq),
    .eng_regs_events      (eng_regs_events),
    .sch_regs_events      (sch_regs_events),
    .ing_regs_form_valid  (ing_regs_form_valid),
    .regs_ing_tbl_bank    (regs_ing_tbl_bank),
    .sch_regs_struct_grant(sch_regs_struct_grant),
    .ing_sch_job_valid    (ing_sch_job_valid),
    .ing_sch_job_ready    (ing_sch_job_ready),
    .ing_sch_job          (ing_sch_job),
    .sch_eng_start_valid  (sch_eng_start_valid),
    .sch_eng_start_ready  (sch_eng_start_ready),
    .sch_eng_start_job    (sch_eng_start_job),
    .sch_eng_start_sol    (sch_eng_start_sol),
    .eng_sol_swap_valid   (eng_sol_swap_valid),
    .eng_sol_swap_buf     (eng_sol_swap_buf)
);
