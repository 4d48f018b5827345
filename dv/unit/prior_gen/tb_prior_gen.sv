// Prior generator test: mechanism lists and schedule-driven LLRs merged by box-plus, window
// layout, both halves, both table banks, parity errors, with and without the heating term.
module tb_prior_gen;
  import lbv_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam int unsigned SlotWords = 24;
  localparam int unsigned MechEntries = 4096;
  localparam int unsigned SchedEntries = 4096;
  localparam int unsigned NumSchedules = 16;
  localparam int unsigned NumDut = 2;  // 0 with the heating term, 1 without
  localparam int unsigned IonSlots = 256;
  localparam int unsigned PwlEntries = 64;
  localparam int unsigned HeatEntries = 256;

  // Cycles of one slot fill in the prior latency budget, and the fixed pipeline allowance.
  localparam int unsigned FillBudget = 16;
  localparam int unsigned JobBudget = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic start_valid = 0, start_half = 0;
  job_t start_job = '0;
  ctx_cfg_t [NumCtx-1:0] cfg = '0;
  tmpl_dir_t [MaxTemplates-1:0] tmpl = '0;
  logic [3:0] pwl_shift = '0;
  logic tbl_valid = 0;
  tbl_wr_t tbl = '0;
  logic rd_en = 0, rd_half = 0;
  logic [WordW-1:0] rd_word = 0;

  logic [NumDut-1:0] start_ready;
  logic [NumDut-1:0] done;
  logic [NumDut-1:0] done_parity;
  logic [NumDut-1:0] parity_valid;
  tbl_id_e parity_table[NumDut];
  logic [15:0] parity_entry[NumDut];
  logic [2:0] parity_count[NumDut];
  llr_t [NumBanks-1:0] rd_prior[NumDut];

  for (genvar d = 0; d < NumDut; d++) begin : g_dut
    lbv_prior_gen #(
        .NumCtx(NumCtx),
        .SlotWords(SlotWords),
        .MechEntries(MechEntries),
        .SchedEntries(SchedEntries),
        .NumSchedules(NumSchedules),
        .HasHeat(d == 0)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .sch_pg_start_valid(start_valid),
        .sch_pg_start_ready(start_ready[d]),
        .sch_pg_start_job(start_job),
        .sch_pg_start_half(start_half),
        .pg_sch_done(done[d]),
        .pg_sch_done_parity(done_parity[d]),
        .regs_pg_cfg(cfg),
        .regs_pg_tmpl(tmpl),
        .regs_pg_pwl_shift(pwl_shift),
        .regs_all_tbl_valid(tbl_valid),
        .regs_all_tbl(tbl),
        .eng_pg_rd_en(rd_en),
        .eng_pg_rd_half(rd_half),
        .eng_pg_rd_word(rd_word),
        .pg_eng_rd_prior(rd_prior[d]),
        .pg_regs_parity_valid(parity_valid[d]),
        .pg_regs_parity_table(parity_table[d]),
        .pg_regs_parity_entry(parity_entry[d]),
        .pg_regs_parity_count(parity_count[d])
    );
  end : g_dut

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #40_000_000;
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

  // REFERENCE MODEL (interface specification, Priors and Schedule tables)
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

  // A table LLR of -128 is read as -127.
  function automatic int table_llr(input int value);
    return value == -128 ? -127 : value;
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

  function automatic int floor_div(input int numerator, input int denominator);
    int quotient;
    quotient = numerator / denominator;
    if ((numerator % denominator != 0) && (numerator < 0)) quotient--;
    return quotient;
  endfunction

  // Tables as the host wrote them, with the words written with bad parity.
  bit [1:0] mech_kind[MechEntries][4];
  bit [7:0] mech_arg[MechEntries][4];
  bit entry_bad[MechEntries];
  int sched_ticks[SchedEntries];
  int sched_transports[SchedEntries];
  bit sched_bad[SchedEntries];
  int dir_first[NumSchedules];
  int dir_count[NumSchedules];
  bit dir_bad[NumSchedules];
  int pwl_llr[PwlEntries];
  int pwl_slope[PwlEntries];
  bit pwl_bad[PwlEntries];
  int heat_llr[HeatEntries];
  bit heat_bad[HeatEntries];

  // The arrays above model one bank of the schedule-side tables; the other waits here.
  typedef struct {
    int sched_ticks[SchedEntries];
    int sched_transports[SchedEntries];
    bit sched_bad[SchedEntries];
    int dir_first[NumSchedules];
    int dir_count[NumSchedules];
    bit dir_bad[NumSchedules];
    int pwl_llr[PwlEntries];
    int pwl_slope[PwlEntries];
    bit pwl_bad[PwlEntries];
    int heat_llr[HeatEntries];
    bit heat_bad[HeatEntries];
  } bank_model_t;

  bank_model_t bank_saved[2];
  bit wr_bank = 0;  // bank of the table writes

  function automatic void save_bank(input bit b);
    bank_saved[b].sched_ticks = sched_ticks;
    bank_saved[b].sched_transports = sched_transports;
    bank_saved[b].sched_bad = sched_bad;
    bank_saved[b].dir_first = dir_first;
    bank_saved[b].dir_count = dir_count;
    bank_saved[b].dir_bad = dir_bad;
    bank_saved[b].pwl_llr = pwl_llr;
    bank_saved[b].pwl_slope = pwl_slope;
    bank_saved[b].pwl_bad = pwl_bad;
    bank_saved[b].heat_llr = heat_llr;
    bank_saved[b].heat_bad = heat_bad;
  endfunction

  function automatic void use_bank(input bit b);
    sched_ticks = bank_saved[b].sched_ticks;
    sched_transports = bank_saved[b].sched_transports;
    sched_bad = bank_saved[b].sched_bad;
    dir_first = bank_saved[b].dir_first;
    dir_count = bank_saved[b].dir_count;
    dir_bad = bank_saved[b].dir_bad;
    pwl_llr = bank_saved[b].pwl_llr;
    pwl_slope = bank_saved[b].pwl_slope;
    pwl_bad = bank_saved[b].pwl_bad;
    heat_llr = bank_saved[b].heat_llr;
    heat_bad = bank_saved[b].heat_bad;
  endfunction

  // The directory holds NumSchedules entries, so the schedule ID is taken modulo its size, and
  // entry first + i modulo the schedule table's size.
  function automatic void ion_slot(input int sched, input int slot, output int ticks,
                                   output int transports, output bit bad);
    int id;
    int entry;
    id = sched % NumSchedules;
    bad = dir_bad[id];
    ticks = 0;
    transports = 0;
    if (slot >= dir_count[id]) return;
    entry = ((dir_first[id] + slot) % 65536) % SchedEntries;
    ticks = sched_ticks[entry];
    transports = sched_transports[entry];
    bad |= sched_bad[entry];
  endfunction

  function automatic int idle_llr(input int ticks, input int shift, output bit bad);
    int k;
    k = ticks >> shift;
    if (k > 63) begin
      bad = pwl_bad[63];
      return sat8(table_llr(pwl_llr[63]) + pwl_slope[63]);
    end
    bad = pwl_bad[k];
    return sat8(
        table_llr(pwl_llr[k]) + floor_div(pwl_slope[k] * (ticks % (1 << shift)), 1 << shift)
    );
  endfunction

  function automatic int model_prior(input int entry, input int sched, input int shift,
                                     input bit has_heat, output bit bad);
    int acc;
    bit have;
    have = 0;
    acc  = 0;
    bad  = entry_bad[entry];
    for (int i = 0; i < 4; i++) begin
      int llr;
      int ticks;
      int transports;
      bit slot_bad;
      bit table_bad;
      case (mech_kind[entry][i])
        1: llr = table_llr($signed(mech_arg[entry][i]));
        2: begin
          ion_slot(sched, mech_arg[entry][i], ticks, transports, slot_bad);
          llr = idle_llr(ticks, shift, table_bad);
          bad |= slot_bad | table_bad;
        end
        3: begin
          if (!has_heat) continue;
          ion_slot(sched, mech_arg[entry][i], ticks, transports, slot_bad);
          llr = table_llr(heat_llr[transports>255?255 : transports]);
          bad |= slot_bad | heat_bad[transports];
        end
        default: continue;
      endcase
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
  int expected[NumDut][2][SlotWords][NumBanks];
  int expected_entry[2][SlotWords][NumBanks];  // for the mismatch report
  int expected_sched[2][SlotWords];
  bit expect_parity[NumDut];
  int bad_entries[$];
  int expect_fills;  // -1 when the window does not fit the buffer
  int expect_words;
  int worst_overhead = 0;  // latency beyond 8 cycles a word, and the fills of that window
  int worst_overhead_fills = 0;

  int model_shift;  // PWL_SHIFT of the last job modelled

  function automatic void model_job(input job_t job, input bit half, input int shift);
    int base;
    int last_sched;
    model_shift = shift;
    expect_parity = '{default: 0};
    bad_entries.delete();
    base = 0;
    expect_fills = 0;
    last_sched = -1;
    for (int j = 0; j < job.rounds; j++) begin
      int t;
      t = template_of(cfg[job.ctx], j, job.rounds, job.flags.exp_first, job.flags.exp_last);
      if (base + tmpl[t].words > SlotWords) expect_fills = -1;
      // The fill is skipped for a round whose schedule is the last one filled in the window, and
      // a round without columns needs none.
      if (expect_fills >= 0 && tmpl[t].words != 0 && job.sched[j] != last_sched) begin
        expect_fills++;
        last_sched = job.sched[j];
      end
      for (int w = 0; w < tmpl[t].words; w++) begin
        if (base + w >= SlotWords) break;
        for (int b = 0; b < NumBanks; b++) begin
          int entry;
          entry = tmpl[t].col_base + 128 * w + b;
          expected_entry[half][base+w][b] = entry;
          expected_sched[half][base+w] = job.sched[j];
          for (int d = 0; d < NumDut; d++) begin
            bit bad;
            expected[d][half][base+w][b] = model_prior(entry, job.sched[j], shift, d == 0, bad);
            expect_parity[d] |= bad;
          end
          if (entry_bad[entry]) bad_entries.push_back(entry);
        end
      end
      base += tmpl[t].words;
    end
    expect_words = base;
  endfunction

  // Tables holding a bad word, the most a job can report.
  function automatic int tables_bad(input int d);
    int n;
    n = 0;
    foreach (entry_bad[e])
    if (entry_bad[e]) begin
      n++;
      break;
    end
    foreach (sched_bad[e])
    if (sched_bad[e]) begin
      n++;
      break;
    end
    foreach (dir_bad[e])
    if (dir_bad[e]) begin
      n++;
      break;
    end
    foreach (pwl_bad[e])
    if (pwl_bad[e]) begin
      n++;
      break;
    end
    if (d == 0)
      foreach (heat_bad[e])
      if (heat_bad[e]) begin
        n++;
        break;
      end
    return n;
  endfunction

  function automatic bit any_table_bad();
    foreach (entry_bad[e]) if (entry_bad[e]) return 1;
    foreach (sched_bad[e]) if (sched_bad[e]) return 1;
    foreach (dir_bad[e]) if (dir_bad[e]) return 1;
    foreach (pwl_bad[e]) if (pwl_bad[e]) return 1;
    foreach (heat_bad[e]) if (heat_bad[e]) return 1;
    return 0;
  endfunction

  // A report must name a word written with bad parity.
  function automatic bit report_known(input int d, input tbl_id_e table_id, input int entry);
    case (table_id)
      TblMech: return entry inside {bad_entries};
      TblSched: return entry < SchedEntries && sched_bad[entry];
      TblSchedDir: return entry < NumSchedules && dir_bad[entry];
      TblPwl: return entry < PwlEntries && pwl_bad[entry];
      TblHeat: return d == 0 && entry < HeatEntries && heat_bad[entry];
      default: return 0;
    endcase
  endfunction

  // DRIVERS
  // With pack_lanes above 1 the words of a load are packed into writes of 1 to pack_lanes
  // consecutive words, sent back to back, and table_flush sends the rest.
  int pack_lanes = 1;
  int pack_target = 1;
  tbl_wr_t pend = '0;
  int pend_lanes = 0;

  task automatic table_send();
    @(negedge clk);
    tbl_valid = 1;
    tbl = pend;
    pend = '0;
    pend_lanes = 0;
    pack_target = $urandom_range(pack_lanes, 1);
  endtask

  task automatic table_word(input tbl_id_e table_id, input int entry, input int word,
                            input bit last, input bit [31:0] data, input bit bad);
    if (pend_lanes > 0) begin
      tbl_lane_t prev;
      bit follows;
      prev = pend.lane[pend_lanes-1];
      follows = (pend.table_id == table_id) && (pend.bank == wr_bank) &&
          (prev.last ? (word == 0 && entry == int'(prev.entry) + 1)
                     : (entry == int'(prev.entry) && word == int'(prev.word) + 1));
      if (!follows) table_send();
    end
    pend.table_id = table_id;
    pend.bank = wr_bank;
    pend.valid[pend_lanes] = 1'b1;
    pend.lane[pend_lanes] = '{
        entry: 16'(entry),
        word: 7'(word),
        last: last,
        data: data,
        parity: (^data) ^ bad
    };
    pend_lanes++;
    if (pend_lanes >= pack_target) table_send();
  endtask

  task automatic table_idle();
    if (pack_lanes > 1) return;
    @(negedge clk);
    tbl_valid = 0;
  endtask

  task automatic table_flush();
    if (pend_lanes > 0) table_send();
    @(negedge clk);
    tbl_valid = 0;
  endtask

  task automatic table_pack(input int lanes);
    table_flush();
    pack_lanes  = lanes;
    pack_target = $urandom_range(lanes, 1);
  endtask

  task automatic write_mech(input int entry, input int kinds[4], input int args[4], input bit bad);
    bit [39:0] bits;
    for (int i = 0; i < 4; i++) begin
      mech_kind[entry][i] = 2'(kinds[i]);
      mech_arg[entry][i] = 8'(args[i]);
      bits[10*i+:10] = {2'(kinds[i]), 8'(args[i])};
    end
    entry_bad[entry] = bad;
    table_word(TblMech, entry, 0, 0, bits[31:0], 0);
    table_word(TblMech, entry, 1, 1, {24'd0, bits[39:32]}, bad);
    table_idle();
  endtask

  // Bits above an entry's fields are normally zero; now and then they are set, with the parity
  // made over the whole word, to check that they are folded out.
  function automatic bit [31:0] high_bits(input int kept);
    if ($urandom_range(0, 3) != 0) return '0;
    return $urandom << kept;
  endfunction

  task automatic write_sched(input int entry, input int ticks, input int transports, input bit bad);
    sched_ticks[entry] = ticks % 65536;
    sched_transports[entry] = transports % 256;
    sched_bad[entry] = bad;
    table_word(TblSched, entry, 0, 1, high_bits(24) | {8'(transports), 16'(ticks)}, bad);
    table_idle();
  endtask

  task automatic write_dir(input int id, input int first, input int count, input bit bad);
    dir_first[id] = first;
    dir_count[id] = count;
    dir_bad[id]   = bad;
    table_word(TblSchedDir, id, 0, 1, high_bits(25) | {9'(count), 16'(first)}, bad);
    table_idle();
  endtask

  task automatic write_pwl(input int entry, input int llr, input int slope, input bit bad);
    pwl_llr[entry]   = llr;
    pwl_slope[entry] = slope;
    pwl_bad[entry]   = bad;
    table_word(TblPwl, entry, 0, 1, high_bits(16) | {8'(slope), 8'(llr)}, bad);
    table_idle();
  endtask

  task automatic write_heat(input int entry, input int llr, input bit bad);
    heat_llr[entry] = llr;
    heat_bad[entry] = bad;
    table_word(TblHeat, entry, 0, 1, high_bits(8) | {24'd0, 8'(llr)}, bad);
    table_idle();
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

  // A list of n static mechanisms spread over the four places, with others none or
  // schedule-driven.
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

  // Any kinds in any places, schedule-driven ones more often.
  task automatic random_sched_entry(input int entry, input bit bad);
    int kinds[4];
    int args [4];
    for (int i = 0; i < 4; i++) begin
      kinds[i] = $urandom_range(0, 5);
      if (kinds[i] > 3) kinds[i] = $urandom_range(2, 3);
      args[i] = (kinds[i] == 1) ? random_arg() : $urandom_range(0, 255);
    end
    write_mech(entry, kinds, args, bad);
  endtask

  // Entries written with bad parity are written again with their own lists and good parity.
  // Clearing the model alone would leave the bad words in the table, to be reported by a later
  // window that the model expects to be clean.
  task automatic repair_entries();
    foreach (entry_bad[e]) begin
      int kinds[4];
      int args [4];
      if (!entry_bad[e]) continue;
      for (int i = 0; i < 4; i++) begin
        kinds[i] = int'(mech_kind[e][i]);
        args[i]  = int'(mech_arg[e][i]);
      end
      write_mech(e, kinds, args, 0);
    end
  endtask

  task automatic wait_ready();
    do begin
      @(posedge clk);
      check("both generators ready together", start_ready[0], start_ready[1]);
    end while (!start_ready[0]);
  endtask

  int mech_reports = 0;  // of generator 0 in the last job
  int dir_reports[NumDut];  // in the last job
  int job_fills = 0;  // in the last job
  bit fill_held = 0;  // a load holds the fill back, so the latency budget does not apply

  task automatic run_job(input job_t job, input bit half, input bit overlap_read);
    int parity_pulses[NumDut];
    int parity_total [NumDut];
    int parity_named [NumDut] [32];  // reports naming each table
    int fills;
    int start_cycle;
    int latency;
    bit done_seen;
    model_job(job, half, pwl_shift);
    if ($test$plusargs("trace"))
      $display(
          "[%0d] job ctx %0d rounds %0d first %0d last %0d half %0d shift %0d",
          cycle,
          job.ctx,
          job.rounds,
          job.flags.exp_first,
          job.flags.exp_last,
          half,
          pwl_shift
      );
    @(negedge clk);
    start_valid = 1;
    start_job   = job;
    start_half  = half;
    wait_ready();
    start_cycle = cycle;
    @(negedge clk);
    start_valid = 0;
    start_job = '0;
    parity_pulses = '{default: 0};
    parity_total = '{default: 0};
    parity_named = '{default: '{default: 0}};
    fills = 0;
    latency = 0;
    done_seen = 0;
    fork
      begin
        int guard;
        guard = 0;
        while (!done_seen) begin
          @(posedge clk);
          if (g_dut[0].dut.mech_sched_fill_start) fills++;
          for (int d = 0; d < NumDut; d++) begin
            if (parity_valid[d]) begin
              parity_pulses[d]++;
              parity_total[d] += int'(parity_count[d]);
              parity_named[d][int'(parity_table[d])]++;
              if (!report_known(d, parity_table[d], parity_entry[d])) begin
                $error("generator %0d: parity report for table %0d entry %0d not expected", d,
                       parity_table[d], parity_entry[d]);
                errors++;
              end
            end
          end
          check("both generators done together", done[0], done[1]);
          if (done[0]) begin
            done_seen = 1;
            latency   = cycle - start_cycle;
            for (int d = 0; d < NumDut; d++) begin
              check($sformatf("generator %0d done parity flag", d), done_parity[d],
                    expect_parity[d]);
            end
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
        check_half(!half);
      end
    join
    for (int d = 0; d < NumDut; d++) begin
      if (expect_parity[d])
        check($sformatf("generator %0d parity reported", d), parity_pulses[d] > 0, 1);
      if (!any_table_bad())
        check($sformatf("generator %0d parity reports", d), parity_pulses[d], 0);
      // Each table is reported at most once in a job, and the mechanism table exactly when a
      // bad entry was read.
      for (int t = 0; t < 32; t++) begin
        if (parity_named[d][t] > 1) begin
          $error("generator %0d: table %0d reported %0d times in one job", d, t,
                 parity_named[d][t]);
          errors++;
        end
      end
      if (parity_total[d] > tables_bad(d)) begin
        $error("generator %0d: %0d reports with %0d tables holding bad words", d, parity_total[d],
               tables_bad(d));
        errors++;
      end
      check($sformatf("generator %0d mechanism reports", d), parity_named[d][int'(TblMech)],
            (bad_entries.size() != 0) ? 1 : 0);
    end
    mech_reports = parity_named[0][int'(TblMech)];
    for (int d = 0; d < NumDut; d++) dir_reports[d] = parity_named[d][int'(TblSchedDir)];
    job_fills = fills;
    if (expect_fills >= 0) begin
      check("slot fills", fills, expect_fills);
      if (!fill_held && (latency - 8 * expect_words > worst_overhead)) begin
        worst_overhead = latency - 8 * expect_words;
        worst_overhead_fills = fills;
      end
      if (!fill_held && (latency > 8 * expect_words + FillBudget * expect_fills + JobBudget)) begin
        $error("prior latency %0d cycles over the budget for %0d words and %0d fills", latency,
               expect_words, expect_fills);
        errors++;
      end
    end
    @(posedge clk);
    check("done is one cycle", done, 0);
  endtask

  task automatic check_half(input bit half);
    for (int w = 0; w < SlotWords; w++) begin
      @(negedge clk);
      rd_en   = 1;
      rd_half = half;
      rd_word = WordW'(w);
      @(negedge clk);
      rd_en   = 0;
      rd_word = '1;
      for (int d = 0; d < NumDut; d++) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (expected[d][half][w][b] != -1000) begin
            int entry;
            entry = expected_entry[half][w][b];
            check($sformatf("generator %0d half %0d word %0d bank %0d", d, half, w, b),
                  rd_prior[d][b], expected[d][half][w][b]);
            if (rd_prior[d][b] != expected[d][half][w][b]) begin
              $display("  entry %0d schedule %0d kinds %p args %p", entry, expected_sched[half][w],
                       mech_kind[entry], mech_arg[entry]);
              for (int i = 0; i < 4; i++) begin
                int ticks, transports, k;
                bit bad;
                ion_slot(expected_sched[half][w], mech_arg[entry][i], ticks, transports, bad);
                k = ticks >> model_shift;
                if (k > 63) k = 63;
                $display("  mech %0d ticks %0d transports %0d pwl %0d %0d heat %0d", i, ticks,
                         transports, pwl_llr[k], pwl_slope[k], heat_llr[transports]);
              end
            end
          end
        end
      end
    end
  endtask

  // One process runs every job and reads its half back, so that the job tasks are elaborated
  // once rather than at every call.
  job_t request_job;
  bit   request_half;
  bit   request_overlap;
  bit   request_valid = 0;

  initial begin
    forever begin
      wait (request_valid);
      run_job(request_job, request_half, request_overlap);
      check_half(request_half);
      request_valid = 0;
    end
  end

  task automatic job_and_check(input job_t job, input bit half, input bit overlap_read);
    request_job = job;
    request_half = half;
    request_overlap = overlap_read;
    request_valid = 1;
    wait (!request_valid);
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

  // SCHEDULE TABLES
  // Directory counts of 0, 1, 31, 32, 33, 200, 256, 300 and 511, first entries anywhere,
  // including a schedule that runs past the table's end.
  int dir_counts[NumSchedules] = '{
      256,
      0,
      1,
      31,
      32,
      33,
      200,
      256,
      300,
      511,
      64,
      128,
      255,
      17,
      256,
      90
  };

  task automatic load_directory();
    for (int s = 0; s < NumSchedules; s++) begin
      int first;
      first = (s == 0) ? 0 : (s == 7) ? SchedEntries - 100 : $urandom_range(0, SchedEntries - 1);
      write_dir(s, first, dir_counts[s], 0);
    end
  endtask

  // Tick values that reach every PWL corner for some shift: zero, multiples of 2^S (fraction
  // zero), the last segment, past the table (k > 63) and the largest count.
  function automatic int random_ticks();
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return 65535;
      2: return ($urandom_range(0, 63) << $urandom_range(0, 15)) % 65536;
      3: return (63 << $urandom_range(0, 9)) + $urandom_range(0, 511);
      4: return (64 << $urandom_range(0, 9)) + $urandom_range(0, 3);
      5: return $urandom_range(0, 255);
      6: return $urandom_range(0, 4095);
      default: return $urandom_range(0, 65535);
    endcase
  endfunction

  task automatic load_schedule_table();
    for (int e = 0; e < SchedEntries; e++) begin
      write_sched(e, random_ticks(), $urandom_range(0, 255), 0);
    end
  endtask

  function automatic int random_slope();
    case ($urandom_range(
        0, 5
    ))
      0: return -128;
      1: return 127;
      2: return 0;
      3: return -$urandom_range(1, 8);
      default: return $urandom_range(0, 255) - 128;
    endcase
  endfunction

  task automatic load_pwl(input int last_llr, input int last_slope);
    for (int k = 0; k < PwlEntries - 1; k++) write_pwl(k, random_arg(), random_slope(), 0);
    write_pwl(PwlEntries - 1, last_llr, last_slope, 0);
  endtask

  task automatic load_heat();
    for (int k = 0; k < HeatEntries; k++) begin
      write_heat(k, (k == 0) ? -128 : (k == 255) ? 127 : random_arg(), 0);
    end
  endtask

  // TESTS
  // Bank 1 gets tables of its own, and windows of either bank read only theirs.
  task automatic test_banks();
    save_bank(0);
    wr_bank = 1;
    table_pack(4);
    load_directory();
    load_schedule_table();
    load_pwl(-100, 3);
    load_heat();
    table_pack(1);
    save_bank(1);
    wr_bank = 0;
    table_pack(4);
    for (int e = 0; e < MechEntries; e++) random_sched_entry(e, 0);
    table_pack(1);
    for (int k = 0; k < 8; k++) begin
      job_t job;
      bit   bank;
      bank = 1'(k % 3 != 0);
      use_bank(bank);
      job = (k < 4) ? random_job(8) : run_length_job(8);
      job.tbl_bank = bank;
      job_and_check(job, 1'(k % 2), k > 0);
    end
    // A write to bank 1 leaves the bank-0 tables alone.
    use_bank(1);
    wr_bank = 1;
    load_pwl(7, -7);
    save_bank(1);
    wr_bank = 0;
    use_bank(0);
    begin
      job_t job;
      job = run_length_job(8);
      job_and_check(job, 0, 0);
      use_bank(1);
      job.tbl_bank = 1;
      job_and_check(job, 1, 1);
    end
    use_bank(0);
  endtask

  // A context enabled during a load into its bank makes the bank in use mid-load. The fill then
  // waits out every cycle of the load's schedule writes, and reads what the table holds.
  task automatic test_fill_meets_load();
    job_t job;
    int   held;
    held = 0;
    use_bank(0);
    job = run_length_job(8);
    job.tbl_bank = 0;
    fill_held = 1;
    fork
      job_and_check(job, 0, 0);
      begin
        table_pack(4);
        for (int e = 0; e < SchedEntries; e++) begin
          write_sched(e, sched_ticks[e], sched_transports[e], sched_bad[e]);
        end
        table_flush();
        table_pack(1);
      end
      begin
        while (!request_valid) @(posedge clk);
        while (request_valid) begin
          @(posedge clk);
          if (g_dut[0].dut.u_sched.active_q && g_dut[0].dut.u_sched.sched_wr_meet) held++;
        end
      end
    join
    fill_held = 0;
    check("fill held back by the load", held > 0, 1);
  endtask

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

  task automatic random_pos_maps(input int max_template);
    for (int c = 0; c < NumCtx; c++) begin
      for (int p = 0; p < NumPositions; p++) begin
        cfg[c].pos_map[4*p+:4] = 4'($urandom_range(0, max_template));
      end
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

  // Runs of repeated schedule IDs, changes inside the window, and IDs that alias in the
  // directory (s and s + 16).
  function automatic job_t run_length_job(input int max_rounds);
    job_t job;
    int   sched;
    job   = random_job(max_rounds);
    sched = $urandom_range(0, 255);
    for (int r = 0; r < MaxRounds; r++) begin
      case ($urandom_range(
          0, 5
      ))
        0: sched = $urandom_range(0, 255);
        1: sched = (sched + NumSchedules) % 256;
        2: sched = $urandom_range(0, 3);
        default: ;
      endcase
      job.sched[r] = 8'(sched);
    end
    return job;
  endfunction

  task automatic shift_jobs(input int count, input int max_rounds);
    int shifts[$] = '{0, 15, 1, 4, 7, 9, 3, 12};
    for (int k = 0; k < count; k++) begin
      job_t job;
      pwl_shift = 4'(shifts[k%shifts.size()]);
      job = (k % 2 == 0) ? random_job(max_rounds) : run_length_job(max_rounds);
      job_and_check(job, 1'(k % 2), k > 0);
    end
  endtask

  // Every slot of every schedule through one mechanism kind alone, so each prior is the slot's
  // LLR itself.
  task automatic single_kind_entries(input int kind);
    int kinds[4];
    int args [4];
    for (int e = 0; e < MechEntries; e++) begin
      int place;
      place = (e / IonSlots) % 4;
      kinds = '{0, 0, 0, 0};
      args = '{0, 0, 0, 0};
      kinds[place] = kind;
      args[place] = e % IonSlots;
      write_mech(e, kinds, args, 0);
    end
  endtask

  task automatic test_pwl_corners();
    // Entry 63 saturates both ways past the table: 127 + 127 and -128 + -128.
    int last[2][2] = '{'{127, 127}, '{-128, -128}};
    for (int pass = 0; pass < 2; pass++) begin
      load_pwl(last[pass][0], last[pass][1]);
      single_kind_entries(2);
      for (int c = 0; c < NumCtx; c++) cfg[c].pos_map = {NumPositions{4'd2}};
      // Every schedule once with each shift. Templates 0 and 12 are one word over slots 0 to 127
      // and 128 to 255, swapped between even and odd rounds at each shift.
      for (int shift = 0; shift < 16; shift++) begin
        job_t job;
        pwl_shift = 4'(shift);
        job = random_job(1);
        job.rounds = 6'(NumSchedules);
        for (int r = 0; r < MaxRounds; r++) job.sched[r] = 8'(r % NumSchedules);
        for (int c = 0; c < NumCtx; c++) begin
          for (int p = 0; p < NumPositions; p++) begin
            cfg[c].pos_map[4*p+:4] = (((p >= 9) ? 1 : 0) ^ (shift % 2)) ? 4'd12 : 4'd0;
          end
        end
        job_and_check(job, 1'(shift % 2), 1);
      end
    end
    // Slopes of -1 only, where the floor differs from truncation toward zero.
    for (int k = 0; k < PwlEntries; k++) write_pwl(k, random_arg(), -1, 0);
    random_pos_maps(9);
    shift_jobs(8, 10);
  endtask

  task automatic test_heating();
    single_kind_entries(3);
    random_pos_maps(9);
    shift_jobs(6, 10);
    for (int k = 0; k < HeatEntries; k++) write_heat(k, random_arg(), 0);
    for (int e = 0; e < MechEntries; e++) random_sched_entry(e, 0);
    shift_jobs(8, 12);
  endtask

  // Tables rewritten between windows: a window that starts with the schedule the last one ended
  // with must see the new contents and the new shift.
  task automatic test_rewrite_between_windows();
    job_t job;
    for (int e = 0; e < MechEntries; e++) random_sched_entry(e, 0);
    random_pos_maps(9);
    job = random_job(6);
    for (int r = 0; r < MaxRounds; r++) job.sched[r] = 8'd5;
    pwl_shift = 4'd3;
    job_and_check(job, 0, 1);
    for (int e = 0; e < 33; e++)
      write_sched((dir_first[5] + e) % SchedEntries, random_ticks(), $urandom_range(0, 255), 0);
    for (int k = 0; k < PwlEntries; k++) write_pwl(k, random_arg(), random_slope(), 0);
    for (int k = 0; k < HeatEntries; k++) write_heat(k, random_arg(), 0);
    job_and_check(job, 1, 1);
    pwl_shift = 4'd0;
    job_and_check(job, 0, 1);
    write_dir(5, $urandom_range(0, SchedEntries - 1), 256, 0);
    job_and_check(job, 1, 1);
  endtask

  // Three windows, the first on one schedule in every round.
  task automatic parity_jobs(input int sched);
    for (int k = 0; k < 3; k++) begin
      job_t job;
      pwl_shift = 4'($urandom_range(0, 15));
      job = (k == 1) ? run_length_job(12) : random_job(12);
      if (k == 0) begin
        for (int r = 0; r < MaxRounds; r++) job.sched[r] = 8'(sched);
      end
      job_and_check(job, 1'(k % 2), 1);
    end
  endtask

  // One bad word in one table at a time, read through idle-only and then transport-only lists,
  // then bad words in every table at once with random lists and a few bad mechanism entries.
  // Schedule 1 has no slots, so its every slot reads PWL entry 0 or 63 and heating entry 0.
  task automatic test_schedule_parity();
    random_pos_maps(9);
    for (int lists = 2; lists <= 3; lists++) begin
      single_kind_entries(lists);
      for (int table_case = 0; table_case < 4; table_case++) begin
        int id;
        int entry;
        int pwl_entry;
        case (table_case)
          0: begin
            id = $urandom_range(0, NumSchedules - 1);
            write_dir(id, dir_first[id], dir_count[id], 1);
            parity_jobs(id);
            write_dir(id, dir_first[id], dir_count[id], 0);
          end
          1: begin
            id = 0;
            entry = (dir_first[id] + $urandom_range(0, dir_count[id] - 1)) % SchedEntries;
            write_sched(entry, sched_ticks[entry], sched_transports[entry], 1);
            parity_jobs(id);
            write_sched(entry, sched_ticks[entry], sched_transports[entry], 0);
          end
          2: begin
            pwl_entry = (lists == 2) ? 0 : 63;
            write_pwl(pwl_entry, pwl_llr[pwl_entry], pwl_slope[pwl_entry], 1);
            parity_jobs(1);
            write_pwl(pwl_entry, pwl_llr[pwl_entry], pwl_slope[pwl_entry], 0);
          end
          default: begin
            write_heat(0, heat_llr[0], 1);
            parity_jobs(1);
            write_heat(0, heat_llr[0], 0);
          end
        endcase
      end
    end
    for (int k = 0; k < 3; k++) begin
      int bad_dir;
      int bad_pwl;
      int bad_heat;
      int bad_sched[$];
      bad_dir  = $urandom_range(0, NumSchedules - 1);
      bad_pwl  = $urandom_range(0, PwlEntries - 1);
      bad_heat = $urandom_range(0, HeatEntries - 1);
      for (int i = 0; i < 6; i++) bad_sched.push_back($urandom_range(0, SchedEntries - 1));
      write_dir(bad_dir, dir_first[bad_dir], dir_count[bad_dir], 1);
      write_pwl(bad_pwl, pwl_llr[bad_pwl], pwl_slope[bad_pwl], 1);
      write_heat(bad_heat, heat_llr[bad_heat], 1);
      foreach (bad_sched[i]) begin
        write_sched(bad_sched[i], sched_ticks[bad_sched[i]], sched_transports[bad_sched[i]], 1);
      end
      for (int e = 0; e < MechEntries; e++) random_sched_entry(e, ($urandom_range(0, 1999) == 0));
      random_pos_maps(9);
      shift_jobs(6, 12);
      write_dir(bad_dir, dir_first[bad_dir], dir_count[bad_dir], 0);
      write_pwl(bad_pwl, pwl_llr[bad_pwl], pwl_slope[bad_pwl], 0);
      write_heat(bad_heat, heat_llr[bad_heat], 0);
      foreach (bad_sched[i]) begin
        write_sched(bad_sched[i], sched_ticks[bad_sched[i]], sched_transports[bad_sched[i]], 0);
      end
    end
    foreach (entry_bad[e]) entry_bad[e] = 0;
    for (int e = 0; e < MechEntries; e++) random_sched_entry(e, 0);
  endtask

  // A bad slot read only by the last group of a window's only word still flags the window's
  // done, though the gather of bad slots runs at the end of the merge pipeline.
  task automatic test_last_group_bad_slot();
    int kinds [4];
    int args  [4];
    int id;
    int slot;
    int entry;
    id = 0;
    for (int c = 0; c < NumCtx; c++) cfg[c].pos_map = {NumPositions{4'd0}};
    for (int b = 0; b < NumBanks - 1; b++) begin
      kinds = '{1, 0, 0, 0};
      args  = '{random_arg(), 0, 0, 0};
      write_mech(tmpl[0].col_base + b, kinds, args, 0);
    end
    for (int kind = 2; kind <= 3; kind++) begin
      job_t job;
      slot = $urandom_range(0, dir_count[id] - 1);
      entry = (dir_first[id] + slot) % SchedEntries;
      kinds = '{0, 0, 0, 0};
      args = '{0, 0, 0, 0};
      kinds[3] = kind;
      args[3] = slot;
      write_mech(tmpl[0].col_base + NumBanks - 1, kinds, args, 0);
      write_sched(entry, sched_ticks[entry], sched_transports[entry], 1);
      job = random_job(1);
      job.rounds = 1;
      job.sched[0] = 8'(id);
      job_and_check(job, 1'(kind % 2), 1);
      check("window flagged by a slot of its last group", expect_parity[0], 1);
      check("last group flag without the heating term", expect_parity[1], kind == 2);
      write_sched(entry, sched_ticks[entry], sched_transports[entry], 0);
    end
    random_pos_maps(9);
  endtask

  // Three rounds of templates 11 to 13 whose schedule directory entry of schedule B is bad. The
  // round after the one that fills the buffer must not be read, also when an empty round or a
  // repeated schedule lies between them and the lookahead has skipped their fills. The last
  // shape fits the buffer exactly and must read B, which shows that the check can see the read.
  task automatic test_lookahead_past_buffer();
    int shapes  [3][3] = '{'{SlotWords, 0, 1}, '{SlotWords + 1, 1, 1}, '{SlotWords - 1, 0, 1}};
    int sched_a;
    int sched_b;
    sched_a = 1;
    sched_b = 2;
    write_dir(sched_b, dir_first[sched_b], dir_count[sched_b], 1);
    for (int shape = 0; shape < 3; shape++) begin
      job_t job;
      int   col;
      bit   fits;
      col = 0;
      for (int j = 0; j < 3; j++) begin
        tmpl[11+j] = '0;
        tmpl[11+j].words = 8'(shapes[shape][j]);
        tmpl[11+j].col_base = 15'(col);
        tmpl[11+j].rec_count = 10'($urandom);
        tmpl[11+j].rows = 12'($urandom);
        col += 128 * shapes[shape][j];
      end
      for (int c = 0; c < NumCtx; c++) begin
        for (int j = 0; j < 3; j++) begin
          cfg[c].pos_map[4*int'(round_position(RoundIdxW'(j), 3, 0, 0))+:4] = 4'(11 + j);
        end
      end
      job = random_job(1);
      job.rounds = 3;
      job.commit = 3;
      job.flags = '0;
      job.sched[0] = 8'(sched_a);
      job.sched[1] = 8'((shape == 1) ? sched_a : sched_b);
      job.sched[2] = 8'(sched_b);
      job_and_check(job, 1'(shape % 2), 1);
      fits = (shape == 2);
      check($sformatf("lookahead shape %0d schedule fills", shape), job_fills, fits ? 2 : 1);
      for (int d = 0; d < NumDut; d++) begin
        check($sformatf("lookahead shape %0d generator %0d directory reports", shape, d),
              dir_reports[d], fits ? 1 : 0);
      end
    end
    write_dir(sched_b, dir_first[sched_b], dir_count[sched_b], 0);
    set_templates();
    random_pos_maps(9);
  endtask

  // PWL_SHIFT WRITTEN DURING A JOB
  typedef enum int {
    ShiftAtStart,
    ShiftAfterStart,
    ShiftMidFill,
    ShiftLastCycle,
    ShiftEveryCycle
  } shift_point_e;

  // Priors of the job that differ between two shifts, with the second one modelled last.
  function automatic int shift_changes(input job_t job, input bit half, input int other,
                                       input int sampled);
    int other_prior[SlotWords][NumBanks];
    int differ;
    model_job(job, half, other);
    foreach (other_prior[w, b]) other_prior[w][b] = expected[0][half][w][b];
    model_job(job, half, sampled);
    differ = 0;
    foreach (other_prior[w, b]) begin
      if (w < expect_words && other_prior[w][b] != expected[0][half][w][b]) differ++;
    end
    return differ;
  endfunction

  // The job is offered with PWL_SHIFT at old_shift, and new_shift is written at the given point.
  // Only a write in the start cycle itself reaches the job.
  task automatic run_shift_job(input job_t job, input bit half, input shift_point_e point,
                               input int old_shift, input int new_shift);
    int sampled;
    int other;
    int guard;
    bit written;
    sampled = (point inside {ShiftAtStart, ShiftEveryCycle}) ? new_shift : old_shift;
    other = (sampled == old_shift) ? new_shift : old_shift;
    check($sformatf("shifts %0d and %0d give different priors", old_shift, new_shift),
          shift_changes(job, half, other, sampled) > 0, 1);

    pwl_shift = 4'(old_shift);
    @(negedge clk);
    start_valid = 1;
    start_job   = job;
    start_half  = half;
    if (point inside {ShiftAtStart, ShiftEveryCycle}) pwl_shift = 4'(new_shift);
    wait_ready();
    written = (point inside {ShiftAtStart, ShiftEveryCycle});
    guard = 0;
    do begin
      @(negedge clk);
      if (guard == 0) begin
        start_valid = 0;
        start_job   = '0;
      end
      case (point)
        ShiftAfterStart: begin
          if (guard == 0) begin
            pwl_shift = 4'(new_shift);
            written   = 1;
          end
        end
        ShiftMidFill: begin
          if (!written && g_dut[0].dut.u_sched.active_q && g_dut[0].dut.u_sched.chunk_q == 4)
          begin
            pwl_shift = 4'(new_shift);
            written   = 1;
          end
        end
        ShiftLastCycle: begin
          if (g_dut[0].dut.u_mech.finish) begin
            pwl_shift = 4'(new_shift);
            written   = 1;
          end
        end
        ShiftEveryCycle: pwl_shift = 4'(sampled + $urandom_range(1, 15));
        default: ;
      endcase
      guard++;
    end while (!done[0] && guard < 5000);
    check($sformatf("shift point %s done", point.name()), done[0], 1);
    check($sformatf("shift point %s written", point.name()), written, 1);
    check_half(half);
  endtask

  // Four pairs of values at each point. A value written in the last cycle of a job goes to the
  // next one.
  task automatic test_shift_during_job();
    int pairs[4][2] = '{'{0, 9}, '{12, 2}, '{5, 15}, '{3, 7}};
    for (int e = 0; e < MechEntries; e++) random_sched_entry(e, 0);
    random_pos_maps(9);
    for (int point = 0; point <= int'(ShiftEveryCycle); point++) begin
      foreach (pairs[p]) begin
        job_t job;
        int   tries;
        // Rounds on schedules without slots take PWL entry 0 at any shift, so such a job is
        // drawn again.
        tries = 0;
        do begin
          job = run_length_job(8);
          job.rounds = 6'($urandom_range(3, 8));
          job.commit = job.rounds;
          tries++;
        end while (shift_changes(job, 1'(p % 2), pairs[p][0], pairs[p][1]) == 0 && tries < 20);
        run_shift_job(job, 1'(p % 2), shift_point_e'(point), pairs[p][0], pairs[p][1]);
        if (point == int'(ShiftLastCycle)) begin
          check("shift written in the last cycle", pwl_shift, pairs[p][1]);
          job = random_job(8);
          job_and_check(job, 1'((p + 1) % 2), 1);
        end
      end
    end
  endtask

  // ORDER OF FIRST ERRORS MET IN ONE CYCLE
  typedef struct {
    tbl_id_e table_id;
    int entry;
  } bad_word_t;

  typedef struct {
    int offset;  // cycles from the start handshake
    tbl_id_e table_id;
    int entry;
    int count;
  } report_t;

  report_t seen_reports[NumDut][$];

  // Reports of one cycle name the first of mechanism list, schedule directory, schedule, PWL and
  // heating.
  function automatic int report_rank(input tbl_id_e table_id);
    case (table_id)
      TblMech: return 0;
      TblSchedDir: return 1;
      TblSched: return 2;
      TblPwl: return 3;
      default: return 4;
    endcase
  endfunction

  task automatic mark_word(input bad_word_t word, input bit bad);
    int kinds[4];
    int args [4];
    case (word.table_id)
      TblMech: begin
        for (int i = 0; i < 4; i++) begin
          kinds[i] = int'(mech_kind[word.entry][i]);
          args[i]  = int'(mech_arg[word.entry][i]);
        end
        write_mech(word.entry, kinds, args, bad);
      end
      TblSchedDir: write_dir(word.entry, dir_first[word.entry], dir_count[word.entry], bad);
      TblSched:
      write_sched(word.entry, sched_ticks[word.entry], sched_transports[word.entry], bad);
      TblPwl: write_pwl(word.entry, pwl_llr[word.entry], pwl_slope[word.entry], bad);
      default: write_heat(word.entry, heat_llr[word.entry], bad);
    endcase
  endtask

  task automatic run_watched_job(input job_t job);
    int start_cycle;
    int guard;
    foreach (seen_reports[d]) seen_reports[d].delete();
    @(negedge clk);
    start_valid = 1;
    start_job   = job;
    start_half  = 0;
    wait_ready();
    start_cycle = cycle;
    @(negedge clk);
    start_valid = 0;
    start_job = '0;
    guard = 0;
    do begin
      @(posedge clk);
      for (int d = 0; d < NumDut; d++) begin
        if (parity_valid[d]) begin
          seen_reports[d].push_back('{
              offset: cycle - start_cycle,
              table_id: parity_table[d],
              entry: int'(parity_entry[d]),
              count: int'(parity_count[d])
          });
        end
      end
      guard++;
    end while (!done[0] && guard < 5000);
    check("watched job done", done[0], 1);
  endtask

  bad_word_t order_words[$];
  int order_offset[NumDut][$];  // report cycle of each word stored alone, -1 for none
  job_t order_job;

  // The words stored together must give, in each cycle where some of them report alone, one
  // report that counts them all and names the first in the order.
  task automatic run_meeting(input int picks[$], input string what);
    foreach (picks[i]) mark_word(order_words[picks[i]], 1);
    run_watched_job(order_job);
    foreach (picks[i]) mark_word(order_words[picks[i]], 0);
    for (int d = 0; d < NumDut; d++) begin
      int offsets[$];
      foreach (picks[i]) begin
        int o;
        o = order_offset[d][picks[i]];
        if (o >= 0 && !(o inside {offsets})) offsets.push_back(o);
      end
      check($sformatf("%s generator %0d reports", what, d), seen_reports[d].size(),
            offsets.size());
      foreach (offsets[k]) begin
        int first;
        int count;
        int found;
        first = -1;
        count = 0;
        foreach (picks[i]) begin
          if (order_offset[d][picks[i]] != offsets[k]) continue;
          count++;
          if (first < 0 || report_rank(order_words[picks[i]].table_id) <
                           report_rank(order_words[first].table_id))
            first = picks[i];
        end
        found = 0;
        for (int r = 0; r < seen_reports[d].size(); r++) begin
          if (seen_reports[d][r].offset != offsets[k]) continue;
          found++;
          check($sformatf("%s generator %0d table", what, d), seen_reports[d][r].table_id,
                order_words[first].table_id);
          check($sformatf("%s generator %0d entry", what, d), seen_reports[d][r].entry,
                order_words[first].entry);
          check($sformatf("%s generator %0d count", what, d), seen_reports[d][r].count, count);
        end
        check($sformatf("%s generator %0d report at cycle %0d", what, d, offsets[k]), found, 1);
      end
    end
  endtask

  // Three rounds of two words on templates 11 to 13, each on a schedule of its own, so the fills
  // of rounds 1 and 2 run beside the mechanism reads of the round before. Slot 32c + 1 of
  // schedule k reads PWL and heating entry 8k + c + 1 and every other slot entry 0, so each of
  // those entries is first read in one chunk of one fill. Each word alone gives its report
  // cycle, and words of different tables that report in the same cycle are then stored together.
  task automatic test_report_order();
    int meets[5][5];
    int met_offset[5][5];
    int best_offset;
    int best_tables;
    int picks[$];
    pwl_shift = 0;
    for (int j = 0; j < 3; j++) begin
      tmpl[11+j] = '0;
      tmpl[11+j].words = 8'd2;
      tmpl[11+j].col_base = 15'(256 * j);
      tmpl[11+j].rec_count = 10'($urandom);
      tmpl[11+j].rows = 12'($urandom);
    end
    for (int c = 0; c < NumCtx; c++) begin
      for (int j = 0; j < 3; j++) begin
        cfg[c].pos_map[4*int'(round_position(RoundIdxW'(j), 3, 0, 0))+:4] = 4'(11 + j);
      end
    end
    for (int k = 0; k < 3; k++) begin
      write_dir(3 + k, 1024 + 256 * k, 256, 0);
      for (int s = 0; s < IonSlots; s++) begin
        int index;
        index = (s % 32 == 1) ? 8 * k + s / 32 + 1 : 0;
        write_sched(1024 + 256 * k + s, index, index, 0);
      end
    end
    order_job = random_job(1);
    order_job.rounds = 3;
    order_job.commit = 3;
    order_job.flags = '0;
    order_job.tbl_bank = 0;
    for (int j = 0; j < 3; j++) order_job.sched[j] = 8'(3 + j);

    // Candidates
    order_words.delete();
    for (int j = 0; j < 3; j++) begin
      for (int w = 0; w < 2; w++) begin
        for (int g = 0; g < 8; g++) begin
          order_words.push_back('{TblMech, 256 * j + 128 * w + 16 * g + (3 * g + w) % 16});
        end
      end
      order_words.push_back('{TblSchedDir, 3 + j});
      for (int c = 0; c < 8; c++) begin
        order_words.push_back('{TblSched, 1024 + 256 * j + 32 * c + 5});
        order_words.push_back('{TblPwl, 8 * j + c + 1});
        order_words.push_back('{TblHeat, 8 * j + c + 1});
      end
    end

    // Each word alone
    foreach (order_offset[d]) order_offset[d].delete();
    foreach (order_words[i]) begin
      mark_word(order_words[i], 1);
      run_watched_job(order_job);
      mark_word(order_words[i], 0);
      for (int d = 0; d < NumDut; d++) begin
        bit read;
        read = (d == 0) || (order_words[i].table_id != TblHeat);
        check($sformatf("table %0d entry %0d alone, generator %0d reports",
                        order_words[i].table_id, order_words[i].entry, d),
              seen_reports[d].size(), read ? 1 : 0);
        if (read && seen_reports[d].size() == 1) begin
          check("alone, table", seen_reports[d][0].table_id, order_words[i].table_id);
          check("alone, entry", seen_reports[d][0].entry, order_words[i].entry);
          check("alone, count", seen_reports[d][0].count, 1);
          order_offset[d].push_back(seen_reports[d][0].offset);
        end else begin
          order_offset[d].push_back(-1);
        end
      end
    end

    // Every pair of tables, twice where two cycles allow
    meets = '{default: 0};
    foreach (order_words[a]) begin
      foreach (order_words[b]) begin
        int ra;
        int rb;
        ra = report_rank(order_words[a].table_id);
        rb = report_rank(order_words[b].table_id);
        if (ra >= rb || order_offset[0][a] < 0 || order_offset[0][a] != order_offset[0][b])
          continue;
        if (meets[ra][rb] >= 2) continue;
        if (meets[ra][rb] == 1 && order_offset[0][a] == met_offset[ra][rb]) continue;
        met_offset[ra][rb] = order_offset[0][a];
        meets[ra][rb]++;
        picks = {a, b};
        run_meeting(picks, $sformatf("tables %0d and %0d", order_words[a].table_id,
                                     order_words[b].table_id));
      end
    end
    for (int ra = 0; ra < 5; ra++) begin
      for (int rb = ra + 1; rb < 5; rb++) begin
        $display("report order: ranks %0d and %0d met in %0d cycles", ra, rb, meets[ra][rb]);
        // The directory is read only while the schedule stages are empty.
        if (ra == 1) continue;
        check($sformatf("ranks %0d and %0d met in one cycle", ra, rb), meets[ra][rb] > 0, 1);
      end
    end

    // The cycle where most tables report
    best_offset = -1;
    best_tables = 0;
    foreach (order_words[a]) begin
      bit [4:0] ranks;
      if (order_offset[0][a] < 0) continue;
      ranks = '0;
      foreach (order_words[b]) begin
        if (order_offset[0][b] == order_offset[0][a]) begin
          ranks[report_rank(order_words[b].table_id)] = 1;
        end
      end
      if ($countones(ranks) > best_tables) begin
        best_tables = $countones(ranks);
        best_offset = order_offset[0][a];
      end
    end
    check("three or more tables met in one cycle", best_tables >= 3, 1);
    begin
      bit [4:0] taken;
      taken = '0;
      picks.delete();
      foreach (order_words[a]) begin
        int r;
        r = report_rank(order_words[a].table_id);
        if (order_offset[0][a] != best_offset || taken[r]) continue;
        taken[r] = 1;
        picks.push_back(a);
      end
      run_meeting(picks, $sformatf("%0d tables", best_tables));
      $display("report order: %0d tables met at cycle %0d of the job", best_tables, best_offset);
    end

    load_directory();
    load_schedule_table();
    set_templates();
    random_pos_maps(9);
  endtask

  initial begin
    foreach (expected[d, h, w, b]) expected[d][h][w][b] = -1000;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    check("start ready after reset", start_ready, 3);

    test_boxplus_cell();
    table_pack(4);
    load_directory();
    load_schedule_table();
    load_pwl(100, -20);
    load_heat();
    table_pack(1);
    test_directed_merges();
    set_templates();
    random_pos_maps(9);

    // One job per context, both halves, each half read back after the other fills.
    for (int k = 0; k < 24; k++) begin
      job_t job;
      job = random_job(8);
      if (k < 4) job.ctx = 3'(k);
      job_and_check(job, 1'(k % 2), k > 0);
    end

    // Rounds whose templates have no words, and a window that needs more words than the build holds.
    for (int c = 0; c < NumCtx; c++) cfg[c].pos_map = {NumPositions{4'd10}};
    cfg[1].pos_map[4*9+:4] = 4'd2;
    begin
      job_t job;
      job = run_length_job(1);
      job.ctx = 1;
      job.rounds = 6;
      job.flags = '0;
      job_and_check(job, 0, 0);
      for (int c = 0; c < NumCtx; c++) begin
        for (int p = 0; p < NumPositions; p++) cfg[c].pos_map[4*p+:4] = 4'(2 + (p % 2));
      end
      job.ctx = 2;
      job.rounds = 32;
      job_and_check(job, 1, 1);
    end

    // Random lists rewritten over the same entries, with bad parity on a few, in writes of up to
    // four words.
    for (int k = 0; k < 6; k++) begin
      table_pack(4);
      for (int e = 0; e < MechEntries; e++) random_entry(e, ($urandom_range(0, 599) == 0));
      table_pack(1);
      random_pos_maps(9);
      for (int j = 0; j < 4; j++) begin
        job_t job;
        job = random_job(12);
        job_and_check(job, 1'(j % 2), 1);
      end
    end
    repair_entries();

    // One bad entry of a template that every round uses, read in each round of each of two
    // windows: one report in each window.
    for (int c = 0; c < NumCtx; c++) cfg[c].pos_map = {NumPositions{4'd1}};
    random_entry(tmpl[1].col_base + 5, 1);
    for (int k = 0; k < 2; k++) begin
      job_t job;
      job = random_job(1);
      job.rounds = 6;
      job.commit = 6;
      job_and_check(job, 1'(k % 2), 1);
      check("reads of the bad mechanism entry", bad_entries.size(), 6);
      check("mechanism reports of a window", mech_reports, 1);
    end
    random_entry(tmpl[1].col_base + 5, 0);
    random_pos_maps(9);

    // Schedule-driven mechanisms.
    test_pwl_corners();
    test_heating();
    test_rewrite_between_windows();
    test_schedule_parity();
    test_banks();
    test_fill_meets_load();

    // Windows of many one-word rounds, each with its own schedule, and long runs of one schedule.
    for (int t = 0; t < 16; t++) begin
      tmpl[t].words = (t == 10) ? 8'd0 : 8'd1;
    end
    random_pos_maps(10);
    for (int k = 0; k < 8; k++) begin
      job_t job;
      job = (k < 4) ? random_job(1) : run_length_job(1);
      job.rounds = 6'(SlotWords);
      job_and_check(job, 1'(k % 2), 1);
    end
    set_templates();
    test_last_group_bad_slot();
    test_lookahead_past_buffer();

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
    // The job cut by the reset left half 0 partly written, and every table is loaded again.
    for (int d = 0; d < NumDut; d++) begin
      for (int w = 0; w < SlotWords; w++) begin
        for (int b = 0; b < NumBanks; b++) expected[d][0][w][b] = -1000;
      end
    end
    load_directory();
    load_schedule_table();
    load_pwl(-3, 90);
    load_heat();
    for (int e = 0; e < MechEntries; e++) random_sched_entry(e, 0);
    begin
      job_t job;
      job = run_length_job(8);
      job_and_check(job, 0, 0);
    end
    test_shift_during_job();
    test_report_order();

    $display("%0d checks, %0d cycles", checks, cycle);
    $display("largest prior latency beyond 8 cycles a word: %0d cycles, in a window of %0d fills",
             worst_overhead, worst_overhead_fills);
    if (errors != 0) $fatal(1, "FAIL tb_prior_gen: %0d errors", errors);
    $display("PASS tb_prior_gen");
    $finish;
  end

endmodule
