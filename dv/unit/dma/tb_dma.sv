module tb_dma;
  import lbv_pkg::*;

  localparam int unsigned MaxCycles = 2_000_000;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // Latency bounds of the design, in cycles
  localparam int IssueLatency = 5;  // request taken to the first arvalid
  localparam int WriteLatency = 2;  // beat taken to its table write
  localparam int DoneLatency = 8;  // last beat taken to the completion pulse

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  logic dq_dma_req_valid = 1'b0;
  logic dq_dma_req_ready;
  dma_req_t dq_dma_req = '0;
  logic dma_dq_done_valid;
  logic dma_dq_done_error;
  logic dma_tbl_valid;
  logic dma_tbl_ready;
  tbl_wr_t dma_tbl;
  logic dma_regs_beat;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [127:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = RespOkay;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;

  lbv_dma u_dut (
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
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready)
  );

  int errors = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string what);
    $error("%s (cycle %0d)", what, cycle);
    errors++;
  endfunction

  initial begin
    #(10 * MaxCycles);
    $error("watchdog: test did not finish");
    $fatal(1, "FAIL tb_dma");
  end

  // MEMORY
  // Every 32-bit word holds a hash of its byte address. Beats listed in resp_at answer with an
  // error.
  logic [1:0] resp_at[logic [31:0]];

  function automatic logic [31:0] mem_word(input logic [31:0] byte_addr);
    logic [31:0] x;
    x = byte_addr ^ 32'h5bd1_e995;
    x = x * 32'h9e37_79b1;
    x = x ^ (x >> 15);
    x = x * 32'h85eb_ca6b;
    return x ^ (x >> 13);
  endfunction

  function automatic logic [127:0] mem_beat(input logic [31:0] beat_addr);
    logic [127:0] beat;
    for (int lane = 0; lane < 4; lane++) begin
      beat[32*lane+:32] = mem_word(beat_addr + 32'(4 * lane));
    end
    return beat;
  endfunction

  // KNOBS
  int ar_ready_pct = 100;
  int r_gap_pct = 0;
  int r_latency = 2;

  // EXPECTED LOAD
  // The table bus of the block takes a DMA write in every cycle of a load.
  tbl_lane_t expected[$];
  tbl_id_e expected_table;
  logic expected_bank;
  bit load_active = 1'b0;
  int words_got = 0;
  int words_allowed = 0;  // words of the beats before the first error
  bit error_expected = 1'b0;
  int load_beats = 0;
  int req_cycle = 0;
  int writes = 0;
  int first_take = -1;
  int last_take = -1;
  int first_beat = -1;
  int last_beat = -1;
  int first_ar = -1;
  int load_beats_taken = 0;
  int dones = 0;
  bit last_done_error = 1'b0;
  int last_load_cycles = 0;
  int last_write_span = 0;
  int last_beat_span = 0;
  int last_first_ar = 0;
  int last_first_write = 0;
  int last_writes = 0;

  assign dma_tbl_ready = rst_n && (dq_dma_req_valid || load_active);

  function automatic void start_load(input dma_req_t r);
    int first_error;
    int words;
    words = int'(r.total_words);
    load_beats = (words + 3) / 4;
    first_error = -1;
    for (int k = 0; k < load_beats; k++) begin
      if (resp_at.exists(r.addr + 32'(16 * k))) begin
        first_error = k;
        break;
      end
    end
    expected.delete();
    for (int i = 0; i < words; i++) begin
      tbl_lane_t t;
      logic [31:0] data;
      data = mem_word(r.addr + 32'(4 * i));
      t.entry = 16'(int'(r.first) + i / int'(r.entry_words));
      t.word = 7'(i % int'(r.entry_words));
      t.last = (i % int'(r.entry_words)) == int'(r.entry_words) - 1;
      t.data = data;
      t.parity = ^data;
      expected.push_back(t);
    end
    expected_table = r.table_id;
    expected_bank = r.bank;
    error_expected = first_error >= 0;
    words_allowed = error_expected ? 4 * first_error : words;
    words_got = 0;
    writes = 0;
    load_active = 1'b1;
    req_cycle = cycle;
    first_take = -1;
    last_take = -1;
    first_beat = -1;
    last_beat = -1;
    first_ar = -1;
    load_beats_taken = 0;
  endfunction

  // SUBORDINATE
  typedef struct {
    logic [31:0] addr;
    int beats;
    int sent;
    int ready_at;
  } burst_t;

  burst_t bursts[$];
  bit ar_hold = 1'b0;
  logic [44:0] ar_held;
  bit error_sent = 1'b0;
  int beats_taken = 0;
  int beat_pulses = 0;
  int bursts_taken = 0;
  int full_bursts = 0;
  int page_splits = 0;
  int error_beats = 0;
  int resets_with_beats_due = 0;
  int reqs_taken = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      // Nothing may be taken in reset, and the subordinate drops what it had.
      if (m_axi_rready || dq_dma_req_ready || m_axi_arvalid || dma_tbl_valid) begin
        fail("valid or ready high in reset");
      end
      if (bursts.size() > 0) resets_with_beats_due++;
      bursts.delete();
      ar_hold <= 1'b0;
      error_sent  = 1'b0;
      load_active = 1'b0;
      beats_taken = 0;
      beat_pulses = 0;
      m_axi_rvalid  <= 1'b0;
      m_axi_arready <= 1'b0;
    end else begin
      bit error_before;
      error_before = error_sent;

      // address channel
      if (ar_hold && (!m_axi_arvalid
                      || {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst} != ar_held)) begin
        fail("read address withdrawn or changed before arready");
      end
      if (m_axi_arvalid) begin
        if (first_ar < 0) first_ar = cycle;
        if (!load_active) fail("arvalid with no load running");
        if (m_axi_arsize != 3'd4 || m_axi_arburst != 2'b01 || m_axi_araddr[3:0] != 0) begin
          fail(
              $sformatf(
              "illegal burst: size %0d burst %0d addr %h", m_axi_arsize, m_axi_arburst, m_axi_araddr
              ));
        end
        if (int'(m_axi_araddr[11:0]) + 16 * (int'(m_axi_arlen) + 1) > 4096) begin
          fail($sformatf("burst at %h of %0d beats crosses 4 KB", m_axi_araddr, m_axi_arlen + 1));
        end
        if (int'(m_axi_arlen) + 1 > DmaMaxBurst) fail("burst longer than 256 beats");
        if (error_before && !ar_hold) fail("burst issued after an error response");
        if (bursts.size() + 1 > DmaMaxOutstanding) fail("more than two bursts outstanding");
      end
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t b;
        b.addr = m_axi_araddr;
        b.beats = int'(m_axi_arlen) + 1;
        b.sent = 0;
        b.ready_at = cycle + r_latency;
        bursts.push_back(b);
        bursts_taken++;
        if (b.beats == DmaMaxBurst) full_bursts++;
        if (int'(m_axi_araddr[11:0]) + 16 * b.beats == 4096 && b.beats < DmaMaxBurst) begin
          page_splits++;
        end
      end
      ar_hold <= m_axi_arvalid && !m_axi_arready;
      ar_held <= {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst};
      m_axi_arready <= ($urandom_range(99) < ar_ready_pct);

      // read data channel
      if (bursts.size() > 0 && !m_axi_rready) fail("rready low while a burst is outstanding");
      if (m_axi_rvalid && m_axi_rready && m_axi_rresp[1]) error_beats++;
      if (m_axi_rvalid && m_axi_rready) begin
        beats_taken++;
        load_beats_taken++;
        if (first_beat < 0) first_beat = cycle;
        last_beat = cycle;
        if (m_axi_rresp[1]) error_sent = 1'b1;
        bursts[0].sent++;
        if (bursts[0].sent == bursts[0].beats) void'(bursts.pop_front());
      end
      if (m_axi_rvalid && !m_axi_rready) begin
        // hold the beat
      end else if (bursts.size() > 0 && cycle >= bursts[0].ready_at && $urandom_range(
              99
          ) >= r_gap_pct) begin
        logic [31:0] beat_addr;
        beat_addr = bursts[0].addr + 32'(16 * bursts[0].sent);
        m_axi_rvalid <= 1'b1;
        m_axi_rdata  <= mem_beat(beat_addr);
        m_axi_rresp  <= resp_at.exists(beat_addr) ? resp_at[beat_addr] : RespOkay;
        m_axi_rlast  <= bursts[0].sent == bursts[0].beats - 1;
      end else begin
        m_axi_rvalid <= 1'b0;
        m_axi_rdata  <= 'x;
        m_axi_rlast  <= 1'b0;
      end
      if (dma_regs_beat) beat_pulses++;

      // table writes
      if (dma_tbl_valid) begin
        bit gap;
        if (!dma_tbl_ready) fail("table write while the table bus is not ready");
        if (!load_active) fail("table write with no load running");
        if (dma_tbl.table_id != expected_table || dma_tbl.bank != expected_bank) begin
          fail("table write to the wrong table or bank");
        end
        gap = 1'b0;
        for (int k = 0; k < TblLanes; k++) begin
          if (!dma_tbl.valid[k]) begin
            gap = 1'b1;
          end else if (gap) begin
            fail($sformatf("lanes %b do not start at lane 0 without a gap", dma_tbl.valid));
          end else if (words_got >= words_allowed) begin
            fail($sformatf("word %0d written beyond the %0d allowed", words_got, words_allowed));
          end else begin
            if (dma_tbl.lane[k] != expected[words_got]) begin
              fail($sformatf(
                   "word %0d in lane %0d: seen %p expected %p",
                   words_got,
                   k,
                   dma_tbl.lane[k],
                   expected[words_got]
                   ));
            end
            words_got++;
          end
        end
        if (dma_tbl.valid == '0) fail("table write with no lane");
        if (dma_tbl.valid != '1 && words_got != expected.size()) begin
          fail($sformatf("write of lanes %b before the end of the load", dma_tbl.valid));
        end
        writes++;
        if (first_take < 0) first_take = cycle;
        last_take = cycle;
      end

      // completion
      if (dma_dq_done_valid) begin
        if (!load_active) begin
          fail("completion with no load running");
        end else begin
          if (dma_dq_done_error != error_expected) begin
            fail($sformatf("completion error %0d, expected %0d", dma_dq_done_error, error_expected
                 ));
          end
          if (words_got != words_allowed) begin
            fail($sformatf("load ended after %0d words, expected %0d", words_got, words_allowed));
          end
          if (bursts.size() != 0 || m_axi_arvalid) fail("load ended with beats still due");
          if (last_beat < 0 || cycle - last_beat > DoneLatency) begin
            fail($sformatf("completion %0d cycles after the last beat", cycle - last_beat));
          end
        end
        load_active = 1'b0;
        dones++;
        last_done_error = dma_dq_done_error;
        last_load_cycles = cycle - req_cycle;
        last_write_span = (first_take < 0) ? 0 : last_take - first_take + 1;
        last_beat_span = (first_beat < 0) ? 0 : last_beat - first_beat + 1;
        last_first_ar = first_ar - req_cycle;
        last_first_write = first_take - first_beat;
        last_writes = writes;
        error_sent = 1'b0;
      end

      // request
      if (dq_dma_req_valid && dq_dma_req_ready) begin
        if (load_active) fail("request taken while a load runs");
        reqs_taken++;
        start_load(dq_dma_req);
      end
    end
  end

  // REQUESTS

  function automatic dma_req_t make_req(input int table_id, input int first, input int entry_words,
                                        input int entries, input logic [31:0] addr);
    dma_req_t r;
    r.table_id = tbl_id_e'(table_id);
    r.bank = 1'($urandom_range(1));
    r.first = 16'(first);
    r.entry_words = 7'(entry_words);
    r.total_words = 24'(entry_words * entries);
    r.addr = addr;
    return r;
  endfunction

  // Requests are driven at the falling edge and dropped just after the rising edge that the
  // checks saw take them.
  task automatic offer(input dma_req_t r);
    int start_reqs;
    start_reqs = reqs_taken;
    @(negedge clk);
    dq_dma_req = r;
    dq_dma_req_valid = 1'b1;
    do begin
      @(posedge clk);
      #1;
    end while (reqs_taken == start_reqs);
    dq_dma_req_valid = 1'b0;
  endtask

  task automatic wait_done();
    int start_dones;
    start_dones = dones;
    while (dones == start_dones) @(posedge clk);
  endtask

  task automatic run_load(input dma_req_t r);
    offer(r);
    wait_done();
  endtask

  function automatic logic [31:0] random_addr();
    return {4'h1, 24'($urandom), 4'h0};
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // CASES
  int loads_run = 0;

  task automatic set_knobs(input int ar_pct, input int gap_pct, input int latency);
    ar_ready_pct = ar_pct;
    r_gap_pct = gap_pct;
    r_latency = latency;
  endtask

  task automatic expect_done(input string name, input bit with_error);
    loads_run++;
    if (last_done_error != with_error) fail($sformatf("%s: completion status", name));
  endtask

  // With no gaps from the subordinate, N beats arrive in N cycles and are written in N cycles.
  task automatic case_rate(input int words, input logic [31:0] addr, input int latency);
    int beats;
    int bound;
    set_knobs(100, 0, latency);
    beats = (words + 3) / 4;
    run_load(make_req(TblSched, 0, 1, words, addr));
    expect_done("rate", 1'b0);
    if (last_beat_span != beats) begin
      fail($sformatf("rate: %0d beats arrived over %0d cycles", beats, last_beat_span));
    end
    if (last_writes != beats || last_write_span != beats) begin
      fail($sformatf(
           "rate: %0d beats written in %0d writes over %0d cycles",
           beats,
           last_writes,
           last_write_span
           ));
    end
    if (last_first_ar > IssueLatency)
      fail($sformatf("rate: first arvalid after %0d cycles", last_first_ar));
    if (last_first_write != WriteLatency) begin
      fail($sformatf("rate: first write %0d cycles after the first beat", last_first_write));
    end
    // request to arvalid, address handshake, subordinate latency, beats, write, completion
    bound = IssueLatency + 1 + latency + beats + WriteLatency + 1;
    if (last_load_cycles > bound) begin
      fail($sformatf(
           "rate: load of %0d beats took %0d cycles, bound %0d", beats, last_load_cycles, bound));
    end
    $display("rate: %0d beats from %h in %0d cycles (bound %0d), written over %0d cycles", beats,
             addr, last_load_cycles, bound, last_write_span);
  endtask

  task automatic case_long();
    set_knobs(70, 20, 3);
    run_load(make_req(TblGraph, 3, 81, 40, 32'h0003_0f40));
    expect_done("long 81", 1'b0);
    set_knobs(40, 50, 6);
    run_load(make_req(TblMech, 1000, 2, 3000, 32'h0004_5670));
    expect_done("long 2", 1'b0);
  endtask

  task automatic case_pages();
    logic [31:0] starts[5] = '{
        32'h0000_0ff0,
        32'h0001_1fe0,
        32'h0002_2f80,
        32'h0003_3f10,
        32'h0004_4810
    };
    int splits_before;
    splits_before = page_splits;
    set_knobs(60, 30, 1);
    foreach (starts[i]) begin
      run_load(make_req(TblSched, i * 100, 1, 4500 + 37 * i, starts[i]));
      expect_done("4 KB", 1'b0);
    end
    if (page_splits - splits_before < 5) fail("4 KB: too few bursts cut at a page end");
  endtask

  task automatic case_entries();
    int sizes [5] = '{1, 2, 3, 33, 81};
    int counts[5] = '{13, 7, 7, 7, 5};
    set_knobs(80, 25, 2);
    foreach (sizes[i]) begin
      for (int variant = 0; variant < 4; variant++) begin
        run_load(make_req(
                 sizes[i] == 81 ? TblGraph : TblLeg,
                 variant * 17,
                 sizes[i],
                 counts[i] + variant,
                 random_addr()
                 ));
        expect_done("entry sizes", 1'b0);
      end
    end
  endtask

  // Each request is offered while the previous load runs, so it is taken with the completion.
  task automatic case_back_to_back();
    int dones_before;
    set_knobs(100, 10, 1);
    dones_before = dones;
    for (int i = 0; i < 6; i++) begin
      offer(make_req(TblObs, i, 1, 1 + 9 * i, random_addr()));
      loads_run++;
    end
    wait_done();
    if (dones - dones_before != 6) fail("back to back: completions lost");
  endtask

  task automatic case_errors();
    logic [31:0] base;
    // mid-burst error, SLVERR
    set_knobs(80, 20, 2);
    base = 32'h0005_0000;
    resp_at[base+32'(16*20)] = RespSlvErr;
    run_load(make_req(TblMech, 0, 2, 200, base));
    expect_done("error mid-burst", 1'b1);
    resp_at.delete();

    // error in the second of two long bursts, with no gaps
    set_knobs(100, 0, 2);
    base = 32'h000a_0000;
    resp_at[base+32'(16*300)] = RespSlvErr;
    run_load(make_req(TblGraph, 0, 81, 40, base));  // 3,240 words, 810 beats
    expect_done("error in the second burst", 1'b1);
    resp_at.delete();

    // errors around the issue of the third burst, which comes as the second one starts
    for (int seam = 254; seam <= 259; seam++) begin
      base = 32'h000b_0000 + 32'(seam << 12);
      resp_at[base+32'(16*seam)] = RespSlvErr;
      run_load(make_req(TblSched, 0, 1, 2400, base));  // 600 beats
      expect_done("error at the burst seam", 1'b1);
      resp_at.delete();
    end

    // error on the last beat, DECERR, with the last beat full and partly used
    set_knobs(80, 20, 2);
    base = 32'h0006_0100;
    resp_at[base+32'(16*57)] = RespDecErr;
    run_load(make_req(TblGraph, 0, 81, 3, base));  // 243 words, 61 beats
    expect_done("error near the end", 1'b1);
    resp_at.delete();
    resp_at[base+32'(16*60)] = RespDecErr;
    run_load(make_req(TblGraph, 0, 81, 3, base));
    expect_done("error on the last beat", 1'b1);
    resp_at.delete();
    resp_at[base+32'(16*59)] = RespSlvErr;
    run_load(make_req(TblSched, 0, 1, 240, base));  // 60 beats, all full
    expect_done("error on the last full beat", 1'b1);
    resp_at.delete();

    // error on the first beat, then two errors in one load
    set_knobs(100, 0, 1);
    base = 32'h0007_0ff0;
    resp_at[base] = RespSlvErr;
    run_load(make_req(TblSched, 0, 1, 400, base));
    expect_done("error on the first beat", 1'b1);
    resp_at.delete();
    set_knobs(50, 40, 4);
    resp_at[base+32'(16*33)] = RespDecErr;
    resp_at[base+32'(16*35)] = RespSlvErr;
    run_load(make_req(TblSched, 0, 1, 400, base));
    expect_done("two errors", 1'b1);
    resp_at.delete();

    // a clean load after the errors
    run_load(make_req(TblSched, 5, 1, 300, base));
    expect_done("after errors", 1'b0);
  endtask

  task automatic reset_mid_burst();
    while (!(bursts.size() > 0 && bursts[0].sent > 0)) @(posedge clk);
    #3 rst_n = 1'b0;
    idle(3);
  endtask

  task automatic case_reset();
    dma_req_t r;
    int resets_before;
    int reqs_before;
    resets_before = resets_with_beats_due;

    // reset in a burst, then no arvalid until the next load
    set_knobs(100, 30, 2);
    offer(make_req(TblSched, 0, 1, 2000, 32'h0008_0000));
    reset_mid_burst();
    #3 rst_n = 1'b1;
    for (int i = 0; i < 8; i++) begin
      @(posedge clk);
      if (m_axi_arvalid || dma_tbl_valid) fail("reset: read or write before the next load");
    end
    run_load(make_req(TblLeg, 2, 33, 11, 32'h0008_8f00));
    expect_done("after reset", 1'b0);

    // The request is raised with the release, so it is offered in the first cycle after reset.
    set_knobs(70, 40, 3);
    offer(make_req(TblGraph, 0, 81, 30, 32'h0009_0000));
    reset_mid_burst();
    r = make_req(TblHeat, 7, 1, 333, 32'h0009_0fa0);
    reqs_before = reqs_taken;
    #3 rst_n = 1'b1;
    dq_dma_req = r;
    dq_dma_req_valid = 1'b1;
    @(posedge clk);
    #1;
    if (reqs_taken == reqs_before) fail("reset: request not taken in the first cycle after reset");
    dq_dma_req_valid <= 1'b0;
    wait_done();
    expect_done("request at the release", 1'b0);
    if (resets_with_beats_due - resets_before != 2) fail("reset: no beats were due at a reset");
  endtask

  task automatic case_random(input int count);
    for (int i = 0; i < count; i++) begin
      dma_req_t r;
      int entry_words;
      int entries;
      set_knobs($urandom_range(20, 100), $urandom_range(0, 60), $urandom_range(1, 8));
      entry_words = $urandom_range(1, 81);
      entries = $urandom_range(1, 4000 / entry_words + 1);
      r = make_req($urandom_range(10), $urandom_range(100), entry_words, entries, random_addr());
      if ($urandom_range(9) == 0) begin
        resp_at[r.addr+32'(16*$urandom_range((entry_words*entries+3)/4-1))] = RespDecErr;
      end
      run_load(r);
      loads_run++;
      resp_at.delete();
      idle($urandom_range(3));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));
    idle(4);
    #3 rst_n = 1'b1;
    for (int i = 0; i < 5; i++) begin
      @(posedge clk);
      if (m_axi_arvalid) fail("arvalid before the first request");
    end

    case_rate(16384, 32'h0002_0000, 2);
    case_rate(4093, 32'h0003_0a50, 5);
    case_long();
    case_pages();
    case_entries();
    case_back_to_back();
    case_errors();
    case_reset();
    case_random(40);
    idle(20);

    if (beat_pulses != beats_taken) begin
      fail($sformatf("beat pulses %0d, beats taken %0d", beat_pulses, beats_taken));
    end
    if (dones != loads_run) begin
      fail($sformatf("%0d completions for %0d checked loads", dones, loads_run));
    end
    if (full_bursts == 0) fail("no burst of 256 beats");
    $display(
        "%0d loads, %0d completions, %0d bursts (%0d of 256 beats), %0d beats, %0d page splits",
        loads_run, dones, bursts_taken, full_bursts, beats_taken, page_splits);
    $display("%0d error beats", error_beats);
    if (errors == 0) begin
      $display("PASS tb_dma");
    end else begin
      $display("FAIL tb_dma: %0d errors", errors);
    end
    $finish;
  end

endmodule
