// AXI4 read manager that streams table loads from memory onto the table bus, one beat per cycle.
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
    /* verilator lint_off UNUSEDSIGNAL */  // high for the whole load, asserted in the checker
    input  logic    dma_tbl_ready,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam int unsigned LaneW = $clog2(TblLanes);
  localparam int unsigned BeatBytesW = $clog2(BeatW / 8);  // 4: arsize and address alignment
  localparam int unsigned PageBeats = 4096 / (BeatW / 8);
  localparam int unsigned PageBeatW = $clog2(PageBeats);
  localparam int unsigned BurstW = $clog2(DmaMaxBurst) + 1;  // 1 to 256 beats
  localparam int unsigned OutstandingW = $clog2(DmaMaxOutstanding + 1);
  localparam int unsigned WordCountW = $bits(dq_dma_req.total_words);
  localparam int unsigned BeatCountW = WordCountW - LaneW + 1;
  localparam int unsigned EntryW = $bits(dq_dma_req.first);
  localparam int unsigned EntryWordW = $bits(dq_dma_req.entry_words);
  localparam int unsigned WrapW = $clog2(TblLanes + 1);  // entries ended within one beat
  localparam logic [1:0] BurstIncr = 2'b01;

  if (BeatW != TblLanes * TblDataW || PageBeats != DmaMaxBurst) begin : g_size_check
    $error("lbv_dma: a beat must fill the table lanes, and a page must hold one longest burst");
  end

  typedef struct packed {
    tbl_id_e               table_id;
    logic                  bank;
    logic [EntryWordW-1:0] last_word;  // words per entry minus one
    logic [WordCountW-1:0] words;
  } load_t;

  typedef struct packed {
    logic [BeatW-1:0] data;
    logic             last;
    logic             error;
  } beat_t;

  // Lanes used in the last beat of a load
  function automatic logic [TblLanes-1:0] tail_lanes(input logic [LaneW-1:0] tail_words);
    logic [TblLanes-1:0] lanes;
    for (int k = 0; k < TblLanes; k++) begin
      lanes[k] = (tail_words == '0) || (k < int'(tail_words));
    end
    return lanes;
  endfunction

  // REQUEST
  // The beat counters are loaded two cycles after the request is taken, from a registered beat
  // count. An adder fed from the request ports, or sharing a counter's input with the counter's
  // own decrement, is built by synthesis as one ripple chain behind the operand select.
  logic                   req_take;
  logic                   busy_q;
  logic                   start_q;
  logic                   count_q;
  load_t                  load_q;
  logic                   complete;
  logic  [BeatCountW-1:0] load_beats;
  logic  [BeatCountW-1:0] beats_q;

  assign dq_dma_req_ready = rst_n && !busy_q;
  assign req_take = dq_dma_req_valid && dq_dma_req_ready;
  assign load_beats = BeatCountW'(load_q.words[WordCountW-1:LaneW])
                      + BeatCountW'(|load_q.words[LaneW-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (req_take || complete) begin
      busy_q <= req_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      count_q <= 1'b0;
    end else if (req_take || start_q || count_q) begin
      start_q <= req_take;
      count_q <= start_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start_q) begin
      beats_q <= load_beats;
    end
  end

  always_ff @(posedge clk) begin
    if (req_take) begin
      load_q <= '{
          table_id: dq_dma_req.table_id,
          bank: dq_dma_req.bank,
          last_word: dq_dma_req.entry_words - 1'b1,
          words: dq_dma_req.total_words
      };
    end
  end

  // R CHANNEL
  // Beats are registered straight off the ports, and nothing but the burst count and the address
  // valid looks at the port error, because the ports arrive a third of a cycle late.
  logic  r_take;
  logic  r_error;
  logic  beat_valid_q;
  beat_t beat_q;

  assign m_axi_rready = busy_q;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign r_error = r_take && m_axi_rresp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else if (r_take || beat_valid_q) begin
      beat_valid_q <= r_take;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      beat_q <= '{data: m_axi_rdata, last: m_axi_rlast, error: m_axi_rresp[1]};
    end
  end

  // ERROR
  // From the errored beat on the load writes nothing, and its remaining beats are taken and
  // dropped.
  logic beat_error;
  logic err_q;

  assign beat_error = beat_valid_q && beat_q.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= 1'b0;
    end else if (req_take || beat_error) begin
      err_q <= beat_error;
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
  assign left_capped = (beats_left_q >= BeatCountW'(DmaMaxBurst)) ? BurstW'(DmaMaxBurst)
                                                                  : BurstW'(beats_left_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_q <= 1'b0;
    end else if (plan_start || burst_issue || req_take) begin
      plan_valid_q <= plan_start && !req_take;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_start) begin
      plan_len_q <= (page_room < left_capped) ? page_room : left_capped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_addr_q <= '0;
    end else if (req_take) begin
      next_addr_q <= dq_dma_req.addr;
    end else if (burst_issue) begin
      next_addr_q <= next_addr_q + AddrW'({plan_len_q, BeatBytesW'(0)});
    end
  end

  // Cleared with the request, so that nothing is planned from the previous load's count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q <= '0;
    end else if (req_take) begin
      beats_left_q <= '0;
    end else if (count_q) begin
      beats_left_q <= beats_q;
    end else if (burst_issue) begin
      beats_left_q <= beats_left_q - BeatCountW'(plan_len_q);
    end
  end

  // BURST ISSUE
  // A burst counts as outstanding from its issue until its last beat leaves the R register. The
  // issue waits for the address slot to empty, which costs a cycle per burst of up to 256 beats.
  logic [OutstandingW-1:0] outstanding_q;
  logic                    ar_valid_q;
  logic [       AddrW-1:0] ar_addr_q;
  logic [             7:0] ar_len_q;
  logic                    ar_send;
  logic                    burst_end;

  assign burst_issue = plan_valid_q && !ar_valid_q && !err_q && !beat_error
                       && (outstanding_q < OutstandingW'(DmaMaxOutstanding));

  // An error beat at the port cancels an issue in the same cycle.
  assign ar_send = burst_issue && !r_error;
  assign burst_end = beat_valid_q && beat_q.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (burst_issue || m_axi_arready) begin
      ar_valid_q <= ar_send;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ar_send || burst_end) begin
      outstanding_q <= outstanding_q + OutstandingW'(ar_send) - OutstandingW'(burst_end);
    end
  end

  // LANE POSITIONS
  // Lanes 0 to 3 are the words of the next beat, and lane 4 is lane 0 of the beat after. An
  // entry of four words or more ends at most once in a beat, at the lane whose distance to the
  // entry's last word matches, so every lane is worked out in parallel from the word of lane 0.
  // Shorter entries end up to four times per beat and come from a small table.
  typedef struct packed {
    logic [EntryWordW-1:0] word;
    logic [WrapW-1:0]      wraps;  // entries ended in the lanes before
    logic                  last;
  } lane_pos_t;

  function automatic lane_pos_t short_lane(input logic [1:0] last_word, input logic [1:0] word,
                                           input int lane);
    lane_pos_t pos;
    int index;
    index = int'(word) + lane;
    pos.wraps = '0;
    for (int n = 0; n < TblLanes; n++) begin
      if (index > int'(last_word)) begin
        index = index - int'(last_word) - 1;
        pos.wraps = pos.wraps + 1'b1;
      end
    end
    pos.word = EntryWordW'(index);
    pos.last = (index == int'(last_word));
    return pos;
  endfunction

  logic      [    EntryW-1:0]                 entry_q;
  logic      [EntryWordW-1:0]                 word_q;
  logic                                       short_q;  // fewer than four words per entry
  logic      [  TblLanes-1:0][EntryWordW-1:0] lane_end_q;  // last word minus the lane
  logic      [  TblLanes-1:0]                 ends;
  lane_pos_t [    TblLanes:0]                 lane_pos;

  lane_pos_t [           3:0][    TblLanes:0] short_pos_q;  // by the word of lane 0

  // The short table is registered per load, because its compare and subtract steps in front
  // of the entry adders were too deep for one cycle.
  always_ff @(posedge clk) begin
    if (start_q) begin
      short_q <= (load_q.last_word < EntryWordW'(TblLanes - 1));
      for (int k = 0; k < TblLanes; k++) begin
        lane_end_q[k] <= load_q.last_word - EntryWordW'(k);
      end
      for (int w = 0; w < 4; w++) begin
        for (int k = 0; k <= TblLanes; k++) begin
          short_pos_q[w][k] <= short_lane(load_q.last_word[1:0], 2'(w), k);
        end
      end
    end
  end

  for (genvar k = 0; k <= TblLanes; k++) begin : g_lane_pos
    logic                  wrapped;
    logic [EntryWordW-1:0] wrap_word;

    if (k < TblLanes) begin : g_end
      assign ends[k] = (word_q == lane_end_q[k]);
    end

    // after the end at lane j, lane k holds word k - j - 1 of the next entry
    always_comb begin
      wrapped   = 1'b0;
      wrap_word = '0;
      for (int j = 0; j < k; j++) begin
        if (ends[j]) begin
          wrapped   = 1'b1;
          wrap_word = EntryWordW'(k - j - 1);
        end
      end
    end

    always_comb begin
      if (short_q) begin
        lane_pos[k] = short_pos_q[word_q[1:0]][k];
      end else begin
        lane_pos[k].word  = wrapped ? wrap_word : word_q + EntryWordW'(k);
        lane_pos[k].wraps = WrapW'(wrapped);
        lane_pos[k].last  = (k < TblLanes) && ends[k%TblLanes];
      end
    end
  end : g_lane_pos

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      word_q  <= '0;
    end else if (req_take) begin
      entry_q <= dq_dma_req.first;
      word_q  <= '0;
    end else if (beat_valid_q) begin
      entry_q <= entry_q + EntryW'(lane_pos[TblLanes].wraps);
      word_q  <= lane_pos[TblLanes].word;
    end
  end

  // BEATS TO WRITE
  logic [BeatCountW-1:0] write_left_q;
  logic                  final_beat;
  logic                  beat_write;

  assign final_beat = (write_left_q == BeatCountW'(1));
  assign beat_write = beat_valid_q && !beat_q.error && !err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_left_q <= '0;
    end else if (count_q) begin
      write_left_q <= beats_q;
    end else if (beat_valid_q) begin
      write_left_q <= write_left_q - 1'b1;
    end
  end

  // TABLE WRITE
  logic                     tbl_valid_q;
  logic                     tbl_final_q;
  tbl_wr_t                  tbl_q;
  tbl_lane_t [TblLanes-1:0] lanes;

  for (genvar k = 0; k < TblLanes; k++) begin : g_lane
    logic [TblDataW-1:0] data;

    assign data = beat_q.data[k*TblDataW+:TblDataW];
    assign lanes[k] = '{
            entry: entry_q + EntryW'(lane_pos[k].wraps),
            word: lane_pos[k].word,
            last: lane_pos[k].last,
            data: data,
            parity: even_parity(data)
        };
  end : g_lane

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_valid_q <= 1'b0;
      tbl_final_q <= 1'b0;
    end else if (beat_write || tbl_valid_q) begin
      tbl_valid_q <= beat_write;
      tbl_final_q <= beat_write && final_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_write) begin
      tbl_q <= '{
          table_id: load_q.table_id,
          bank: load_q.bank,
          valid: final_beat ? tail_lanes(load_q.words[LaneW-1:0]) : '1,
          lane: lanes
      };
    end
  end

  assign dma_tbl_valid = tbl_valid_q;
  assign dma_tbl = tbl_q;

  // COMPLETION
  // An errored load ends once the last beat of its bursts has left the R register.
  logic done_valid_q;
  logic done_error_q;

  assign complete = busy_q && ((tbl_valid_q && tbl_final_q) || (err_q && (outstanding_q == '0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_error_q <= 1'b0;
    end else if (complete || done_valid_q) begin
      done_valid_q <= complete;
      done_error_q <= complete && err_q;
    end
  end

  assign dma_dq_done_valid = done_valid_q;
  assign dma_dq_done_error = done_error_q;
  assign dma_regs_beat = beat_valid_q;

endmodule
