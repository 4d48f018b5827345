// Cover points of the test plan, seen at the block ports and the engine events.
module lbv_top_cov
  import lbv_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // each cover point reads a few fields only
    input logic           clk,
    input logic           rst_n_sync,
    input logic           s_axis_syn_tvalid,
    input logic           s_axis_syn_tready,
    input logic           m_axis_res_tvalid,
    input logic           m_axis_res_tready,
    input logic    [63:0] m_axis_res_tdata,
    input logic           m_axis_res_tlast,
    input logic           s_axil_awvalid,
    input logic           s_axil_arvalid,
    input logic           m_axi_arvalid,
    input logic           m_axi_arready,
    input logic           m_axi_rvalid,
    input logic           m_axi_rready,
    input logic    [ 1:0] m_axi_rresp,
    input logic           irq,
    input events_t        eng_regs_events,
    input events_t        sch_regs_events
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

  // ENGINE
  cover property (@(posedge clk) disable iff (!rst_n_sync) eng_regs_events.stall);
  cover property (@(posedge clk) disable iff (!rst_n_sync) sch_regs_events.idle_carry);

  // HOST
  cover property (@(posedge clk) disable iff (!rst_n_sync) $rose(irq));
  cover property (@(posedge clk) disable iff (!rst_n_sync) s_axil_awvalid && s_axil_arvalid);
  cover property (@(posedge clk) disable iff (!rst_n_sync) m_axi_arvalid && !m_axi_arready);
  cover property (@(posedge clk) disable iff (!rst_n_sync) m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);

endmodule

bind lbv_top lbv_top_cov u_top_cov (
    .clk              (clk),
    .rst_n_sync       (rst_n_sync),
    .s_axis_syn_tvalid(s_axis_syn_tvalid),
    .s_axis_syn_tready(s_axis_syn_tready),
    .m_axis_res_tvalid(m_axis_res_tvalid),
    .m_axis_res_tready(m_axis_res_tready),
    .m_axis_res_tdata (m_axis_res_tdata),
    .m_axis_res_tlast (m_axis_res_tlast),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_arvalid   (s_axil_arvalid),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_rresp      (m_axi_rresp),
    .irq              (irq),
    .eng_regs_events  (eng_regs_events),
    .sch_regs_events  (sch_regs_events)
);
