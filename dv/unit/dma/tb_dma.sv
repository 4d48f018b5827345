module tb_dma;
  import lbv_pkg::*;

  localparam int unsigned MaxCycles = 2_000_000;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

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
  logic dma_tbl_ready = 1'b0;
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
  int tbl_ready_pct = 100;

  // EXPECTED LOAD
  tbl_wr_t expected[$];
  bit load_active = 1'b0;
  int words_got = 0;
  int words_allowed = 0;  // words before the first error beat
  bit error_expected = 1'b0;
  int load_beats = 0;
  int req_cycle = 0;
  int first_take = -1;
  int last_take = -1;
  int first_beat = -1;
  int last_beat = -1;
  int first_ar = -1;
  int dones = 0;
  bit last_done_error = 1'b0;
  int last_load_cycles = 0;
  int last_bubbles = 0;
  int last_beat_span = 0;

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
      tbl_wr_t t;
      logic [31:0] data;
      data = mem_word(r.addr + 32'(4 * i));
      t = '0;
      t.table_id = r.table_id;
      t.bank = r.bank;
      t.valid = TblLanes'(1);
      t.lane[0].entry = 16'(int'(r.first) + i / int'(r.entry_words));
      t.lane[0].word = 7'(i % int'(r.entry_words));
      t.lane[0].last = (i % int'(r.entry_words)) == int'(r.entry_words) - 1;
      t.lane[0].data = data;
      t.lane[0].parity = ^data;
      expected.push_back(t);
    end
    error_expected = first_error >= 0;
    words_allowed = error_expected ? ((4 * first_error < words) ? 4 * first_error : words) : words;
    words_got = 0;
    load_active = 1'b1;
    req_cycle = cycle;
    first_take = -1;
    last_take = -1;
    first_beat = -1;
    last_beat = -1;
    first_ar = -1;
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
  bit r_hold = 1'b0;
  bit error_sent = 1'b0;
  bit tbl_hold = 1'b0;
  tbl_wr_t tbl_held;
  int beats_taken = 0;
  int beat_pulses = 0;
  int bursts_taken = 0;
  int page_splits = 0;
  int full_cycles = 0;
  int error_beats = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      // Nothing may be taken in reset, and the subordinate drops what it had.
      if (m_axi_rready || dq_dma_req_ready) fail("ready high in reset");
      bursts.delete();
      ar_hold  <= 1'b0;
      r_hold   <= 1'b0;
      tbl_hold <= 1'b0;
      error_sent  = 1'b0;
      load_active = 1'b0;
      beats_taken = 0;
      beat_pulses = 0;
      m_axi_rvalid  <= 1'b0;
      m_axi_arready <= 1'b0;
      dma_tbl_ready <= 1'b0;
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
        if (int'(m_axi_araddr[11:0]) + 16 * b.beats == 4096 && b.beats < 16) page_splits++;
      end
      ar_hold <= m_axi_arvalid && !m_axi_arready;
      ar_held <= {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst};
      m_axi_arready <= ($urandom_range(99) < ar_ready_pct);

      // read data channel
      if (error_before && bursts.size() > 0 && !m_axi_rready) begin
        fail("rready low while beats of an errored load are due");
      end
      if (!m_axi_rready) full_cycles++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rresp[1]) error_beats++;
      if (m_axi_rvalid && m_axi_rready) begin
        beats_taken++;
        if (first_beat < 0) first_beat = cycle;
        last_beat = cycle;
        if (m_axi_rresp[1]) error_sent = 1'b1;
        bursts[0].sent++;
        if (bursts[0].sent == bursts[0].beats) void'(bursts.pop_front());
      end
      if (m_axi_rvalid && !m_axi_rready) begin
        r_hold <= 1'b1;
      end else if (bursts.size() > 0 && cycle >= bursts[0].ready_at && $urandom_range(
              99
          ) >= r_gap_pct) begin
        logic [31:0] beat_addr;
        beat_addr = bursts[0].addr + 32'(16 * bursts[0].sent);
        r_hold <= 1'b0;
        m_axi_rvalid <= 1'b1;
        m_axi_rdata <= mem_beat(beat_addr);
        m_axi_rresp <= resp_at.exists(beat_addr) ? resp_at[beat_addr] : RespOkay;
        m_axi_rlast <= bursts[0].sent == bursts[0].beats - 1;
      end else begin
        r_hold <= 1'b0;
        m_axi_rvalid <= 1'b0;
        m_axi_rdata <= 'x;
        m_axi_rlast <= 1'b0;
      end
      if (dma_regs_beat) beat_pulses++;

      // table writes
      if (tbl_hold && (!dma_tbl_valid || dma_tbl != tbl_held)) begin
        fail("table word withdrawn or changed before it was taken");
      end
      if (dma_tbl_valid && !load_active) fail("table word with no load running");
      if (dma_tbl_valid && error_before && !tbl_hold) fail("table word written after an error");
      if (dma_tbl_valid && dma_tbl_ready && load_active) begin
        if (words_got >= words_allowed) begin
          fail($sformatf("word %0d written beyond the %0d allowed", words_got, words_allowed));
        end else if (dma_tbl != expected[words_got]) begin
          fail($sformatf("word %0d: seen %p expected %p", words_got, dma_tbl, expected[words_got]));
        end
        words_got++;
        if (first_take < 0) first_take = cycle;
        last_take = cycle;
      end
      tbl_hold <= dma_tbl_valid && !dma_tbl_ready;
      tbl_held <= dma_tbl;
      dma_tbl_ready <= ($urandom_range(99) < tbl_ready_pct);

      // completion
      if (dma_dq_done_valid) begin
        if (!load_active) begin
          fail("completion with no load running");
        end else begin
          if (dma_dq_done_error != error_expected) begin
            fail($sformatf("completion error %0d, expected %0d", dma_dq_done_error, error_expected
                 ));
          end
          if (!error_expected && words_got != expected.size()) begin
            fail($sformatf("load ended after %0d of %0d words", words_got, expected.size()));
          end
          if (bursts.size() != 0 || m_axi_arvalid) fail("load ended with beats still due");
        end
        load_active = 1'b0;
        dones++;
        last_done_error = dma_dq_done_error;
        last_load_cycles = cycle - req_cycle;
        last_bubbles = (first_take < 0) ? 0 : (last_take - first_take + 1) - words_got;
        last_beat_span = (first_beat < 0) ? 0 : last_beat - first_beat + 1;
        error_sent = 1'b0;
      end

      // request
      if (dq_dma_req_valid && dq_dma_req_ready) begin
        if (load_active && !dma_dq_done_valid) fail("request taken while a load runs");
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

  task automatic offer(input dma_req_t r);
    dq_dma_req <= r;
    dq_dma_req_valid <= 1'b1;
    do @(posedge clk); while (!dq_dma_req_ready);
    dq_dma_req_valid <= 1'b0;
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

  task automatic set_knobs(input int ar_pct, input int gap_pct, input int latency,
                           input int ready_pct);
    ar_ready_pct = ar_pct;
    r_gap_pct = gap_pct;
    r_latency = latency;
    tbl_ready_pct = ready_pct;
  endtask

  task automatic expect_done(input string name, input bit with_error);
    loads_run++;
    if (last_done_error != with_error) fail($sformatf("%s: completion status", name));
  endtask

  task automatic case_rate();
    dma_req_t r;
    int words;
    set_knobs(100, 0, 2, 100);
    words = 4096;
    r = make_req(TblSched, 0, 1, words, 32'h0002_0000);
    run_load(r);
    expect_done("rate", 1'b0);
    if (last_bubbles != 0) fail($sformatf("rate: %0d cycles without a table word", last_bubbles));
    if (last_beat_span > 4 * (words / 4))
      fail($sformatf("rate: beats spread over %0d cycles", last_beat_span));
    if (last_load_cycles > words + 40)
      fail($sformatf("rate: load took %0d cycles for %0d words", last_load_cycles, words));
    $display(
        "rate: %0d words in %0d cycles, %0d beats in %0d cycles, first arvalid %0d cycles after the request",
        words, last_load_cycles, words / 4, last_beat_span, first_ar - req_cycle);
  endtask

  task automatic case_long();
    set_knobs(70, 20, 3, 80);
    run_load(make_req(TblGraph, 3, 81, 40, 32'h0003_0f40));
    expect_done("long 81", 1'b0);
    set_knobs(40, 50, 6, 95);
    run_load(make_req(TblMech, 1000, 2, 3000, 32'h0004_5670));
    expect_done("long 2", 1'b0);
  endtask

  task automatic case_pages();
    logic [31:0] starts[5] = '{
        32'h0000_0ff0,
        32'h0001_1fe0,
        32'h0002_2f80,
        32'h0003_3f10,
        32'h0004_4800
    };
    int splits_before;
    splits_before = page_splits;
    set_knobs(60, 30, 1, 70);
    foreach (starts[i]) begin
      run_load(make_req(TblSched, i * 100, 1, 1500 + 37 * i, starts[i]));
      expect_done("4 KB", 1'b0);
    end
    if (page_splits - splits_before < 4) fail("4 KB: too few bursts cut at a page end");
  endtask

  task automatic case_entries();
    int sizes [4] = '{1, 2, 33, 81};
    int counts[4] = '{13, 7, 7, 5};
    set_knobs(80, 25, 2, 60);
    foreach (sizes[i]) begin
      for (int variant = 0; variant < 3; variant++) begin
        run_load(
            make_req(
            i == 3 ? TblGraph : TblLeg, variant * 17, sizes[i], counts[i] + variant, random_addr()
            ));
        expect_done("entry sizes", 1'b0);
      end
    end
  endtask

  task automatic case_back_to_back();
    set_knobs(100, 10, 1, 100);
    for (int i = 0; i < 6; i++) begin
      run_load(make_req(TblObs, i, 1, 1 + 9 * i, random_addr()));
      expect_done("back to back", 1'b0);
    end
  endtask

  task automatic case_errors();
    logic [31:0] base;
    // mid-burst error, SLVERR
    set_knobs(80, 20, 2, 70);
    base = 32'h0005_0000;
    resp_at[base+32'(16*20)] = RespSlvErr;
    run_load(make_req(TblMech, 0, 2, 200, base));
    expect_done("error mid-burst", 1'b1);
    resp_at.delete();

    // error on the last beat, DECERR
    base = 32'h0006_0100;
    resp_at[base+32'(16*57)] = RespDecErr;
    run_load(make_req(TblGraph, 0, 81, 3, base));  // 243 words, 61 beats
    expect_done("error near the end", 1'b1);
    resp_at.delete();
    resp_at[base+32'(16*60)] = RespDecErr;
    run_load(make_req(TblGraph, 0, 81, 3, base));
    expect_done("error on the last beat", 1'b1);
    resp_at.delete();

    // error on the first beat with the table stalled, then two errors in one load
    set_knobs(100, 0, 1, 10);
    base = 32'h0007_0ff0;
    resp_at[base] = RespSlvErr;
    run_load(make_req(TblSched, 0, 1, 400, base));
    expect_done("error on the first beat", 1'b1);
    resp_at.delete();
    set_knobs(50, 40, 4, 50);
    resp_at[base+32'(16*33)] = RespDecErr;
    resp_at[base+32'(16*35)] = RespSlvErr;
    run_load(make_req(TblSched, 0, 1, 400, base));
    expect_done("two errors", 1'b1);
    resp_at.delete();

    // a clean load after the errors
    run_load(make_req(TblSched, 5, 1, 300, base));
    expect_done("after errors", 1'b0);
  endtask

  task automatic case_reset();
    dma_req_t r;
    set_knobs(100, 30, 2, 30);
    r = make_req(TblSched, 0, 1, 2000, 32'h0008_0000);
    offer(r);
    // reset in the middle of a burst
    while (!(bursts.size() > 0 && bursts[0].sent > 0)) @(posedge clk);
    #3 rst_n = 1'b0;
    idle(3);
    // The request is raised with the release, so it is offered in the first cycle after reset.
    r = make_req(TblHeat, 7, 1, 333, 32'h0009_0fa0);
    #3 rst_n = 1'b1;
    dq_dma_req = r;
    dq_dma_req_valid = 1'b1;
    @(posedge clk);
    if (!dq_dma_req_ready) fail("reset: request not taken in the first cycle after reset");
    dq_dma_req_valid <= 1'b0;
    wait_done();
    expect_done("after reset", 1'b0);
  endtask

  task automatic case_random(input int count);
    for (int i = 0; i < count; i++) begin
      dma_req_t r;
      int entry_words;
      int entries;
      set_knobs($urandom_range(20, 100), $urandom_range(0, 60), $urandom_range(1, 8),
                $urandom_range(20, 100));
      entry_words = $urandom_range(1, 81);
      entries = $urandom_range(1, 2000 / entry_words + 1);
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
    idle(5);
    if (m_axi_arvalid) fail("arvalid before the first request");

    case_rate();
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
    // The buffer must have filled, so that rready was seen low.
    if (full_cycles == 0) fail("the beat buffer never filled");
    $display("%0d loads, %0d completions, %0d bursts, %0d beats, %0d page splits", loads_run,
             dones, bursts_taken, beats_taken, page_splits);
    $display("%0d cycles with the buffer full, %0d error beats", full_cycles, error_beats);
    if (errors == 0) begin
      $display("PASS tb_dma");
    end else begin
      $display("FAIL tb_dma: %0d errors", errors);
    end
    $finish;
  end

endmodule
