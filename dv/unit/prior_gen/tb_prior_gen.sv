// Prior generator test: mechanism lists merged by box-plus, window layout, both halves, parity errors.
module tb_prior_gen;
  import lbv_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam int unsigned SlotWords = 24;
  localparam int unsigned MechEntries = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic start_valid = 0, start_ready, start_half = 0;
  job_t start_job = '0;
  logic done, done_parity;
  ctx_cfg_t [NumCtx-1:0] cfg = '0;
  tmpl_dir_t [MaxTemplates-1:0] tmpl = '0;
  logic tbl_valid = 0;
  tbl_wr_t tbl = '0;
  logic rd_en = 0, rd_half = 0;
  logic [WordW-1:0] rd_word = 0;
  llr_t [NumBanks-1:0] rd_prior;
  logic parity_valid;
  logic [15:0] parity_entry;

  lbv_prior_gen #(
      .NumCtx(NumCtx),
      .SlotWords(SlotWords),
      .MechEntries(MechEntries)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sch_pg_start_valid(start_valid),
      .sch_pg_start_ready(start_ready),
      .sch_pg_start_job(start_job),
      .sch_pg_start_half(start_half),
      .pg_sch_done(done),
      .pg_sch_done_parity(done_parity),
      .regs_pg_cfg(cfg),
      .regs_pg_tmpl(tmpl),
      .regs_pg_pwl_shift(4'd0),
      .regs_all_tbl_valid(tbl_valid),
      .regs_all_tbl(tbl),
      .eng_pg_rd_en(rd_en),
      .eng_pg_rd_half(rd_half),
      .eng_pg_rd_word(rd_word),
      .pg_eng_rd_prior(rd_prior),
      .pg_regs_parity_valid(parity_valid),
      .pg_regs_parity_entry(parity_entry)
  );

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #20_000_000;
    $error("watchdog: test did not finish");
    $fatal(1, "FAIL tb_prior_gen");
  end

  task automatic check(input string what, input int seen, input int expected);
    checks++;
    if (seen != expected) begin
      $error("%s: seen %0d expected %0d", what, seen, expected);
      errors++;
    end
  endtask

  // REFERENCE MODEL (interface specification, Priors)
  int corr_table[8] = '{5, 3, 2, 1, 1, 0, 0, 0};

  function automatic int corr(input int x);
    int step;
    step = x / 4;
    if (step > 7) step = 7;
    return corr_table[step];
  endfunction

  function automatic int sat8(input int x);
    if (x > 127) return 127;
    if (x < -127) return -127;
    return x;
  endfunction

  function automatic int iabs(input int x);
    return x < 0 ? -x : x;
  endfunction

  function automatic int boxplus(input int a, input int b);
    int s;
    int m;
    int t;
    s = ((a < 0) != (b < 0)) ? -1 : 1;
    m = iabs(a) < iabs(b) ? iabs(a) : iabs(b);
    t = m + corr(iabs(a) + iabs(b)) - corr(iabs(iabs(a) - iabs(b)));
    if (t < 0) t = 0;
    return sat8(s * t);
  endfunction

  // Mechanism memory as the host wrote it: kind and arg of four mechanisms per slot.
  bit [1:0] mech_kind[MechEntries][4];
  bit [7:0] mech_arg[MechEntries][4];
  bit entry_bad[MechEntries];

  function automatic int model_prior(input int entry);
    int acc;
    bit have;
    have = 0;
    acc  = 0;
    for (int i = 0; i < 4; i++) begin
      int llr;
      // Only static mechanisms exist until the schedule tables are built.
      if (mech_kind[entry][i] != 1) continue;
      llr = $signed(mech_arg[entry][i]);
      if (llr == -128) llr = -127;
      acc  = have ? boxplus(acc, llr) : llr;
      have = 1;
    end
    return have ? acc : 127;
  endfunction

  function automatic int template_of(input ctx_cfg_t c, input int j, input int n, input bit first,
                                     input bit last);
    int start_kind;
    int end_kind;
    int index;
    start_kind = (j != 0) ? 0 : (first ? 2 : 1);
    end_kind = (j != n - 1) ? 0 : (last ? 2 : 1);
    index = 3 * start_kind + end_kind + 9 * (j % 2);
    return (c.pos_map >> (4 * index)) & 15;
  endfunction

  // Expected contents of each half: -1000 where nothing is defined.
  int expected[2][SlotWords][NumBanks];
  bit expect_parity;
  int bad_entries[$];

  function automatic void model_job(input job_t job, input bit half);
    int base;
    expect_parity = 0;
    bad_entries.delete();
    base = 0;
    for (int j = 0; j < job.rounds; j++) begin
      int t;
      t = template_of(cfg[job.ctx], j, job.rounds, job.flags.exp_first, job.flags.exp_last);
      for (int w = 0; w < tmpl[t].words; w++) begin
        if (base + w >= SlotWords) break;
        for (int b = 0; b < NumBanks; b++) begin
          int entry;
          entry = tmpl[t].col_base + 128 * w + b;
          expected[half][base+w][b] = model_prior(entry);
          if (entry_bad[entry]) begin
            expect_parity = 1;
            bad_entries.push_back(entry);
          end
        end
      end
      base += tmpl[t].words;
    end
  endfunction

  // DRIVERS
  task automatic table_write(input int entry, input bit [31:0] low, input bit [31:0] high,
                             input bit bad);
    @(negedge clk);
    tbl_valid = 1;
    tbl.table_id = TblMech;
    tbl.entry = 16'(entry);
    tbl.word = 0;
    tbl.last = 0;
    tbl.data = low;
    tbl.parity = ^low;
    @(negedge clk);
    tbl.word   = 1;
    tbl.last   = 1;
    tbl.data   = high;
    tbl.parity = (^high) ^ bad;
    @(negedge clk);
    tbl_valid = 0;
  endtask

  task automatic write_mech(input int entry, input int kinds[4], input int args[4], input bit bad);
    bit [39:0] bits;
    for (int i = 0; i < 4; i++) begin
      mech_kind[entry][i] = 2'(kinds[i]);
      mech_arg[entry][i] = 8'(args[i]);
      bits[10*i+:10] = {2'(kinds[i]), 8'(args[i])};
    end
    entry_bad[entry] = bad;
    table_write(entry, bits[31:0], {24'd0, bits[39:32]}, bad);
  endtask

  function automatic int random_arg();
    case ($urandom_range(
        0, 5
    ))
      0: return 127;
      1: return -128;
      2: return -127;
      3: return $urandom_range(0, 8) - 4;
      default: return $urandom_range(0, 255) - 128;
    endcase
  endfunction

  // A list of n mechanisms spread over the four places, with others none or schedule-driven.
  task automatic random_entry(input int entry, input bit bad);
    int kinds[4];
    int args [4];
    int n;
    n = $urandom_range(0, 4);
    for (int i = 0; i < 4; i++) begin
      kinds[i] = 0;
      args[i]  = $urandom_range(0, 255);
    end
    for (int k = 0; k < n; k++) begin
      int place;
      do place = $urandom_range(0, 3); while (kinds[place] == 1);
      kinds[place] = 1;
      args[place]  = random_arg();
    end
    for (int i = 0; i < 4; i++) begin
      if (kinds[i] == 0 && $urandom_range(0, 3) == 0) kinds[i] = $urandom_range(2, 3);
    end
    write_mech(entry, kinds, args, bad);
  endtask

  task automatic run_job(input job_t job, input bit half, input bit overlap_read);
    int parity_pulses;
    bit done_seen;
    model_job(job, half);
    if ($test$plusargs("trace"))
      $display(
          "[%0d] job ctx %0d rounds %0d first %0d last %0d half %0d",
          cycle,
          job.ctx,
          job.rounds,
          job.flags.exp_first,
          job.flags.exp_last,
          half
      );
    @(negedge clk);
    start_valid = 1;
    start_job   = job;
    start_half  = half;
    do @(posedge clk); while (!start_ready);
    @(negedge clk);
    start_valid = 0;
    start_job = '0;
    parity_pulses = 0;
    done_seen = 0;
    fork
      begin
        int guard;
        guard = 0;
        while (!done_seen) begin
          @(posedge clk);
          if (parity_valid) begin
            parity_pulses++;
            if (bad_entries.size() == 0 || !(parity_entry inside {bad_entries})) begin
              $error("parity report for entry %0d not expected", parity_entry);
              errors++;
            end
          end
          if (done) begin
            done_seen = 1;
            check("done parity flag", done_parity, expect_parity);
          end
          if (++guard > 5000) begin
            $error("prior generation never finished");
            errors++;
            break;
          end
        end
      end
      if (overlap_read) begin
        // The other half is read while this one fills.
        check_half(!half, 0);
      end
    join
    check("parity reports", parity_pulses > 0, expect_parity);
    @(posedge clk);
    check("done is one cycle", done, 0);
  endtask

  task automatic check_half(input bit half, input bit wait_done);
    for (int w = 0; w < SlotWords; w++) begin
      @(negedge clk);
      rd_en   = 1;
      rd_half = half;
      rd_word = WordW'(w);
      @(negedge clk);
      rd_en   = 0;
      rd_word = '1;
      for (int b = 0; b < NumBanks; b++) begin
        if (expected[half][w][b] != -1000) begin
          check($sformatf("half %0d word %0d bank %0d", half, w, b), rd_prior[b],
                expected[half][w][b]);
        end
      end
    end
  endtask

  // BOX-PLUS CELL, EVERY PAIR OF OPERANDS
  logic bp_a_sign = 0, bp_b_sign = 0, bp_sign;
  mag_t bp_a_mag = 0, bp_b_mag = 0, bp_mag;

  lbv_boxplus u_boxplus (
      .a_sign(bp_a_sign),
      .a_mag (bp_a_mag),
      .b_sign(bp_b_sign),
      .b_mag (bp_b_mag),
      .sign  (bp_sign),
      .mag   (bp_mag)
  );

  task automatic test_boxplus_cell();
    for (int a = -127; a <= 127; a++) begin
      for (int b = -127; b <= 127; b++) begin
        int expected;
        bp_a_sign = a < 0;
        bp_a_mag  = mag_t'(iabs(a));
        bp_b_sign = b < 0;
        bp_b_mag  = mag_t'(iabs(b));
        #1;
        expected = boxplus(a, b);
        check($sformatf("box-plus %0d %0d", a, b), bp_sign ? -int'(bp_mag) : int'(bp_mag),
              expected);
        if (expected == 0) check($sformatf("box-plus %0d %0d sign of zero", a, b), bp_sign, 0);
      end
    end
  endtask

  // TESTS
  task automatic test_directed_merges();
    int kinds [4];
    int args  [4];
    // Pairs that reach every step of the correction table, and both signs.
    int values[$] = '{0, 1, 2, 3, 4, 5, 7, 8, 12, 15, 16, 20, 27, 28, 31, 32, 63, 100, 126, 127};
    int entry;
    entry = 0;
    foreach (values[i]) begin
      foreach (values[k]) begin
        for (int sign = 0; sign < 4; sign++) begin
          if (entry >= 1024) break;
          kinds = '{1, 1, 0, 0};
          args  = '{sign[0] ? -values[i] : values[i], sign[1] ? -values[k] : values[k], 0, 0};
          write_mech(entry, kinds, args, 0);
          entry++;
        end
      end
    end
    // Lists of 0 to 4 mechanisms in every position pattern, with saturating arguments.
    for (int pattern = 0; pattern < 16; pattern++) begin
      for (int rep = 0; rep < 8; rep++) begin
        for (int i = 0; i < 4; i++) begin
          kinds[i] = pattern[i] ? 1 : (rep % 3 == 0 ? 2 + (i % 2) : 0);
          args[i]  = (rep == 0) ? 127 : (rep == 1) ? -128 : random_arg();
        end
        write_mech(entry, kinds, args, 0);
        entry++;
      end
    end
    // Every entry a template can reach is written, so no read finds an unwritten word.
    while (entry < MechEntries) begin
      random_entry(entry, 0);
      entry++;
    end
  endtask

  task automatic set_templates();
    // Templates of 1 to 3 words, and template 10 of none.
    int col;
    col = 0;
    for (int t = 0; t < 16; t++) begin
      int words;
      words = (t < 10) ? 1 + (t % 3) : (t == 10 ? 0 : 1 + (t % 2));
      if (col + 128 * words > MechEntries) col = 0;
      tmpl[t] = '0;
      tmpl[t].words = 8'(words);
      tmpl[t].col_base = 15'(col);
      tmpl[t].rec_count = 10'($urandom);
      tmpl[t].rows = 12'($urandom);
      col += 128 * words;
    end
  endtask

  function automatic job_t random_job(input int max_rounds);
    job_t job;
    job = '0;
    job.ctx = 3'($urandom_range(0, NumCtx - 1));
    job.rounds = 6'($urandom_range(1, max_rounds));
    job.commit = job.rounds;
    job.flags.exp_first = 1'($urandom);
    job.flags.exp_last = 1'($urandom);
    job.win_seq = 16'($urandom);
    job.deadline = $urandom;
    for (int r = 0; r < MaxRounds; r++) job.sched[r] = 8'($urandom);
    return job;
  endfunction

  initial begin
    foreach (expected[h, w, b]) expected[h][w][b] = -1000;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    check("start ready after reset", start_ready, 1);

    test_boxplus_cell();
    test_directed_merges();
    set_templates();
    for (int c = 0; c < NumCtx; c++) begin
      for (int p = 0; p < NumPositions; p++) cfg[c].pos_map[4*p+:4] = 4'($urandom_range(0, 9));
    end

    // One job per context, both halves, each half read back after the other fills.
    for (int k = 0; k < 24; k++) begin
      job_t job;
      job = random_job(8);
      if (k < 4) job.ctx = 3'(k);
      run_job(job, 1'(k % 2), k > 0);
      check_half(1'(k % 2), 1);
    end

    // Rounds whose templates have no words, and a window that needs more words than the build holds.
    for (int c = 0; c < NumCtx; c++) cfg[c].pos_map = {NumPositions{4'd10}};
    cfg[1].pos_map[4*9+:4] = 4'd2;
    begin
      job_t job;
      job = random_job(1);
      job.ctx = 1;
      job.rounds = 6;
      job.flags = '0;
      run_job(job, 0, 0);
      check_half(0, 1);
      for (int c = 0; c < NumCtx; c++) begin
        for (int p = 0; p < NumPositions; p++) cfg[c].pos_map[4*p+:4] = 4'(2 + (p % 2));
      end
      job.ctx = 2;
      job.rounds = 32;
      run_job(job, 1, 1);
      check_half(1, 1);
    end

    // Random lists rewritten over the same entries, with bad parity on a few.
    for (int k = 0; k < 6; k++) begin
      for (int e = 0; e < MechEntries; e++) random_entry(e, ($urandom_range(0, 599) == 0));
      for (int c = 0; c < NumCtx; c++) begin
        for (int p = 0; p < NumPositions; p++) cfg[c].pos_map[4*p+:4] = 4'($urandom_range(0, 9));
      end
      for (int j = 0; j < 4; j++) begin
        job_t job;
        job = random_job(12);
        run_job(job, 1'(j % 2), 1);
        check_half(1'(j % 2), 1);
      end
    end

    // Reset in the middle of a job, then a job in the first cycles after it.
    fork
      begin
        job_t job;
        job = random_job(8);
        @(negedge clk);
        start_valid = 1;
        start_job   = job;
        start_half  = 0;
      end
      begin
        repeat (20) @(posedge clk);
        #1 rst_n = 0;
      end
    join
    start_valid = 0;
    repeat (2) @(posedge clk);
    check("done low in reset", done, 0);
    @(negedge clk);
    rst_n = 1;
    foreach (entry_bad[e]) entry_bad[e] = 0;
    // The job cut by the reset left half 0 partly written.
    for (int w = 0; w < SlotWords; w++) begin
      for (int b = 0; b < NumBanks; b++) expected[0][w][b] = -1000;
    end
    for (int e = 0; e < MechEntries; e++) random_entry(e, 0);
    begin
      job_t job;
      job = random_job(8);
      run_job(job, 0, 0);
      check_half(0, 1);
    end

    $display("%0d checks, %0d cycles", checks, cycle);
    if (errors != 0) $fatal(1, "FAIL tb_prior_gen: %0d errors", errors);
    $display("PASS tb_prior_gen");
    $finish;
  end

endmodule
