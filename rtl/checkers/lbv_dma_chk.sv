// Assertions on the DMA: AXI4 manager rules, table writes, burst accounting and completions.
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
    input logic     [ 1:0] outstanding_q
);

  localparam int unsigned PageBeats = 256;
  localparam int unsigned DoneLatency = 8;  // cycles from the last beat to the completion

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

  assert property (@(posedge clk) disable iff (!rst_n) open_bursts_q != '0 |-> m_axi_rready)
  else $error("dma: rready low while a burst is outstanding");

  // The DMA counts a burst from its issue until its last beat leaves the R register.
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      !rst_n
  ) |-> 32'(outstanding_q) == 32'(open_bursts_q) + 32'(m_axi_arvalid) + 32'($past(
      r_take && m_axi_rlast
  )))
  else $error("dma: outstanding count %0d differs from the handshakes", outstanding_q);

  // LOADS AND COMPLETIONS
  logic       running_q;
  logic       error_seen_q;
  logic [3:0] since_beat_q;  // cycles since the load's last beat, saturating

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      error_seen_q <= 1'b0;
      since_beat_q <= '0;
    end else begin
      if (req_take || dma_dq_done_valid) running_q <= req_take;
      if (req_take || dma_dq_done_valid || (r_take && m_axi_rresp[1])) begin
        error_seen_q <= r_take && m_axi_rresp[1];
      end
      if (req_take || r_take) begin
        since_beat_q <= '0;
      end else if (since_beat_q != '1) begin
        since_beat_q <= since_beat_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> !running_q || dma_dq_done_valid)
  else $error("dma: request taken while a load runs");

  assert property (@(posedge clk) disable iff (!rst_n)
      req_take |-> dq_dma_req.entry_words != '0 && dq_dma_req.total_words != '0
      && dq_dma_req.addr[3:0] == 4'd0)
  else $error("dma: request of no words or at an unaligned address");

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
      dma_dq_done_valid |-> 32'(since_beat_q) < DoneLatency)
  else $error("dma: completion more than %0d cycles after the last beat", DoneLatency);

  assert property (@(posedge clk) disable iff (!rst_n)
      !running_q |-> !m_axi_arvalid && !dma_tbl_valid && open_bursts_q == '0)
  else $error("dma: read or table write outside a load");

  assert property (@(posedge clk) disable iff (!rst_n)
      dq_dma_req_valid && !dq_dma_req_ready |=> dq_dma_req_valid && $stable(
      dq_dma_req
  ))
  else $error("dma: request withdrawn or changed before it was taken");

  // ERROR DRAIN
  assert property (@(posedge clk) disable iff (!rst_n) error_seen_q && !$past(
      m_axi_arvalid && !m_axi_arready
  ) |-> !m_axi_arvalid)
  else $error("dma: burst issued after an error response");

  // TABLE WRITES
  // Every beat before an error is written exactly two cycles after it was taken, and no other.
  logic beat_kept;

  assign beat_kept = r_take && !m_axi_rresp[1] && !error_seen_q;

  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      !rst_n
  ) && !$past(
      !rst_n, 2
  ) |-> dma_tbl_valid == $past(
      beat_kept, 2
  ))
  else $error("dma: table write does not follow the beats kept");

  assert property (@(posedge clk) disable iff (!rst_n) dma_tbl_valid |-> dma_tbl_ready)
  else $error("dma: table bus not ready during a load");

  assert property (@(posedge clk) disable iff (!rst_n) dma_regs_beat == $past(r_take))
  else $error("dma: beat pulse does not follow the beats taken");

  // LANE ORDER
  // Each written word must be the next word of the load, starting at word 0 of entry first.
  logic [ 4:0] table_id_q;
  logic        bank_q;
  logic [ 6:0] entry_words_q;
  logic [23:0] total_words_q;
  logic [15:0] next_entry_q;
  logic [ 6:0] next_word_q;
  logic [23:0] written_q;
  logic [15:0] pos_entry;
  logic [ 6:0] pos_word;
  logic [23:0] pos_count;
  logic        lanes_ok;
  logic        lanes_prefix;

  always_comb begin
    pos_entry = next_entry_q;
    pos_word  = next_word_q;
    pos_count = written_q;
    lanes_ok  = 1'b1;
    for (int k = 0; k < TblLanes; k++) begin
      if (dma_tbl.valid[k]) begin
        if (dma_tbl.lane[k].entry != pos_entry || dma_tbl.lane[k].word != pos_word
            || dma_tbl.lane[k].last != (pos_word == entry_words_q - 7'd1)
            || dma_tbl.lane[k].parity != ^dma_tbl.lane[k].data) begin
          lanes_ok = 1'b0;
        end
        if (pos_word == entry_words_q - 7'd1) begin
          pos_entry = pos_entry + 16'd1;
          pos_word  = '0;
        end else begin
          pos_word = pos_word + 7'd1;
        end
        pos_count = pos_count + 24'd1;
      end
    end
  end

  assign lanes_prefix = dma_tbl.valid inside {4'b0001, 4'b0011, 4'b0111, 4'b1111};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (req_take || dma_tbl_valid) begin
      written_q <= req_take ? '0 : pos_count;
    end
  end

  always_ff @(posedge clk) begin
    if (req_take) begin
      table_id_q    <= dq_dma_req.table_id;
      bank_q        <= dq_dma_req.bank;
      entry_words_q <= dq_dma_req.entry_words;
      total_words_q <= dq_dma_req.total_words;
      next_entry_q  <= dq_dma_req.first;
      next_word_q   <= '0;
    end else if (dma_tbl_valid) begin
      next_entry_q <= pos_entry;
      next_word_q  <= pos_word;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      dma_tbl_valid |-> lanes_prefix && lanes_ok && dma_tbl.table_id == table_id_q
      && dma_tbl.bank == bank_q)
  else $error("dma: table write out of order, with a gap in its lanes or with bad parity");

  // A write of fewer than four lanes ends the load.
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_tbl_valid |-> pos_count <= total_words_q
      && (dma_tbl.valid == 4'b1111 || pos_count == total_words_q))
  else $error("dma: table write past the load or short before its end");

  assert property (@(posedge clk) disable iff (!rst_n)
      dma_dq_done_valid && !dma_dq_done_error |-> written_q == total_words_q)
  else $error("dma: load completed after %0d of %0d words", written_q, total_words_q);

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
    .outstanding_q    (outstanding_q)
);
/* verilator lint_on SYNCASYNCNET */
