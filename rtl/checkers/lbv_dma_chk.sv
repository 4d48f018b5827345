// Assertions on the DMA: AXI4 manager rules, the table handshake, buffer accounting and completions.
/* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as their disable
module lbv_dma_chk
  import lbv_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            dq_dma_req_valid,
    input logic            dq_dma_req_ready,
    input dma_req_t        dq_dma_req,
    input logic            dma_dq_done_valid,
    input logic            dma_dq_done_error,
    input logic            dma_tbl_valid,
    input logic            dma_tbl_ready,
    input tbl_wr_t         dma_tbl,
    input logic            dma_regs_beat,
    input logic     [31:0] m_axi_araddr,
    input logic     [ 7:0] m_axi_arlen,
    input logic     [ 2:0] m_axi_arsize,
    input logic     [ 1:0] m_axi_arburst,
    input logic            m_axi_arvalid,
    input logic            m_axi_arready,
    /* verilator lint_off UNUSEDSIGNAL */  // OKAY and EXOKAY are both success
    input logic     [ 1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            m_axi_rlast,
    input logic            m_axi_rvalid,
    input logic            m_axi_rready,
    input logic            busy_q,
    input logic            rd_valid_q,
    input logic     [ 5:0] fifo_count_q,
    input logic     [ 5:0] credits_q,
    input logic     [ 5:0] due_q,
    input logic     [23:0] words_left_q
);

  localparam int unsigned PageBeats = 256;

  logic ar_take;
  logic r_take;
  logic req_take;

  assign ar_take  = m_axi_arvalid && m_axi_arready;
  assign r_take   = m_axi_rvalid && m_axi_rready;
  assign req_take = dq_dma_req_valid && dq_dma_req_ready;

  // OUTPUTS IN RESET
  // Judged from the second edge in reset, because a power-on with the reset already low has
  // no falling edge to clear the flops.
  bit armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  assert property (@(posedge clk) armed && !rst_n |-> !m_axi_arvalid && !m_axi_rready
                   && !dq_dma_req_ready && !dma_tbl_valid && !dma_dq_done_valid)
  else $error("dma: a valid or ready output is high in reset");

  // ADDRESS CHANNEL
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else $error("dma: read address withdrawn or changed before arready");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01
      && m_axi_araddr[3:0] == 4'd0)
  else $error("dma: burst is not INCR of aligned 16-byte beats");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 9'(m_axi_araddr[11:4]) + 9'(m_axi_arlen) < 9'(PageBeats))
  else $error("dma: burst at %h of %0d beats crosses 4 KB", m_axi_araddr, m_axi_arlen + 1);

  // OUTSTANDING BURSTS
  // Counted from the handshakes, and a burst still waiting for arready counts as well.
  logic [2:0] open_bursts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_bursts_q <= '0;
    end else begin
      open_bursts_q <= open_bursts_q + 3'(ar_take) - 3'(r_take && m_axi_rlast);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      32'(open_bursts_q) + 32'(m_axi_arvalid && !m_axi_arready) <= DmaMaxOutstanding)
  else $error("dma: more than %0d bursts outstanding", DmaMaxOutstanding);

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> open_bursts_q != '0)
  else $error("dma: read data with no burst outstanding");

  // LOADS AND COMPLETIONS
  logic running_q;
  logic error_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      error_seen_q <= 1'b0;
    end else begin
      if (req_take || dma_dq_done_valid) running_q <= req_take;
      if (req_take || dma_dq_done_valid || (r_take && m_axi_rresp[1])) begin
        error_seen_q <= r_take && m_axi_rresp[1];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> !running_q)
  else $error("dma: request taken while a load runs");

  assert property (@(posedge clk) disable iff (!rst_n) dma_dq_done_valid |-> running_q)
  else $error("dma: completion without a request");

  assert property (@(posedge clk) disable iff (!rst_n) dma_dq_done_valid |-> $past(
      busy_q
  ) && !busy_q)
  else $error("dma: completion while the load still runs");

  assert property (@(posedge clk) disable iff (!rst_n)
      dma_dq_done_valid |-> dma_dq_done_error == error_seen_q)
  else $error("dma: completion status differs from the responses seen");

  assert property (@(posedge clk) disable iff (!rst_n)
      !running_q |-> !m_axi_arvalid && !dma_tbl_valid && open_bursts_q == '0)
  else $error("dma: read or table write outside a load");

  assert property (@(posedge clk) disable iff (!rst_n)
      dq_dma_req_valid && !dq_dma_req_ready |=> dq_dma_req_valid && $stable(
      dq_dma_req
  ))
  else $error("dma: request withdrawn or changed before it was taken");

  // ERROR DRAIN
  assert property (@(posedge clk) disable iff (!rst_n)
      error_seen_q && open_bursts_q != '0 |-> m_axi_rready)
  else $error("dma: rready low while an errored load drains");

  assert property (@(posedge clk) disable iff (!rst_n) error_seen_q && !$past(
      m_axi_arvalid && !m_axi_arready
  ) |-> !m_axi_arvalid)
  else $error("dma: burst issued after an error response");

  assert property (@(posedge clk) disable iff (!rst_n) error_seen_q && !$past(
      dma_tbl_valid && !dma_tbl_ready
  ) |-> !dma_tbl_valid)
  else $error("dma: table word written after an error response");

  // TABLE HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_tbl_valid && !dma_tbl_ready |=> dma_tbl_valid && $stable(
      dma_tbl
  ))
  else $error("dma: table word withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      dma_tbl_valid |-> dma_tbl.lane[0].parity == ^dma_tbl.lane[0].data)
  else $error("dma: table word parity is not even");

  assert property (@(posedge clk) disable iff (!rst_n) dma_regs_beat == $past(r_take))
  else $error("dma: beat pulse does not follow the beats taken");

  // BUFFER ACCOUNTING
  // Every buffer slot is free, reserved by a burst or holding a beat.
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(credits_q) + 32'(due_q) + 32'(fifo_count_q) == DmaBeatFifo)
  else $error("dma: buffer slots lost or doubled");

  assert property (@(posedge clk) disable iff (!rst_n)
      !busy_q |-> fifo_count_q == '0 && due_q == '0 && !rd_valid_q)
  else $error("dma: load ended with beats left in the buffer");

  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> 32'(fifo_count_q) < DmaBeatFifo)
  else $error("dma: beat taken into a full buffer");

  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> due_q != '0)
  else $error("dma: beat taken that no burst asked for");

  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_q |-> words_left_q != '0)
  else $error("dma: beat held with no word left to write");

  assert property (@(posedge clk) disable iff (!rst_n) dma_tbl_valid |-> busy_q)
  else $error("dma: table word outside a load");

endmodule

bind lbv_dma lbv_dma_chk u_dma_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .dq_dma_req_valid (dq_dma_req_valid),
    .dq_dma_req_ready (dq_dma_req_ready),
    .dq_dma_req       (dq_dma_req),
    .dma_dq_done_valid(dma_dq_done_valid),
    .dma_dq_done_error(dma_dq_done_error),
    .dma_tbl_valid    (dma_tbl_valid),
    .dma_tbl_ready    (dma_tbl_ready),
    .dma_tbl          (dma_tbl),
    .dma_regs_beat    (dma_regs_beat),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_arsize     (m_axi_arsize),
    .m_axi_arburst    (m_axi_arburst),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rresp      (m_axi_rresp),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .busy_q           (busy_q),
    .rd_valid_q       (rd_valid_q),
    .fifo_count_q     (fifo_count_q),
    .credits_q        (credits_q),
    .due_q            (due_q),
    .words_left_q     (words_left_q)
);
/* verilator lint_on SYNCASYNCNET */
