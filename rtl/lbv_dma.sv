// AXI4 read manager that streams table loads from memory onto the table bus.
module lbv_dma
  import lbv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // loads from the descriptor queue
    input  logic     dq_dma_req_valid,
    output logic     dq_dma_req_ready,
    input  dma_req_t dq_dma_req,
    output logic     dma_dq_done_valid,
    output logic     dma_dq_done_error,

    // table writes
    output logic    dma_tbl_valid,
    input  logic    dma_tbl_ready,
    output tbl_wr_t dma_tbl,
    output logic    dma_regs_beat,

    // AXI4 read channels
    output logic [ 31:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [127:0] m_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */  // bit 0 tells OKAY from EXOKAY, and both are success
    input  logic [  1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready
);

  localparam int unsigned AddrW = 32;
  localparam int unsigned BeatW = 128;
  localparam int unsigned TblDataW = 32;
  localparam int unsigned LanesPerBeat = BeatW / TblDataW;
  localparam int unsigned LaneW = $clog2(LanesPerBeat);
  localparam int unsigned BeatBytesW = $clog2(BeatW / 8);  // 4: arsize and address alignment
  localparam int unsigned PageBeats = 4096 / (BeatW / 8);
  localparam int unsigned PageBeatW = $clog2(PageBeats);
  localparam int unsigned BurstW = $clog2(DmaMaxBurst) + 1;  // 1 to 256 beats
  localparam int unsigned BurstBeats = DmaBeatFifo / DmaMaxOutstanding;  // 16
  localparam int unsigned FifoAddrW = $clog2(DmaBeatFifo);
  localparam int unsigned FifoCountW = FifoAddrW + 1;
  localparam int unsigned OutstandingW = $clog2(DmaMaxOutstanding + 1);
  localparam int unsigned WordCountW = $bits(dq_dma_req.total_words);
  localparam int unsigned BeatCountW = WordCountW - LaneW + 1;
  localparam int unsigned EntryW = $bits(dq_dma_req.first);
  localparam int unsigned EntryWordW = $bits(dq_dma_req.entry_words);
  localparam logic [1:0] BurstIncr = 2'b01;

  if (BurstBeats > DmaMaxBurst || PageBeats != DmaMaxBurst) begin : g_burst_check
    $error("lbv_dma: bursts must fit the buffer share and the 4 KB page");
  end

  typedef struct packed {
    tbl_id_e               table_id;
    logic                  bank;
    logic [EntryWordW-1:0] last_word;  // words per entry minus one
  } load_t;

  // REQUEST
  logic  req_take;
  logic  busy_q;
  load_t load_q;
  logic  complete;

  assign dq_dma_req_ready = rst_n && !busy_q;
  assign req_take = dq_dma_req_valid && dq_dma_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (req_take || complete) begin
      busy_q <= req_take;
    end
  end

  always_ff @(posedge clk) begin
    if (req_take) begin
      load_q <= '{
          table_id: dq_dma_req.table_id,
          bank: dq_dma_req.bank,
          last_word: dq_dma_req.entry_words - 1'b1
      };
    end
  end

  // R CHANNEL
  logic r_take;
  logic r_error;
  logic err_q;
  logic fifo_full_q;

  // Room is reserved for every beat asked for, so the buffer is full only when no beat is due,
  // and rready is high whenever a beat can arrive, during an error drain as well.
  assign m_axi_rready = rst_n && !fifo_full_q;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign r_error = r_take && m_axi_rresp[1];

  // Once an error is seen the load writes nothing more, and its remaining beats are taken and
  // dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= 1'b0;
    end else if (req_take || r_error) begin
      err_q <= r_error;
    end
  end

  // BURST PLAN
  // The 4 KB split is planned one cycle ahead of the issue, from the registered address.
  logic [     AddrW-1:0] next_addr_q;
  logic [BeatCountW-1:0] beats_left_q;
  logic                  plan_valid_q;
  logic [    BurstW-1:0] plan_len_q;
  logic                  plan_start;
  logic [    BurstW-1:0] page_room;
  logic [    BurstW-1:0] left_capped;
  logic                  burst_issue;

  assign plan_start = !plan_valid_q && (beats_left_q != '0);
  assign page_room = BurstW'(PageBeats) - BurstW'(next_addr_q[BeatBytesW+:PageBeatW]);
  assign left_capped = (beats_left_q >= BeatCountW'(BurstBeats)) ? BurstW'(BurstBeats)
                                                                 : BurstW'(beats_left_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_q <= 1'b0;
    end else if (plan_start || burst_issue || req_take) begin
      plan_valid_q <= plan_start;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_start) begin
      plan_len_q <= (page_room < left_capped) ? page_room : left_capped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_addr_q  <= '0;
      beats_left_q <= '0;
    end else if (req_take) begin
      next_addr_q <= dq_dma_req.addr;
      beats_left_q <= BeatCountW'(dq_dma_req.total_words[WordCountW-1:LaneW])
                      + BeatCountW'(|dq_dma_req.total_words[LaneW-1:0]);
    end else if (burst_issue) begin
      next_addr_q  <= next_addr_q + AddrW'({plan_len_q, BeatBytesW'(0)});
      beats_left_q <= beats_left_q - BeatCountW'(plan_len_q);
    end
  end

  // BURST ISSUE
  // A burst goes out only when the buffer has a free slot for every beat it asks for.
  logic [  FifoCountW-1:0] credits_q;
  logic [  FifoCountW-1:0] due_q;
  logic [OutstandingW-1:0] outstanding_q;
  logic                    ar_valid_q;
  logic [       AddrW-1:0] ar_addr_q;
  logic [             7:0] ar_len_q;
  logic                    ar_slot_free;
  logic                    fifo_rd_en;

  assign ar_slot_free = !ar_valid_q || m_axi_arready;
  assign burst_issue = plan_valid_q && !err_q && !r_error && ar_slot_free
                       && (outstanding_q < OutstandingW'(DmaMaxOutstanding))
                       && (BurstW'(credits_q) >= plan_len_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (burst_issue || m_axi_arready) begin
      ar_valid_q <= burst_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_issue) begin
      ar_addr_q <= next_addr_q;
      ar_len_q  <= 8'(plan_len_q - 1'b1);
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arlen   = ar_len_q;
  assign m_axi_arsize  = 3'(BeatBytesW);
  assign m_axi_arburst = BurstIncr;

  // OUTSTANDING BEATS AND BUFFER CREDITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (burst_issue || (r_take && m_axi_rlast)) begin
      outstanding_q <= outstanding_q + OutstandingW'(burst_issue)
                       - OutstandingW'(r_take && m_axi_rlast);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else if (burst_issue || r_take) begin
      due_q <= due_q + (burst_issue ? FifoCountW'(plan_len_q) : '0) - FifoCountW'(r_take);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= FifoCountW'(DmaBeatFifo);
    end else if (burst_issue || fifo_rd_en) begin
      credits_q <= credits_q + FifoCountW'(fifo_rd_en)
                   - (burst_issue ? FifoCountW'(plan_len_q) : '0);
    end
  end

  // BEAT BUFFER
  // 32 x 128 bits is exactly the 4,096-bit limit up to which the RAM wrapper is built from
  // flops, so it sits behind lbv_ram_1r1w.
  logic                  fifo_wr_en;
  logic [ FifoAddrW-1:0] wr_ptr_q;
  logic [ FifoAddrW-1:0] rd_ptr_q;
  logic [FifoCountW-1:0] fifo_count_q;
  logic [FifoCountW-1:0] fifo_count_next;
  logic [     BeatW-1:0] fifo_rd_data;

  assign fifo_wr_en = r_take;
  assign fifo_count_next = fifo_count_q + FifoCountW'(fifo_wr_en) - FifoCountW'(fifo_rd_en);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      fifo_count_q <= '0;
      fifo_full_q  <= 1'b0;
    end else if (fifo_wr_en || fifo_rd_en) begin
      wr_ptr_q     <= wr_ptr_q + FifoAddrW'(fifo_wr_en);
      rd_ptr_q     <= rd_ptr_q + FifoAddrW'(fifo_rd_en);
      fifo_count_q <= fifo_count_next;
      fifo_full_q  <= (fifo_count_next == FifoCountW'(DmaBeatFifo));
    end
  end

  lbv_ram_1r1w #(
      .Depth(DmaBeatFifo),
      .Width(BeatW)
  ) u_beats (
      .clk    (clk),
      .wr_en  (fifo_wr_en),
      .wr_addr(wr_ptr_q),
      .wr_data(m_axi_rdata),
      .rd_en  (fifo_rd_en),
      .rd_addr(rd_ptr_q),
      .rd_data(fifo_rd_data)
  );

  // WORD SPLIT
  // The RAM's read register holds the beat being split; the next beat is read in the cycle
  // its last used word leaves, so words follow each other without a gap. After an error the
  // buffer is still read out and its beats dropped, so every load leaves it empty.
  logic                  rd_valid_q;
  logic [     LaneW-1:0] lane_q;
  logic [WordCountW-1:0] words_left_q;
  logic [    EntryW-1:0] entry_q;
  logic [EntryWordW-1:0] word_q;
  logic                  out_free;
  logic                  word_load;
  logic                  final_word;
  logic                  entry_end;
  logic                  beat_drop;
  logic                  beat_used;
  logic [  TblDataW-1:0] lane_data;

  assign out_free = !dma_tbl_valid || dma_tbl_ready;
  assign word_load = rd_valid_q && !err_q && !r_error && out_free;
  assign final_word = (words_left_q == WordCountW'(1));
  assign entry_end = (word_q == load_q.last_word);
  assign beat_drop = rd_valid_q && err_q;
  assign beat_used  = (word_load && ((lane_q == LaneW'(LanesPerBeat - 1)) || final_word))
                      || beat_drop;
  assign fifo_rd_en = (fifo_count_q != '0) && (!rd_valid_q || beat_used);
  assign lane_data = fifo_rd_data[lane_q*TblDataW+:TblDataW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else if (fifo_rd_en || beat_used) begin
      rd_valid_q <= fifo_rd_en;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q <= '0;
    end else if (word_load || beat_drop) begin
      lane_q <= beat_used ? '0 : lane_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_left_q <= '0;
      entry_q      <= '0;
      word_q       <= '0;
    end else if (req_take) begin
      words_left_q <= dq_dma_req.total_words;
      entry_q      <= dq_dma_req.first;
      word_q       <= '0;
    end else if (word_load) begin
      words_left_q <= words_left_q - 1'b1;
      entry_q      <= entry_q + EntryW'(entry_end);
      word_q       <= entry_end ? '0 : word_q + 1'b1;
    end
  end

  // TABLE WRITE
  logic    tbl_valid_q;
  logic    tbl_final_q;
  logic    tbl_take;
  tbl_wr_t tbl_q;

  tbl_lane_t tbl_lane;

  assign tbl_take = tbl_valid_q && dma_tbl_ready;

  // One word per write, in lane 0
  assign tbl_lane = '{
          entry: entry_q,
          word: word_q,
          last: entry_end,
          data: lane_data,
          parity: even_parity(lane_data)
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_valid_q <= 1'b0;
      tbl_final_q <= 1'b0;
    end else if (word_load || tbl_take) begin
      tbl_valid_q <= word_load;
      tbl_final_q <= word_load && final_word;
    end
  end

  always_ff @(posedge clk) begin
    if (word_load) begin
      tbl_q <= '{
          table_id: load_q.table_id,
          bank: load_q.bank,
          valid: TblLanes'(1),
          lane: ($bits(tbl_lane_t) * TblLanes)'(tbl_lane)
      };
    end
  end

  assign dma_tbl_valid = tbl_valid_q;
  assign dma_tbl = tbl_q;

  // COMPLETION
  // An errored load ends once every beat it asked for is in and dropped, and the word on the bus
  // is taken.
  logic done_valid_q;
  logic done_error_q;
  logic beat_pulse_q;

  assign complete = busy_q && ((tbl_take && tbl_final_q)
                               || (err_q && (due_q == '0) && (fifo_count_q == '0) && !rd_valid_q
                                   && !tbl_valid_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_error_q <= 1'b0;
      beat_pulse_q <= 1'b0;
    end else begin
      done_valid_q <= complete;
      done_error_q <= complete && err_q;
      beat_pulse_q <= r_take;
    end
  end

  assign dma_dq_done_valid = done_valid_q;
  assign dma_dq_done_error = done_error_q;
  assign dma_regs_beat = beat_pulse_q;

endmodule
