module tb_graph_store;
  import lbv_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam int unsigned SlotWords = 24;
  localparam int unsigned CsWords = 64;
  localparam int unsigned NumRecords = 128;
  localparam int unsigned MaxCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic regs_all_tbl_valid;
  tbl_wr_t regs_all_tbl;
  ctx_cfg_t [NumCtx-1:0] regs_gs_cfg;
  tmpl_dir_t [MaxTemplates-1:0] regs_gs_tmpl;
  logic sch_eng_load_valid;
  logic sch_eng_load_ready;
  job_t sch_eng_load_job;
  logic sch_eng_load_buf;
  logic eng_sch_loaded;
  logic eng_ing_rd_valid;
  logic eng_ing_rd_ready;
  logic [CtxW-1:0] eng_ing_rd_ctx;
  logic [RingAddrW-1:0] eng_ing_rd_addr;
  logic ing_eng_rd_valid;
  logic [63:0] ing_eng_rd_data;
  logic [1:0][WordW:0] gs_eng_words;
  logic [1:0][WinRowW-1:0] gs_eng_rows;
  logic [1:0] gs_eng_layout_error;
  logic [1:0] gs_eng_laid;
  logic [1:0] gs_eng_filled;
  logic [1:0] gs_eng_cancelled;
  logic gs_eng_load_owed;
  logic load_hold;
  logic load_cancel;
  logic eng_gs_leg_start;
  job_t eng_gs_job;
  logic eng_gs_buf;
  logic [LegW-1:0] eng_gs_leg;
  logic [IterW-1:0] eng_gs_max_iter;
  logic gs_eng_leg_done;
  logic [IterW-1:0] gs_eng_iterations;
  logic gs_eng_graph_error;
  logic gs_eng_parity_error;
  logic gs_eng_issue_valid;
  issue_rec_t gs_eng_issue;
  logic eng_gs_wb_valid;
  bank_addr_t [NumBanks-1:0] eng_gs_wb_addr;
  logic eng_gs_wb_valid_t18;
  bank_addr_t [NumBanks-1:0] eng_gs_wb_addr_t18;
  logic eng_gs_wb_valid_t17;
  bank_addr_t [NumBanks-1:0] eng_gs_wb_addr_t17;
  logic conv_gs_stop;
  logic gs_eng_stall;
  logic gs_eng_record;
  logic [7:0] gs_eng_edges;
  logic gs_eng_parity_event;
  logic [15:0] gs_eng_parity_entry;

  lbv_graph_store #(
      .NumCtx    (NumCtx),
      .SlotWords (SlotWords),
      .CsWords   (CsWords),
      .NumRecords(NumRecords)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_all_tbl_valid (regs_all_tbl_valid),
      .regs_all_tbl       (regs_all_tbl),
      .regs_gs_cfg        (regs_gs_cfg),
      .regs_gs_tmpl       (regs_gs_tmpl),
      .sch_eng_load_valid (sch_eng_load_valid),
      .sch_eng_load_ready (sch_eng_load_ready),
      .sch_eng_load_job   (sch_eng_load_job),
      .sch_eng_load_buf   (sch_eng_load_buf),
      .sch_eng_load_hold  (load_hold),
      .sch_eng_load_cancel(load_cancel),
      .eng_sch_loaded     (eng_sch_loaded),
      .eng_ing_rd_valid   (eng_ing_rd_valid),
      .eng_ing_rd_ready   (eng_ing_rd_ready),
      .eng_ing_rd_ctx     (eng_ing_rd_ctx),
      .eng_ing_rd_addr    (eng_ing_rd_addr),
      .ing_eng_rd_valid   (ing_eng_rd_valid),
      .ing_eng_rd_data    (ing_eng_rd_data),
      .gs_eng_words       (gs_eng_words),
      .gs_eng_rows        (gs_eng_rows),
      .gs_eng_layout_error(gs_eng_layout_error),
      .gs_eng_laid        (gs_eng_laid),
      .gs_eng_filled      (gs_eng_filled),
      .gs_eng_cancelled   (gs_eng_cancelled),
      .gs_eng_load_owed   (gs_eng_load_owed),
      .eng_gs_leg_start   (eng_gs_leg_start),
      .eng_gs_job         (eng_gs_job),
      .eng_gs_buf         (eng_gs_buf),
      .eng_gs_leg         (eng_gs_leg),
      .eng_gs_max_iter    (eng_gs_max_iter),
      .eng_gs_phases      (regs_gs_cfg[eng_gs_job.ctx].phases),
      .eng_gs_issue_hold  (1'b0),
      .gs_eng_leg_done    (gs_eng_leg_done),
      .gs_eng_iterations  (gs_eng_iterations),
      .gs_eng_graph_error (gs_eng_graph_error),
      .gs_eng_parity_error(gs_eng_parity_error),
      .gs_eng_issue_valid (gs_eng_issue_valid),
      .gs_eng_issue       (gs_eng_issue),
      .eng_gs_wb_valid    (eng_gs_wb_valid),
      .eng_gs_wb_addr     (eng_gs_wb_addr),
      .eng_gs_wb_valid_t18(eng_gs_wb_valid_t18),
      .eng_gs_wb_addr_t18 (eng_gs_wb_addr_t18),
      .eng_gs_wb_valid_t17(eng_gs_wb_valid_t17),
      .eng_gs_wb_addr_t17 (eng_gs_wb_addr_t17),
      .conv_gs_stop       (conv_gs_stop),
      .gs_eng_stall       (gs_eng_stall),
      .gs_eng_record      (gs_eng_record),
      .gs_eng_edges       (gs_eng_edges),
      .gs_eng_parity_event(gs_eng_parity_event),
      .gs_eng_parity_entry(gs_eng_parity_entry)
  );

  // RECORDS AS THE TESTBENCH KNOWS THEM
  // Unpacked, and packed into table words by the bit positions of the graph record format.
  typedef struct {
    bit valid[NumBanks];
    int offset[NumBanks];
    int word[NumBanks];
    bit [BenesBits-1:0] benes;
    bit pair[NumCnp];
    bit seg_valid[NumCnp][2];
    bit seg_first[NumCnp][2];
    bit seg_last[NumCnp][2];
    int seg_slot[NumCnp][2];
    int seg_det[NumCnp][2];
    bit group_last;
  } trec_t;

  typedef struct {
    bit first_iter;
    bit iter_parity;
    bit group_last;
    int leg;
    bit valid[NumBanks];
    int word[NumBanks];
    bit [BenesBits-1:0] benes;
    bit pair[NumCnp];
    bit seg_valid[NumCnp][2];
    bit seg_first[NumCnp][2];
    bit seg_last[NumCnp][2];
    int seg_slot[NumCnp][2];
    bit seg_syn[NumCnp][2];
  } tissue_t;

  typedef struct {
    int cycle;
    issue_rec_t rec;
    int word[NumBanks];  // -1 where the bank is not read
  } issued_t;
  typedef struct {
    int rounds;
    int tmpl[MaxRounds];
    int base[MaxRounds];
    int cs_base[MaxRounds];
    int det_base[MaxRounds];
    int words;
    int cs_words;
    int rows;
    bit error;
  } layout_t;
  typedef struct {
    tissue_t rec;
    int round;
    int record;
    int iter;
    bit group_first;
  } expect_t;
  typedef struct {
    bit   load;
    bit   leg;
    job_t job;
    bit   buffer;
    int   leg_index;
    int   max_iter;
    int   stop_after;
    bit   graph_error;  // the step places a graph error
  } step_t;

  // MODEL, PLANNING AND CHECKS
  // Kept in a class so that the simulator compiles them once rather than into every caller.
  class gs_model;
    tmpl_dir_t [MaxTemplates-1:0] tmpl;
    ctx_cfg_t [NumCtx-1:0] cfg;
    int now = 0;
    int errors = 0;
    trec_t pool[NumRecords];
    logic [63:0] ring[NumCtx][RingBeats];
    issued_t issued[$];

    function void fail(input string message);
      $error("%s (cycle %0d)", message, now);
      errors++;
    endfunction

    // TABLE WRITES
    function logic [GraphRecWords*32-1:0] record_bits(input trec_t rec);
      logic [GraphRecWords*32-1:0] bits;
      bits = '0;
      for (int b = 0; b < NumBanks; b++) begin
        bits[11*b+:8]   = 8'(rec.word[b]);
        bits[11*b+8+:2] = 2'(rec.offset[b]);
        bits[11*b+10]   = rec.valid[b];
      end
      bits[1408+:BenesBits] = rec.benes;
      for (int k = 0; k < NumCnp; k++) begin
        for (int h = 0; h < 2; h++) begin
          bits[2240+43*k+21*h+:9]   = 9'(rec.seg_det[k][h]);
          bits[2240+43*k+21*h+9+:9] = 9'(rec.seg_slot[k][h]);
          bits[2240+43*k+21*h+18]   = rec.seg_last[k][h];
          bits[2240+43*k+21*h+19]   = rec.seg_first[k][h];
          bits[2240+43*k+21*h+20]   = rec.seg_valid[k][h];
        end
        bits[2240+43*k+42] = rec.pair[k];
      end
      bits[2584] = rec.group_last;
      return bits;
    endfunction

    // Table words wait in a queue, each in lane 0, and the bus driver packs them into writes.
    tbl_wr_t table_words[$];

    function void queue_word(input int index, input int k, input bit last, input logic [31:0] data,
                             input logic parity);
      tbl_wr_t word;
      word = '0;
      word.table_id = TblGraph;
      word.valid = 4'b0001;
      word.lane[0].entry = 16'(index);
      word.lane[0].word = 7'(k);
      word.lane[0].last = last;
      word.lane[0].data = data;
      word.lane[0].parity = parity;
      table_words.push_back(word);
    endfunction

    function void write_record(input int index, input trec_t rec, input int bad_word);
      logic [GraphRecWords*32-1:0] bits;
      bits = record_bits(rec);
      pool[index] = rec;
      for (int k = 0; k < GraphRecWords; k++) begin
        queue_word(index, k, k == GraphRecWords - 1, bits[k*32+:32],
                   (^bits[k*32+:32]) ^ (k == bad_word));
      end
    endfunction

    // An abandoned entry: words 0 to 40 of garbage, then the real entry from word 0.
    function void write_record_restarted(input int index, input trec_t rec);
      for (int k = 0; k < 41; k++) queue_word(index, k, 1'b0, $urandom(), 1'b0);
      write_record(index, rec, -1);
    endfunction

    // REFERENCE LAYOUT AND ISSUE ORDER
    // Written from the interface specification: position index, block bases, group rules,
    // phases with one group per round in turn, and the graph errors.

    function int position(input int j, input int n, input bit exp_first, input bit exp_last);
      int start_kind;
      int end_kind;
      start_kind = (j != 0) ? 0 : (exp_first ? 2 : 1);
      end_kind   = (j != n - 1) ? 0 : (exp_last ? 2 : 1);
      return 3 * start_kind + end_kind + 9 * (j % 2);
    endfunction

    function layout_t model_layout(input job_t job);
      layout_t layout;
      int words;
      int cs;
      int rows;
      bit error;
      words = 0;
      cs = 0;
      rows = 0;
      error = 1'b0;
      layout.rounds = int'(job.rounds);
      for (int j = 0; j < int'(job.rounds); j++) begin
        int t;
        t = int'(cfg[job.ctx].pos_map[
                 4*position(j, job.rounds, job.flags.exp_first, job.flags.exp_last)+:4]);
        layout.tmpl[j] = t;
        layout.base[j] = words;
        layout.cs_base[j] = cs;
        layout.det_base[j] = j * int'(job.bpr) * 64;
        words += int'(tmpl[t].words);
        cs += int'(tmpl[t].cs_words);
        rows += int'(tmpl[t].rows);
        if (int'(tmpl[t].rec_base) + int'(tmpl[t].rec_count) > NumRecords) begin
          error = 1'b1;
        end
      end
      layout.words = words;
      layout.cs_words = cs;
      layout.rows = rows;
      layout.error = error || (words > SlotWords) || (cs > CsWords);
      return layout;
    endfunction

    logic [1:0][DetVecBits-1:0] model_det;

    function logic [DetVecBits-1:0] model_detectors(input job_t job);
      logic [DetVecBits-1:0] vector;
      vector = '0;
      for (int i = 0; i < int'(job.rounds) * int'(job.bpr); i++) begin
        vector[i*64+:64] = ring[job.ctx][(int'(job.ring_base)+i)%RingBeats];
      end
      return vector;
    endfunction

    // Issued form of one record of round j in iteration it.
    function tissue_t model_record(input trec_t rec, input layout_t layout,
                                   input logic [DetVecBits-1:0] det, input int j, input int it,
                                   input int leg, input bit group_last);
      tissue_t out;
      out.first_iter = (it == 0);
      out.iter_parity = it[0];
      out.group_last = group_last;
      out.leg = leg;
      out.benes = rec.benes;
      for (int b = 0; b < NumBanks; b++) begin
        out.valid[b] = rec.valid[b];
        out.word[b]  = rec.valid[b] ? layout.base[j-rec.offset[b]] + rec.word[b] : 0;
      end
      for (int k = 0; k < NumCnp; k++) begin
        out.pair[k] = rec.pair[k];
        for (int h = 0; h < 2; h++) begin
          out.seg_valid[k][h] = rec.seg_valid[k][h];
          out.seg_first[k][h] = rec.seg_first[k][h];
          out.seg_last[k][h]  = rec.seg_last[k][h];
          out.seg_slot[k][h]  = (layout.cs_base[j] + rec.seg_slot[k][h]) % 512;
          out.seg_syn[k][h]   = det[(layout.det_base[j]+rec.seg_det[k][h])%DetVecBits];
        end
      end
      return out;
    endfunction

    function bit record_breaks_rules(input trec_t rec, input layout_t layout, input int j);
      bit broken;
      broken = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        if (rec.valid[b]) begin
          int src;
          src = j - rec.offset[b];
          if (src < 0) broken = 1'b1;
          else if (rec.word[b] >= int'(tmpl[layout.tmpl[src]].words)) broken = 1'b1;
        end
      end
      for (int k = 0; k < NumCnp; k++) begin
        for (int h = 0; h < 2; h++) begin
          if (rec.seg_valid[k][h]
              && (rec.seg_slot[k][h] >= int'(tmpl[layout.tmpl[j]].cs_words))) begin
            broken = 1'b1;
          end
        end
      end
      return broken;
    endfunction

    function bit records_share_slot(input trec_t first, input trec_t second, input layout_t layout,
                                    input int j);
      for (int b = 0; b < NumBanks; b++) begin
        if (first.valid[b] && second.valid[b]) begin
          int src1;
          int src2;
          src1 = j - first.offset[b];
          src2 = j - second.offset[b];
          if ((src1 >= 0) && (src2 >= 0)
              && (layout.base[src1] + first.word[b] == layout.base[src2] + second.word[b])) begin
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    expect_t expected[$];
    int expected_iterations;
    bit expected_graph_error;

    // Builds the expected issue list of one leg.
    function void model_leg(input job_t job, input logic [DetVecBits-1:0] det, input int leg,
                            input int max_iter);
      layout_t layout;
      int phases;
      int first[MaxRounds][$];  // first record of each group of each round
      int size[MaxRounds][$];  // records in it, 0 for a group cut short by the template end
      int most;
      layout = model_layout(job);
      expected.delete();
      expected_iterations = 0;
      expected_graph_error = 1'b0;
      phases = int'(cfg[job.ctx].phases);
      most = 0;
      for (int j = 0; j < layout.rounds; j++) begin
        int r;
        int stop_at;
        r = int'(tmpl[layout.tmpl[j]].rec_base);
        stop_at = r + int'(tmpl[layout.tmpl[j]].rec_count);
        while (r < stop_at) begin
          first[j].push_back(r);
          if (pool[r].group_last) begin
            size[j].push_back(1);
            r += 1;
          end else if (r + 1 < stop_at) begin
            size[j].push_back(2);
            r += 2;
          end else begin
            size[j].push_back(0);
            r += 1;
          end
        end
        if (first[j].size() > most) most = first[j].size();
      end

      for (int it = 0; it < max_iter; it++) begin
        bit any;
        any = 1'b0;
        for (int p = 0; p < phases; p++) begin
          for (int g = 0; g < most; g++) begin
            for (int j = p; j < layout.rounds; j += phases) begin
              int r;
              bit broken;
              if (g >= first[j].size()) continue;
              r = first[j][g];
              broken = (size[j][g] == 0) || record_breaks_rules(pool[r], layout, j);
              if (size[j][g] == 2) begin
                broken |= record_breaks_rules(pool[r+1], layout, j);
                broken |= records_share_slot(pool[r], pool[r+1], layout, j);
              end
              if (broken) begin
                expected_graph_error = 1'b1;
                return;
              end
              for (int i = 0; i < size[j][g]; i++) begin
                expect_t e;
                e.rec = model_record(pool[r+i], layout, det, j, it, leg, i == size[j][g] - 1);
                e.round = j;
                e.record = r + i;
                e.iter = it;
                e.group_first = (i == 0);
                expected.push_back(e);
              end
              if (!any) expected_iterations++;
              any = 1'b1;
            end
          end
        end
        if (!any) return;
      end
    endfunction

    // COMPARISON
    function bit same_record(input issue_rec_t actual, input tissue_t want);
      if (actual.flags.first_iter != want.first_iter) return 1'b0;
      if (actual.flags.iter_parity != want.iter_parity) return 1'b0;
      if (actual.flags.group_last != want.group_last) return 1'b0;
      if (int'(actual.flags.leg) != want.leg) return 1'b0;
      if (actual.benes != want.benes) return 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        if (actual.bank[b].valid != want.valid[b]) return 1'b0;
        if (want.valid[b] && (int'(actual.bank[b].word) != want.word[b])) return 1'b0;
      end
      for (int k = 0; k < NumCnp; k++) begin
        if (actual.cnp[k].pair != want.pair[k]) return 1'b0;
        for (int h = 0; h < 2; h++) begin
          if (actual.cnp[k].seg[h].valid != want.seg_valid[k][h]) return 1'b0;
          if (actual.cnp[k].seg[h].first != want.seg_first[k][h]) return 1'b0;
          if (actual.cnp[k].seg[h].last != want.seg_last[k][h]) return 1'b0;
          if (int'(actual.cnp[k].seg[h].slot) != want.seg_slot[k][h]) return 1'b0;
          if (actual.cnp[k].seg[h].syn != want.seg_syn[k][h]) return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    bit bad_entries[int];
    int records_checked = 0;
    int legs_run = 0;
    int bubbles = 0;

    // Issue timing under the scoreboard rule: a group's first record may issue once every slot
    // of both records has been written (the write now itself included).
    function void check_timing(input int count);
      int write_at[int];
      int prev;
      prev = -1;
      for (int i = 0; i < count; i++) begin
        if (expected[i].group_first) begin
          int ready;
          ready = (prev < 0) ? issued[i].cycle : prev + 1;
          for (int r = i; (r < count) && ((r == i) || !expected[r].group_first); r++) begin
            for (int b = 0; b < NumBanks; b++) begin
              if (issued[r].word[b] >= 0) begin
                int slot;
                slot = issued[r].word[b] * NumBanks + b;
                if (write_at.exists(slot) && (write_at[slot] > ready)) ready = write_at[slot];
              end
            end
          end
          if (issued[i].cycle < ready) begin
            fail($sformatf(
                 "record %0d issued in cycle %0d before its slots are written (%0d)",
                 i,
                 issued[i].cycle,
                 ready
                 ));
          end else if (issued[i].cycle > ready) begin
            // the record FIFO fills during the first groups of a leg; after that issue must
            // never wait for fetch
            bubbles += issued[i].cycle - ready;
            if (i >= 8) begin
              fail($sformatf("record %0d waited %0d cycles for fetch", i, issued[i].cycle - ready));
            end
          end
        end else if (issued[i].cycle != issued[i-1].cycle + 1) begin
          fail($sformatf(
               "group split: record %0d issued %0d cycles after the first",
               i,
               issued[i].cycle - issued[i-1].cycle
               ));
        end
        for (int b = 0; b < NumBanks; b++) begin
          if (issued[i].word[b] >= 0) begin
            write_at[issued[i].word[b]*NumBanks+b] = issued[i].cycle + LatPipe;
          end
        end
        prev = issued[i].cycle;
      end
    endfunction

    // LOAD AND LEG DRIVERS

    // Runs one leg to its end; stop_after >= 0 raises the convergence stop after that many
    // records have issued.

    // GRAPH BUILDERS

    function trec_t empty_rec();
      trec_t rec;
      for (int b = 0; b < NumBanks; b++) begin
        rec.valid[b]  = 1'b0;
        rec.offset[b] = 0;
        rec.word[b]   = 0;
      end
      rec.benes = '0;
      for (int k = 0; k < NumCnp; k++) begin
        rec.pair[k] = 1'b0;
        for (int h = 0; h < 2; h++) begin
          rec.seg_valid[k][h] = 1'b0;
          rec.seg_first[k][h] = 1'b0;
          rec.seg_last[k][h]  = 1'b0;
          rec.seg_slot[k][h]  = 0;
          rec.seg_det[k][h]   = 0;
        end
      end
      rec.group_last = 1'b0;
      return rec;
    endfunction

    // Random record of a template: own entries over own_words words, offset entries over
    // old_words words (the smallest block they can meet), banks outside avoid[] only.
    function trec_t random_rec(input int own_words, input int old_words, input int max_offset,
                               input int cs_words, input int density, input bit avoid[NumBanks]);
      trec_t rec;
      rec = empty_rec();
      for (int b = 0; b < NumBanks; b++) begin
        if (!avoid[b] && ($urandom_range(99) < density)) begin
          rec.valid[b]  = 1'b1;
          rec.offset[b] = $urandom_range(max_offset);
          rec.word[b]   = $urandom_range((rec.offset[b] == 0 ? own_words : old_words) - 1);
        end
      end
      for (int i = 0; i < BenesBits; i += 32) rec.benes[i+:32] = $urandom();
      for (int k = 0; k < NumCnp; k++) begin
        rec.pair[k] = $urandom_range(1);
        for (int h = 0; h < 2; h++) begin
          rec.seg_valid[k][h] = $urandom_range(1);
          rec.seg_first[k][h] = $urandom_range(1);
          rec.seg_last[k][h]  = $urandom_range(1);
          rec.seg_slot[k][h]  = $urandom_range(cs_words - 1);
          rec.seg_det[k][h]   = $urandom_range(MaxDetPerRound - 1);
        end
      end
      return rec;
    endfunction

    // Fills records [base, base + count) of a template with random groups.
    function void fill_template(input int index, input int base, input int count, input int words,
                                input int old_words, input int max_offset, input int cs_words,
                                input int rows, input int density, input int two_percent);
      int r;
      bit none[NumBanks];
      tmpl[index].rec_base = RecW'(base);
      tmpl[index].rec_count = RecW'(count);
      tmpl[index].words = WordW'(words);
      tmpl[index].rows = RowW'(rows);
      tmpl[index].cs_words = CsSlotW'(cs_words);
      tmpl[index].col_base = '0;
      for (int b = 0; b < NumBanks; b++) none[b] = 1'b0;
      r = base;
      while (r < base + count) begin
        trec_t first;
        first = random_rec(words, old_words, max_offset, cs_words, density, none);
        if ((r + 1 < base + count) && ($urandom_range(99) < two_percent)) begin
          trec_t second;
          bit used[NumBanks];
          for (int b = 0; b < NumBanks; b++) used[b] = first.valid[b];
          second = random_rec(words, old_words, max_offset, cs_words, density, used);
          first.group_last = 1'b0;
          second.group_last = $urandom_range(1);  // ignored in the second record
          write_record(r, first, -1);
          write_record(r + 1, second, -1);
          r += 2;
        end else begin
          first.group_last = 1'b1;
          write_record(r, first, -1);
          r += 1;
        end
      end
    endfunction

    function job_t make_job(input int ctx, input int rounds, input int bpr, input int ring_base,
                            input bit exp_first, input bit exp_last);
      job_t job;
      job = '0;
      job.ctx = CtxW'(ctx);
      job.rounds = RoundCntW'(rounds);
      job.bpr = BprW'(bpr);
      job.ring_base = RingAddrW'(ring_base);
      job.flags.exp_first = exp_first;
      job.flags.exp_last = exp_last;
      return job;
    endfunction

    // Position map: start positions (index 3s + e for s > 0) on template start_tmpl, interior
    // rounds on even_tmpl and odd_tmpl by parity.
    function logic [NumPositions*TmplW-1:0] pos_map(input int start_tmpl, input int even_tmpl,
                                                    input int odd_tmpl, input int last_tmpl);
      logic [NumPositions*TmplW-1:0] map;
      for (int i = 0; i < NumPositions; i++) begin
        int s;
        int e;
        s = (i % 9) / 3;
        e = i % 3;
        if (s != 0) map[4*i+:4] = 4'(start_tmpl);
        else if (e != 0) map[4*i+:4] = 4'(last_tmpl);
        else map[4*i+:4] = 4'((i >= 9) ? odd_tmpl : even_tmpl);
      end
      return map;
    endfunction

    function void set_ctx(input int ctx, input int phases,
                          input logic [NumPositions*TmplW-1:0] map);
      cfg[ctx].enable  = 1'b1;
      cfg[ctx].phases  = 2'(phases);
      cfg[ctx].pos_map = map;
    endfunction

    // STEPS
    // Every step sets up tables and configuration, then optionally loads a buffer and runs a
    // leg. Templates 0 to 3: start (2 words, no offsets), even interior (3 words, offsets up to
    // two rounds), odd interior (2 words, one round), window end (1 word, one round).

    function void build_graph(input int density, input int two_percent, input int per_tmpl);
      fill_template(0, 0, per_tmpl, 2, 1, 0, 6, 17, density, two_percent);
      fill_template(1, 20, per_tmpl + 3, 3, 1, 2, 5, 23, density, two_percent);
      fill_template(2, 40, per_tmpl - 1, 2, 1, 1, 7, 11, density, two_percent);
      fill_template(3, 60, per_tmpl + 1, 1, 1, 1, 4, 9, density, two_percent);
    endfunction

    // Templates 4 and 5: one single-record group each, one word and cs_words words, for a
    // window of two rounds. Processor 0 carries a row on the own block's word 0, banks 4r to
    // 4r+3, at check-state slot slot0 and slot1.
    function void two_round_graph(input int cs_words, input int slot0, input int slot1);
      for (int r = 0; r < 2; r++) begin
        trec_t rec;
        rec = empty_rec();
        rec.group_last = 1'b1;
        for (int b = 4 * r; b < 4 * r + 4; b++) rec.valid[b] = 1'b1;
        rec.seg_valid[0][0] = 1'b1;
        rec.seg_first[0][0] = 1'b1;
        rec.seg_last[0][0] = 1'b1;
        rec.seg_slot[0][0] = (r == 0) ? slot0 : slot1;
        tmpl[4+r].rec_base = RecW'(80 + r);
        tmpl[4+r].rec_count = RecW'(1);
        tmpl[4+r].words = WordW'(1);
        tmpl[4+r].rows = RowW'(1);
        tmpl[4+r].cs_words = CsSlotW'(cs_words);
        tmpl[4+r].col_base = '0;
        write_record(80 + r, rec, -1);
      end
      set_ctx(0, 1, pos_map(4, 4, 5, 5));
    endfunction

    function step_t leg_step(input job_t job, input bit buffer, input bit do_load, input int leg,
                             input int max_iter, input int stop_after);
      step_t step;
      step.load = do_load;
      step.leg = 1'b1;
      step.job = job;
      step.buffer = buffer;
      step.leg_index = leg;
      step.max_iter = max_iter;
      step.stop_after = stop_after;
      step.graph_error = 1'b0;
      return step;
    endfunction

    function step_t plan_step(input int index);
      step_t step;
      trec_t rec;
      bit none[NumBanks];
      for (int b = 0; b < NumBanks; b++) none[b] = 1'b0;
      bad_entries.delete();
      case (index)
        // two phases, experiment start, four iterations
        0: begin
          set_ctx(1, 2, pos_map(0, 1, 2, 3));
          set_ctx(2, 3, pos_map(0, 1, 2, 3));
          set_ctx(3, 2, pos_map(0, 2, 1, 3));
          build_graph(25, 40, 6);
          step = leg_step(make_job(1, 5, 2, 120, 1'b1, 1'b0), 1'b0, 1'b1, 0, 4, -1);
        end
        // three phases, experiment end, into the other buffer
        1:  step = leg_step(make_job(2, 7, 1, 3, 1'b0, 1'b1), 1'b1, 1'b1, 2, 3, -1);
        // the first buffer is still intact
        2:  step = leg_step(make_job(1, 5, 2, 120, 1'b1, 1'b0), 1'b0, 1'b0, 1, 2, -1);
        // a window of one round
        3:  step = leg_step(make_job(2, 1, 3, 50, 1'b1, 1'b1), 1'b0, 1'b1, 0, 2, -1);
        // even and odd interior templates swapped
        4:  step = leg_step(make_job(3, 6, 1, 77, 1'b0, 1'b0), 1'b1, 1'b1, 3, 2, -1);
        // one entry per record: hardly any hazards, issue at one record per now
        5: begin
          set_ctx(0, 3, pos_map(0, 1, 2, 3));
          build_graph(1, 30, 12);
          step = leg_step(make_job(0, 9, 1, 10, 1'b1, 1'b0), 1'b0, 1'b1, 0, 3, -1);
        end
        // dense records: hazards between neighbouring rounds, two and three phases
        6: begin
          set_ctx(0, 2, pos_map(0, 1, 2, 3));
          build_graph(80, 50, 5);
          step = leg_step(make_job(0, 8, 1, 0, 1'b1, 1'b1), 1'b0, 1'b1, 0, 3, -1);
        end
        7: begin
          set_ctx(0, 3, pos_map(0, 1, 2, 3));
          step = leg_step(make_job(0, 8, 1, 0, 1'b0, 1'b0), 1'b1, 1'b1, 0, 3, -1);
        end
        // stops from convergence at several points, then one already up at the start
        8: begin
          set_ctx(1, 2, pos_map(0, 1, 2, 3));
          build_graph(20, 50, 6);
          step = leg_step(make_job(1, 6, 2, 30, 1'b1, 1'b0), 1'b0, 1'b1, 0, 4, 3);
        end
        9, 10, 11, 12, 13: begin
          step = leg_step(make_job(1, 6, 2, 30, 1'b1, 1'b0), 1'b0, 1'b0, index % 5, 4,
                          3 + 17 * (index - 8));
        end
        14: step = leg_step(make_job(1, 6, 2, 30, 1'b1, 1'b0), 1'b0, 1'b0, 0, 4, 0);
        // graph errors, each placed in one group; issue stops before it
        15: begin
          // offset before the window: template 0 serves round 0
          set_ctx(1, 2, pos_map(0, 1, 2, 3));
          build_graph(20, 0, 4);
          rec = pool[2];
          rec.valid[9] = 1'b1;
          rec.offset[9] = 1;
          rec.word[9] = 0;
          write_record(2, rec, -1);
          step = leg_step(make_job(1, 5, 1, 0, 1'b1, 1'b0), 1'b0, 1'b1, 0, 3, -1);
          step.graph_error = 1'b1;
        end
        16: begin
          // word outside its block: template 3 (one word) is the last round
          build_graph(20, 0, 4);
          rec = pool[61];
          rec.valid[5] = 1'b1;
          rec.offset[5] = 0;
          rec.word[5] = 1;
          write_record(61, rec, -1);
          step = leg_step(make_job(1, 5, 1, 0, 1'b1, 1'b0), 1'b1, 1'b1, 0, 3, -1);
          step.graph_error = 1'b1;
        end
        17: begin
          // check-state word at the capacity, past its template's cs_words too
          build_graph(20, 0, 4);
          rec = pool[42];
          rec.seg_valid[6][1] = 1'b1;
          rec.seg_slot[6][1] = CsWords;
          write_record(42, rec, -1);
          step = leg_step(make_job(1, 5, 1, 0, 1'b1, 1'b0), 1'b0, 1'b1, 0, 3, -1);
          step.graph_error = 1'b1;
        end
        18: begin
          // one slot in both records of a group (blocks are disjoint, so one offset does it)
          build_graph(10, 0, 4);
          rec = random_rec(3, 1, 0, 5, 5, none);
          rec.group_last = 1'b0;
          rec.valid[77] = 1'b1;
          rec.offset[77] = 0;
          rec.word[77] = 2;
          write_record(22, rec, -1);
          rec = random_rec(3, 1, 0, 5, 0, none);
          rec.group_last = 1'b1;
          rec.valid[77] = 1'b1;
          rec.offset[77] = 0;
          rec.word[77] = 2;
          write_record(23, rec, -1);
          step = leg_step(make_job(1, 5, 1, 0, 1'b1, 1'b0), 1'b1, 1'b1, 0, 3, -1);
          step.graph_error = 1'b1;
        end
        19: begin
          // a group cut short by the end of its template
          build_graph(20, 0, 4);
          rec = pool[64];
          rec.group_last = 1'b0;
          write_record(64, rec, -1);
          step = leg_step(make_job(1, 5, 1, 0, 1'b1, 1'b0), 1'b0, 1'b1, 0, 3, -1);
          step.graph_error = 1'b1;
        end
        // layout errors: block words, check-state words, records past the pool
        20: begin
          set_ctx(2, 2, pos_map(1, 1, 1, 1));
          build_graph(10, 30, 3);
          step = leg_step(make_job(2, 9, 1, 0, 1'b1, 1'b1), 1'b0, 1'b1, 0, 1, -1);
          step.leg = 1'b0;
        end
        21: begin
          tmpl[1].words = 1;
          step = leg_step(make_job(2, 13, 1, 0, 1'b1, 1'b1), 1'b1, 1'b1, 0, 1, -1);
          step.leg = 1'b0;
        end
        22: begin
          tmpl[1].words = 3;
          tmpl[1].rec_base = RecW'(NumRecords - 2);
          step = leg_step(make_job(2, 2, 1, 0, 1'b1, 1'b1), 1'b0, 1'b1, 0, 1, -1);
          step.leg = 1'b0;
        end
        // parity errors on two records, and an entry restarted halfway
        23: begin
          set_ctx(1, 3, pos_map(0, 1, 2, 3));
          build_graph(20, 40, 4);
          write_record(41, pool[41], 17);
          bad_entries[41] = 1'b1;
          write_record(3, pool[3], 80);
          bad_entries[3] = 1'b1;
          write_record_restarted(60, pool[60]);
          step = leg_step(make_job(1, 6, 1, 5, 1'b1, 1'b0), 1'b1, 1'b1, 4, 2, -1);
        end
        // check-state slots against the template's own cs_words, with the sum well inside
        // the capacity
        24: begin
          // round 0's slot 1 of 1 word would be round 1's slot 0
          two_round_graph(1, 1, 0);
          step = leg_step(make_job(0, 2, 1, 0, 1'b1, 1'b1), 1'b0, 1'b1, 0, 3, -1);
          step.graph_error = 1'b1;
        end
        25: begin
          // the last round's half 1 of a pair past its word; round 0's group issues first
          two_round_graph(1, 0, 0);
          rec = pool[81];
          rec.pair[3] = 1'b1;
          for (int h = 0; h < 2; h++) begin
            rec.seg_valid[3][h] = 1'b1;
            rec.seg_first[3][h] = 1'b1;
            rec.seg_last[3][h]  = 1'b1;
            rec.seg_slot[3][h]  = h;
          end
          write_record(81, rec, -1);
          step = leg_step(make_job(0, 2, 1, 0, 1'b1, 1'b1), 1'b1, 1'b1, 0, 3, -1);
          step.graph_error = 1'b1;
        end
        26: begin
          // the last word of each round
          two_round_graph(2, 1, 1);
          step = leg_step(make_job(0, 2, 1, 0, 1'b1, 1'b1), 1'b0, 1'b1, 0, 3, -1);
        end
        default: begin
          int ctx;
          int rounds;
          int bpr;
          ctx = $urandom_range(NumCtx - 1);
          set_ctx(ctx, 2 + $urandom_range(1), pos_map(0, 1, 2, 3));
          build_graph($urandom_range(2, 40), $urandom_range(60), 3 + $urandom_range(5));
          rounds = 1 + $urandom_range(7);
          bpr = 1 + $urandom_range(7);
          if (rounds * bpr > 64) bpr = 64 / rounds;
          step = leg_step(
              make_job(
                  ctx,
                  rounds,
                  bpr,
                  $urandom_range(
                      RingBeats - 1
                  ),
                  $urandom_range(
                      1
                  ),
                  $urandom_range(
                      1)
              ),
              index[0],
              1'b1,
              $urandom_range(
                  4
              ),
              1 + $urandom_range(
                  3
              ),
              ($urandom_range(
                  3
              ) == 0) ? $urandom_range(
                  40) : -1
          );
        end
      endcase
      return step;
    endfunction

  endclass

  gs_model m = new();

  // WRITE STAGE AND ISSUE MONITOR
  // Every issued record reaches the write stage LatPipe cycles later, as in the engine.
  logic [LatPipe-1:0] wb_valid_line;
  bank_addr_t [LatPipe-1:0][NumBanks-1:0] wb_addr_line;
  int stall_events = 0;
  int edge_count = 0;
  int parity_events[$];

  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    m.now = cycle + 1;
  end

  // RING READ RESPONDER
  // Requests are taken with a random ready and answered in order after a random delay.
  typedef struct {
    int due;
    logic [63:0] data;
  } reply_t;
  reply_t replies[$];
  int ring_ready_percent = 70;

  always @(posedge clk) begin
    if (rst_n) begin
      if (eng_ing_rd_valid && eng_ing_rd_ready) begin
        reply_t reply;
        reply.due  = cycle + 1 + $urandom_range(3);
        reply.data = m.ring[eng_ing_rd_ctx][eng_ing_rd_addr];
        if ((replies.size() != 0) && (reply.due < replies[$].due)) reply.due = replies[$].due;
        replies.push_back(reply);
      end
      if ((replies.size() != 0) && (replies[0].due <= cycle)) begin
        ing_eng_rd_valid <= 1'b1;
        ing_eng_rd_data  <= replies[0].data;
        void'(replies.pop_front());
      end else begin
        ing_eng_rd_valid <= 1'b0;
        ing_eng_rd_data  <= 'x;
      end
      eng_ing_rd_ready <= ($urandom_range(99) < ring_ready_percent);
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_line <= '0;
    end else begin
      wb_valid_line <= {wb_valid_line[LatPipe-2:0], gs_eng_issue_valid};
      wb_addr_line  <= {wb_addr_line[LatPipe-2:0], gs_eng_issue.bank};
    end
  end
  assign eng_gs_wb_valid = wb_valid_line[LatPipe-1];
  assign eng_gs_wb_addr = wb_addr_line[LatPipe-1];
  assign eng_gs_wb_valid_t18 = wb_valid_line[LatPipe-2];
  assign eng_gs_wb_addr_t18 = wb_addr_line[LatPipe-2];
  assign eng_gs_wb_valid_t17 = wb_valid_line[LatPipe-3];
  assign eng_gs_wb_addr_t17 = wb_addr_line[LatPipe-3];
  always @(posedge clk) begin
    if (rst_n) begin
      if (gs_eng_issue_valid) begin
        issued_t entry;
        entry.cycle = cycle;
        entry.rec   = gs_eng_issue;
        for (int b = 0; b < NumBanks; b++) begin
          entry.word[b] = gs_eng_issue.bank[b].valid ? int'(gs_eng_issue.bank[b].word) : -1;
        end
        m.issued.push_back(entry);
        edge_count += int'(gs_eng_edges);
        if (!gs_eng_record) m.fail("record event missing");
      end else if (gs_eng_record || (gs_eng_edges != 0)) begin
        m.fail("record event without an issue");
      end
      if (gs_eng_stall) stall_events++;
      if (gs_eng_parity_event) parity_events.push_back(int'(gs_eng_parity_entry));
    end
  end
  // A write takes up to bus_lanes words, as long as each is the word after the one before it.
  // Records are 81 words long, so full writes end consecutive records in every lane in turn.
  int bus_lanes = 1;

  function automatic bit word_follows(input tbl_lane_t prev, input tbl_lane_t next);
    return prev.last ? ((next.word == '0) && (next.entry == prev.entry + 16'd1))
                     : ((next.entry == prev.entry) && (next.word == prev.word + 7'd1));
  endfunction

  always @(posedge clk) begin
    if (rst_n && (m.table_words.size() != 0)) begin
      tbl_wr_t wr;
      tbl_wr_t next;
      wr = m.table_words.pop_front();
      for (int j = 1; j < bus_lanes; j++) begin
        if (m.table_words.size() == 0) break;
        next = m.table_words[0];
        if (!word_follows(wr.lane[j-1], next.lane[0])) break;
        void'(m.table_words.pop_front());
        wr.valid[j] = 1'b1;
        wr.lane[j]  = next.lane[0];
      end
      regs_all_tbl_valid <= 1'b1;
      regs_all_tbl <= wr;
    end else begin
      regs_all_tbl_valid <= 1'b0;
    end
  end
  // Half of the loads hold their first three rounds for a random time, as a
  // load does while its carry is owed.
  int held_loads = 0;

  task automatic load(input job_t job, input bit buffer);
    int guard;
    int hold_cycles;
    hold_cycles = $urandom_range(1) ? $urandom_range(1, 40) : 0;
    @(negedge clk);
    sch_eng_load_valid <= 1'b1;
    sch_eng_load_job   <= job;
    sch_eng_load_buf   <= buffer;
    // ready is a register, so its value here holds at the next edge
    while (!sch_eng_load_ready) @(negedge clk);
    @(negedge clk);
    sch_eng_load_valid <= 1'b0;
    load_hold <= (hold_cycles != 0);
    if (hold_cycles != 0) held_loads++;
    guard = 0;
    while (!eng_sch_loaded) begin
      @(negedge clk);
      if (hold_cycles > 0) begin
        hold_cycles--;
        if (hold_cycles == 0) load_hold <= 1'b0;
      end
      if (++guard > 2000) begin
        m.fail("detector load never completes");
        return;
      end
    end
    if ((hold_cycles > 0) && (job.rounds != 0))
      m.fail("detector load ended while its head was held");
    load_hold <= 1'b0;
    if (!gs_eng_laid[buffer] || !gs_eng_filled[buffer] || gs_eng_cancelled[buffer]) begin
      m.fail($sformatf(
             "buffer %0d laid %0b filled %0b cancelled %0b after its load",
             buffer,
             gs_eng_laid[buffer],
             gs_eng_filled[buffer],
             gs_eng_cancelled[buffer]
             ));
    end
    m.model_det[buffer] = m.model_detectors(job);
    check_layout(job, buffer);
  endtask
  task automatic check_layout(input job_t job, input bit buffer);
    layout_t layout;
    layout = m.model_layout(job);
    if (gs_eng_layout_error[buffer] !== layout.error) begin
      m.fail($sformatf("layout error %0b, model %0b", gs_eng_layout_error[buffer], layout.error));
    end
    if (!layout.error) begin
      if (int'(gs_eng_words[buffer]) != layout.words) begin
        m.fail($sformatf("window words %0d, model %0d", gs_eng_words[buffer], layout.words));
      end
      if (int'(gs_eng_rows[buffer]) != layout.rows) begin
        m.fail($sformatf("window rows %0d, model %0d", gs_eng_rows[buffer], layout.rows));
      end
      if (u_dut.u_load.det_q[buffer] !== m.model_det[buffer]) m.fail("detector buffer differs");
    end
  endtask
  task automatic run_leg(input job_t job, input bit buffer, input int leg, input int max_iter,
                         input int stop_after);
    int guard;
    int stop_cycle;
    int count;
    m.model_leg(job, m.model_det[buffer], leg, max_iter);
    m.issued.delete();
    parity_events.delete();
    @(negedge clk);
    eng_gs_job <= job;
    eng_gs_buf <= buffer;
    eng_gs_leg <= LegW'(leg);
    eng_gs_max_iter <= IterW'(max_iter);
    eng_gs_leg_start <= 1'b1;
    conv_gs_stop <= 1'b0;
    @(negedge clk);
    eng_gs_leg_start <= 1'b0;
    stop_cycle = -1;
    guard = 0;
    // a stop raised at this negedge is seen at the next edge, so no group starts after
    // the current cycle
    while (1) begin
      if ((stop_after >= 0) && (stop_cycle < 0) && (m.issued.size() >= stop_after)) begin
        conv_gs_stop <= 1'b1;
        stop_cycle = cycle;
      end
      if (gs_eng_leg_done) break;
      @(negedge clk);
      if (++guard > 100000) begin
        m.fail("leg never ends");
        return;
      end
    end
    @(negedge clk);
    m.legs_run++;
    count = m.issued.size();

    // order, stitched addresses and flags; a leg that ended before its stop was raised is
    // checked whole
    if ((stop_after < 0) || (stop_cycle < 0)) begin
      if (count != m.expected.size()) begin
        m.fail($sformatf("%0d records issued, model expects %0d", count, m.expected.size()));
      end
      if (gs_eng_graph_error !== m.expected_graph_error) begin
        m.fail($sformatf("graph error %0b, model %0b", gs_eng_graph_error, m.expected_graph_error));
      end
      if (int'(gs_eng_iterations) != m.expected_iterations) begin
        m.fail($sformatf("%0d iterations, model %0d", gs_eng_iterations, m.expected_iterations));
      end
    end else begin
      // a stop ends issue at the first group boundary it meets
      if (count > m.expected.size()) m.fail("more records than the model after a stop");
      if ((count != 0) && (count < m.expected.size()) && !m.expected[count].group_first) begin
        m.fail("stop split a group");
      end
      for (int i = 0; i < count; i++) begin
        if (m.expected[i].group_first && (m.issued[i].cycle > stop_cycle)) begin
          m.fail($sformatf(
                 "group started in cycle %0d after the stop in cycle %0d",
                 m.issued[i].cycle,
                 stop_cycle
                 ));
        end
      end
      if (int'(gs_eng_iterations) != ((count == 0) ? 0 : m.expected[count-1].iter + 1)) begin
        m.fail($sformatf("%0d iterations after a stop with %0d records", gs_eng_iterations, count));
      end
      if (gs_eng_graph_error) m.fail("graph error after a stop");
    end
    for (int i = 0; i < count && i < m.expected.size(); i++) begin
      if (!m.same_record(m.issued[i].rec, m.expected[i].rec)) begin
        m.fail($sformatf(
               "record %0d (round %0d, entry %0d, iteration %0d) differs",
               i,
               m.expected[i].round,
               m.expected[i].record,
               m.expected[i].iter
               ));
        break;
      end
      m.records_checked++;
    end
    if (count <= m.expected.size()) m.check_timing(count);

    // parity
    begin
      int bad;
      bad = 0;
      for (int i = 0; i < count && i < m.expected.size(); i++) begin
        if (m.bad_entries.exists(m.expected[i].record)) begin
          if ((bad >= parity_events.size()) || (parity_events[bad] != m.expected[i].record)) begin
            m.fail($sformatf("parity event for entry %0d missing", m.expected[i].record));
          end
          bad++;
        end
      end
      if (bad != parity_events.size()) m.fail("parity events without a bad record");
      if (gs_eng_parity_error !== (bad != 0)) m.fail("leg parity flag");
    end

    // drain the write stage before the next leg, as the engine does
    conv_gs_stop <= 1'b0;
    repeat (LatPipe + 2) @(posedge clk);
  endtask
  localparam int NumSteps = 39;
  // A load takes as many cycles as it has words, even when its writes carry four, because the
  // ring stimulus draws random numbers every cycle and the legs would otherwise see other random
  // values. +packed_loads starts the step as soon as the load is written.
  task automatic wait_tables();
    int words;
    int start;
    words = m.table_words.size();
    start = cycle;
    while (m.table_words.size() != 0) @(posedge clk);
    if (!$test$plusargs("packed_loads")) begin
      while (cycle < start + words) @(posedge clk);
    end
    repeat (2) @(posedge clk);
  endtask
  // WATCHDOG
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $error("watchdog: %0d cycles", MaxCycles);
    $fatal(1, "FAIL tb_graph_store");
  end

  initial begin
    regs_all_tbl_valid = 1'b0;
    regs_all_tbl = '0;
    regs_gs_cfg = '0;
    regs_gs_tmpl = '0;
    sch_eng_load_valid = 1'b0;
    load_hold = 1'b0;
    load_cancel = 1'b0;
    sch_eng_load_job = '0;
    sch_eng_load_buf = 1'b0;
    eng_ing_rd_ready = 1'b0;
    ing_eng_rd_valid = 1'b0;
    ing_eng_rd_data = '0;
    eng_gs_leg_start = 1'b0;
    eng_gs_job = '0;
    eng_gs_buf = 1'b0;
    eng_gs_leg = '0;
    eng_gs_max_iter = '0;
    conv_gs_stop = 1'b0;
    m.tmpl = '0;
    m.cfg = '0;
    begin
      int seed;
      seed = 1;
      void'($value$plusargs("seed=%d", seed));
      void'($urandom(seed));
    end
    for (int c = 0; c < NumCtx; c++) begin
      for (int a = 0; a < RingBeats; a++) m.ring[c][a] = {$urandom(), $urandom()};
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int index = 0; index < NumSteps; index++) begin
      step_t step;
      step = m.plan_step(index);
      bus_lanes = (index % 2 == 1) ? 4 : 1;
      regs_gs_tmpl = m.tmpl;
      regs_gs_cfg = m.cfg;
      wait_tables();
      if (step.load) load(step.job, step.buffer);
      if (step.leg) begin
        run_leg(step.job, step.buffer, step.leg_index, step.max_iter, step.stop_after);
        if (step.graph_error && !m.expected_graph_error) begin
          m.fail($sformatf("step %0d: the graph error was not placed", index));
        end
      end
    end

    $display("tb_graph_store: %0d legs, %0d records checked, %0d edges, %0d stall cycles",
             m.legs_run, m.records_checked, edge_count, stall_events);
    $display("tb_graph_store: %0d issue cycles lost to fetch, %0d loads held", m.bubbles,
             held_loads);
    if (m.errors != 0) $fatal(1, "FAIL tb_graph_store: %0d errors", m.errors);
    $display("PASS tb_graph_store");
    $finish;
  end

endmodule
