// Assertions at the block ports: reset behaviour, result stream handshake and result order.
module lbv_top_chk
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx = 8
) (
    input logic clk,
    input logic rst_n_sync,
    input logic s_axis_syn_tready,
    input logic m_axis_res_tvalid,
    input logic m_axis_res_tready,
    input logic [63:0] m_axis_res_tdata,
    input logic m_axis_res_tlast,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_rvalid,
    input logic m_axi_arvalid,
    input logic irq,
    input logic ing_sch_job_valid,
    input logic ing_sch_job_ready
);

  // OUTPUTS IN RESET
  // Judged from the second edge in reset: after a power-on from random state
  // the synchronized reset may start low with no falling edge, so the flops
  // clear only at the first edge.
  bit armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n_sync) armed <= 1'b1;
  end

  assert property (@(posedge clk) armed && !rst_n_sync |-> !s_axis_syn_tready && !m_axis_res_tvalid &&
                   !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
                   !s_axil_rvalid && !m_axi_arvalid && !irq)
  else $error("a valid, ready or interrupt output is high in reset");

  // RESULT STREAM
  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   m_axis_res_tvalid && !m_axis_res_tready |=>
                   m_axis_res_tvalid && $stable(
      m_axis_res_tdata
  ) && $stable(
      m_axis_res_tlast
  ))
  else $error("result beat withdrawn or changed before it was taken");

  // ONE RESULT PER WINDOW, IN WINDOW ORDER PER CONTEXT
  logic first_beat_q;
  logic [31:0] windows_q;
  logic [31:0] results_q;
  logic [NumCtx-1:0] seen_q;
  logic [NumCtx-1:0][SeqW-1:0] last_seq_q;
  res_hdr_t header;
  logic beat;

  assign beat   = m_axis_res_tvalid && m_axis_res_tready;
  assign header = res_hdr_t'(m_axis_res_tdata);

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      first_beat_q <= 1'b1;
    end else if (beat) begin
      first_beat_q <= m_axis_res_tlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      windows_q <= '0;
    end else if (ing_sch_job_valid && ing_sch_job_ready) begin
      windows_q <= windows_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      results_q <= '0;
    end else if (beat && first_beat_q) begin
      results_q <= results_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n_sync) beat && first_beat_q |-> results_q < windows_q)
  else $error("result packet for a window that was never formed");

  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   beat && first_beat_q |-> int'(header.ctx) < NumCtx)
  else $error("result packet for a context the build does not have");

  // POST-PROCESSOR FLAGS
  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   beat && first_beat_q |-> $onehot0({header.osd, header.osd_overflow, header.osd_failed}))
  else $error("result with more than one post-processor outcome");

  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   beat && first_beat_q |-> (!header.osd || header.converged) &&
                   (!(header.osd_overflow || header.osd_failed) || !header.converged))
  else $error("post-processor outcome disagrees with converged");

  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   beat && first_beat_q && header.aborted |->
                   !header.osd && !header.osd_overflow && !header.osd_failed)
  else $error("aborted result with a post-processor flag");

  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   beat && first_beat_q |-> header.reserved == '0)
  else $error("result header with a reserved bit set");

  for (genvar c = 0; c < NumCtx; c++) begin : g_order
    logic take;
    assign take = beat && first_beat_q && (header.ctx == CtxW'(c));

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        seen_q[c] <= 1'b0;
        last_seq_q[c] <= '0;
      end else if (take) begin
        seen_q[c] <= 1'b1;
        last_seq_q[c] <= header.win_seq;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n_sync)
                     take && seen_q[c] |-> header.win_seq == last_seq_q[c] + 1'b1)
    else $error("results of context %0d out of window order", c);
  end : g_order

endmodule

bind lbv_top lbv_top_chk #(
    .NumCtx(NumCtx)
) u_top_chk (
    .clk(clk),
    .rst_n_sync(rst_n_sync),
    .s_axis_syn_tready(s_axis_syn_tready),
    .m_axis_res_tvalid(m_axis_res_tvalid),
    .m_axis_res_tready(m_axis_res_tready),
    .m_axis_res_tdata(m_axis_res_tdata),
    .m_axis_res_tlast(m_axis_res_tlast),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_rvalid(s_axil_rvalid),
    .m_axi_arvalid(m_axi_arvalid),
    .irq(irq),
    .ing_sch_job_valid(ing_sch_job_valid),
    .ing_sch_job_ready(ing_sch_job_ready)
);
