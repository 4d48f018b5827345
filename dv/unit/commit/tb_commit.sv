// Unit test of the commit unit and the solution store against a model written from the specification.
module tb_commit;
  import lbv_pkg::*;

  localparam int NumCtx = 4;
  localparam int SlotWords = 24;
  localparam int MechEntries = 4096;
  localparam int ObsEntries = 1024;
  localparam int BndEntries = 1024;
  localparam longint Watchdog = 2000000;

  // CLOCK, RESET, WATCHDOG
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint total_cycles = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (total_cycles > Watchdog) begin
      $error("watchdog: test did not finish");
      $fatal(1, "FAIL tb_commit");
    end
  end

  // DUT
  logic                         sch_cmt_start_valid;
  logic                         sch_cmt_start_ready;
  job_t                         sch_cmt_start_job;
  dec_sum_t                     sch_cmt_start_sum;
  logic      [             1:0] sch_cmt_start_sol;
  logic                         cmt_sch_done;
  ctx_cfg_t  [      NumCtx-1:0] regs_cmt_cfg;
  tmpl_dir_t [MaxTemplates-1:0] regs_cmt_tmpl;
  logic                         regs_cmt_corr_out;
  logic                         regs_all_tbl_valid;
  tbl_wr_t                      regs_all_tbl;
  logic                         cmt_sol_rd_en;
  logic      [             1:0] cmt_sol_rd_buf;
  logic      [       WordW-1:0] cmt_sol_rd_word;
  logic      [    NumBanks-1:0] sol_cmt_rd_bits;
  logic                         eng_sol_wr_en;
  logic      [             1:0] eng_sol_wr_buf;
  logic      [       WordW-1:0] eng_sol_wr_word;
  logic      [    NumBanks-1:0] eng_sol_wr_bits;
  logic                         cmt_ing_carry_valid;
  logic                         cmt_ing_carry_ready;
  carry_t                       cmt_ing_carry;
  logic                         m_axis_res_tvalid;
  logic                         m_axis_res_tready;
  logic      [            63:0] m_axis_res_tdata;
  logic                         m_axis_res_tlast;
  events_t                      cmt_regs_events;
  logic      [             1:0] cmt_regs_parity_count;

  lbv_commit #(
      .NumCtx     (NumCtx),
      .SlotWords  (SlotWords),
      .MechEntries(MechEntries),
      .ObsEntries (ObsEntries),
      .BndEntries (BndEntries),
      .HasCorr    (1'b1)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sch_cmt_start_valid  (sch_cmt_start_valid),
      .sch_cmt_start_ready  (sch_cmt_start_ready),
      .sch_cmt_start_job    (sch_cmt_start_job),
      .sch_cmt_start_sum    (sch_cmt_start_sum),
      .sch_cmt_start_sol    (sch_cmt_start_sol),
      .cmt_sch_done         (cmt_sch_done),
      .regs_cmt_cfg         (regs_cmt_cfg),
      .regs_cmt_tmpl        (regs_cmt_tmpl),
      .regs_cmt_corr_out    (regs_cmt_corr_out),
      .regs_all_tbl_valid   (regs_all_tbl_valid),
      .regs_all_tbl         (regs_all_tbl),
      .cmt_sol_rd_en        (cmt_sol_rd_en),
      .cmt_sol_rd_buf       (cmt_sol_rd_buf),
      .cmt_sol_rd_word      (cmt_sol_rd_word),
      .sol_cmt_rd_bits      (sol_cmt_rd_bits),
      .cmt_ing_carry_valid  (cmt_ing_carry_valid),
      .cmt_ing_carry_ready  (cmt_ing_carry_ready),
      .cmt_ing_carry        (cmt_ing_carry),
      .m_axis_res_tvalid    (m_axis_res_tvalid),
      .m_axis_res_tready    (m_axis_res_tready),
      .m_axis_res_tdata     (m_axis_res_tdata),
      .m_axis_res_tlast     (m_axis_res_tlast),
      .cmt_regs_events      (cmt_regs_events),
      .cmt_regs_parity_count(cmt_regs_parity_count)
  );

  lbv_sol_store #(
      .SlotWords(SlotWords)
  ) u_sol (
      .clk            (clk),
      .rst_n          (rst_n),
      .eng_sol_wr_en  (eng_sol_wr_en),
      .eng_sol_wr_buf (eng_sol_wr_buf),
      .eng_sol_wr_word(eng_sol_wr_word),
      .eng_sol_wr_bits(eng_sol_wr_bits),
      .cmt_sol_rd_en  (cmt_sol_rd_en),
      .cmt_sol_rd_buf (cmt_sol_rd_buf),
      .cmt_sol_rd_word(cmt_sol_rd_word),
      .sol_cmt_rd_bits(sol_cmt_rd_bits)
  );

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endfunction

  // TABLES AS WRITTEN (data and the parity bit that went with it)
  bit [ 31:0] col_tbl   [ MechEntries];
  bit         col_par   [ MechEntries];
  bit [ 31:0] obs_tbl   [  ObsEntries];
  bit         obs_par   [  ObsEntries];
  bit [ 31:0] bnd_tbl   [  BndEntries];
  bit         bnd_par   [  BndEntries];
  int         tmpl_words[MaxTemplates];
  int         tmpl_base [MaxTemplates];
  bit [  3:0] pos_map   [      NumCtx] [NumPositions];
  bit [127:0] sol       [           4] [   SlotWords];

  always_comb begin
    for (int t = 0; t < MaxTemplates; t++) begin
      regs_cmt_tmpl[t] = '0;
      regs_cmt_tmpl[t].words = WordW'(tmpl_words[t]);
      regs_cmt_tmpl[t].col_base = MechIdxW'(tmpl_base[t]);
    end
    for (int c = 0; c < NumCtx; c++) begin
      regs_cmt_cfg[c] = '0;
      regs_cmt_cfg[c].enable = 1'b1;
      for (int p = 0; p < NumPositions; p++) regs_cmt_cfg[c].pos_map[4*p+:4] = pos_map[c][p];
    end
  end

  // Entries entry to entry+lanes-1 in one write, one entry per lane
  task automatic tbl_write_lanes(tbl_id_e id, int entry, int lanes, bit [3:0][31:0] data,
                                 bit [3:0] bad_parity);
    @(negedge clk);
    regs_all_tbl_valid = 1'b1;
    regs_all_tbl = '0;
    regs_all_tbl.table_id = id;
    for (int j = 0; j < lanes; j++) begin
      int e = entry + j;
      regs_all_tbl.valid[j] = 1'b1;
      regs_all_tbl.lane[j].entry = 16'(e);
      regs_all_tbl.lane[j].word = '0;
      regs_all_tbl.lane[j].last = 1'b1;
      regs_all_tbl.lane[j].data = data[j];
      regs_all_tbl.lane[j].parity = (^data[j]) ^ bad_parity[j];
      unique case (id)
        TblColCmt: begin
          col_tbl[e] = data[j];
          col_par[e] = regs_all_tbl.lane[j].parity;
        end
        TblObs: begin
          obs_tbl[e] = data[j];
          obs_par[e] = regs_all_tbl.lane[j].parity;
        end
        default: begin
          bnd_tbl[e] = data[j];
          bnd_par[e] = regs_all_tbl.lane[j].parity;
        end
      endcase
    end
    @(negedge clk);
    regs_all_tbl_valid = 1'b0;
  endtask

  task automatic tbl_write(tbl_id_e id, int entry, bit [31:0] data, bit bad_parity = 0);
    tbl_write_lanes(id, entry, 1, {96'd0, data}, {3'd0, bad_parity});
  endtask

  task automatic sol_write(int b, int w, bit [127:0] bits);
    @(negedge clk);
    eng_sol_wr_en = 1'b1;
    eng_sol_wr_buf = 2'(b);
    eng_sol_wr_word = WordW'(w);
    eng_sol_wr_bits = bits;
    sol[b][w] = bits;
    @(negedge clk);
    eng_sol_wr_en = 1'b0;
  endtask

  // MODEL
  typedef struct {
    bit [63:0] frame;
    bit [63:0] carry[int];  // key: target offset * 8 + beat
    bit        parity_bad;
    int        bad_reads;
    bit [2:0]  bad_tables;  // column commit, observable, boundary
    int        words;       // committed words
  } expect_t;

  function automatic int position(int j, int n, bit first, bit last);
    int start_kind = (j != 0) ? 0 : (first ? 2 : 1);
    int end_kind = (j != n - 1) ? 0 : (last ? 2 : 1);
    return 3 * start_kind + end_kind + 9 * (j % 2);
  endfunction

  function automatic bit sol_bit(int b, int slot);
    int w = slot / 128;
    if (w >= SlotWords) return 0;
    return sol[b][w][slot%128];
  endfunction

  function automatic expect_t predict(job_t j, int b);
    expect_t e;
    int base = 0;
    bit want_carry = !j.flags.aborted && !j.flags.exp_last;
    e.frame = '0;
    e.parity_bad = 0;
    e.bad_reads = 0;
    e.bad_tables = '0;
    for (int r = 0; r < int'(j.commit); r++) begin
      int t = pos_map[j.ctx][position(r, j.rounds, j.flags.exp_first, j.flags.exp_last)];
      for (int w = 0; w < tmpl_words[t]; w++) begin
        for (int k = 0; k < 128; k++) begin
          if (sol_bit(b, (base + w) * 128 + k)) begin
            int entry = tmpl_base[t] + 128 * w + k;
            bit [31:0] cc;
            int os;
            int oc;
            int bs;
            int bc;
            if (entry >= MechEntries) continue;
            cc = col_tbl[entry];
            if ((^cc) != col_par[entry]) begin
              e.parity_bad = 1;
              e.bad_reads++;
              e.bad_tables[0] = 1;
            end
            os = cc[11:0];
            oc = cc[15:12];
            bs = cc[27:16];
            bc = cc[31:28];
            for (int i = 0; i < oc; i++) begin
              if (os + i >= ObsEntries) continue;
              if ((^obs_tbl[os+i][5:0]) != obs_par[os+i]) begin
                e.parity_bad = 1;
                e.bad_reads++;
                e.bad_tables[1] = 1;
              end
              e.frame[obs_tbl[os+i][5:0]] ^= 1'b1;
            end
            if (want_carry) begin
              for (int i = 0; i < bc; i++) begin
                int delta;
                int det;
                if (bs + i >= BndEntries) continue;
                if ((^bnd_tbl[bs+i][10:0]) != bnd_par[bs+i]) begin
                  e.parity_bad = 1;
                  e.bad_reads++;
                  e.bad_tables[2] = 1;
                end
                delta = bnd_tbl[bs+i][10:9];
                det   = bnd_tbl[bs+i][8:0];
                if (r + delta >= int'(j.commit)) begin
                  int key = (r + delta - int'(j.commit)) * 8 + det / 64;
                  if (!e.carry.exists(key)) e.carry[key] = '0;
                  e.carry[key][det%64] ^= 1'b1;
                end
              end
            end
          end
        end
      end
      base += tmpl_words[t];
    end
    e.words = base;
    return e;
  endfunction

  // SINKS
  int            p_res_ready = 100;
  int            p_carry_ready = 100;
  bit     [63:0] res_beats                            [$];
  bit            res_done = 0;
  carry_t        carry_beats                          [$];
  int            parity_events = 0;
  int            parity_reports = 0;  // summed counts
  int            osd_windows = 0;  // results with a post-processor flag
  int            osd_aborted = 0;  // aborted results whose summary had one
  int            done_pulses = 0;
  int            result_events = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axis_res_tready   <= 1'b0;
      cmt_ing_carry_ready <= 1'b0;
    end else begin
      if (m_axis_res_tvalid && m_axis_res_tready) begin
        res_beats.push_back(m_axis_res_tdata);
        if (m_axis_res_tlast) res_done = 1;
      end
      if (cmt_ing_carry_valid && cmt_ing_carry_ready) carry_beats.push_back(cmt_ing_carry);
      if (cmt_regs_events.parity_error) begin
        parity_events++;
        parity_reports += int'(cmt_regs_parity_count);
      end
      if (cmt_regs_events.result) result_events++;
      if (cmt_sch_done) done_pulses++;
      m_axis_res_tready   <= ($urandom_range(99) < p_res_ready);
      cmt_ing_carry_ready <= ($urandom_range(99) < p_carry_ready);
    end
  end

  // Handshake rules on both outputs.
  bit            res_hold = 0;
  bit     [64:0] res_held;
  bit            carry_hold = 0;
  carry_t        carry_held;
  always @(posedge clk) begin
    if (rst_n) begin
      if (res_hold && !(m_axis_res_tvalid && {m_axis_res_tlast, m_axis_res_tdata} == res_held))
        fail("result beat changed before it was taken");
      if (carry_hold && !(cmt_ing_carry_valid && cmt_ing_carry == carry_held))
        fail("carry beat changed before it was taken");
      res_hold   = m_axis_res_tvalid && !m_axis_res_tready;
      res_held   = {m_axis_res_tlast, m_axis_res_tdata};
      carry_hold = cmt_ing_carry_valid && !cmt_ing_carry_ready;
      carry_held = cmt_ing_carry;
    end else begin
      res_hold   = 0;
      carry_hold = 0;
    end
  end

  // ONE WINDOW
  int windows_run = 0;
  int carry_beats_seen = 0;
  int flips_seen = 0;
  int corr_beats_seen = 0;
  int parity_windows = 0;
  int last_bad_reads = 0;

  task automatic run_window(job_t j, dec_sum_t s, int b, bit corr, bit release_reset = 0);
    expect_t         e;
    res_hdr_t        h;
    int              nbeats;
    int              events_before = parity_events;
    int              reports_before = parity_reports;
    int              done_before = done_pulses;
    bit              want_carry = !j.flags.aborted && !j.flags.exp_last;
    bit       [63:0] got                                                [int];
    e = predict(j, b);
    res_beats.delete();
    carry_beats.delete();
    res_done = 0;

    @(negedge clk);
    if (release_reset) rst_n = 1'b1;
    regs_cmt_corr_out   = corr;
    sch_cmt_start_valid = 1'b1;
    sch_cmt_start_job   = j;
    sch_cmt_start_sum   = s;
    sch_cmt_start_sol   = 2'(b);
    @(posedge clk);
    if (release_reset && !sch_cmt_start_ready)
      fail("start not taken in the first cycle after reset");
    while (!sch_cmt_start_ready) @(posedge clk);
    @(negedge clk);
    sch_cmt_start_valid = 1'b0;
    sch_cmt_start_job   = '0;
    regs_cmt_corr_out   = $urandom_range(1);  // sampled at the start only

    while (!res_done) @(posedge clk);
    wait_cycles(3);

    // carry
    if (!want_carry) begin
      if (carry_beats.size() != 0)
        fail($sformatf("seq %0d: carry sent for a window without one", j.win_seq));
    end else begin
      if (carry_beats.size() == 0 || !carry_beats[$].done)
        fail($sformatf("seq %0d: carry does not end with a done beat", j.win_seq));
      foreach (carry_beats[i]) begin
        carry_t cb = carry_beats[i];
        if (cb.ctx != j.ctx || cb.exp_tag != j.exp_tag)
          fail($sformatf("seq %0d: carry beat for ctx %0d tag %0d", j.win_seq, cb.ctx, cb.exp_tag));
        if (cb.done && i != carry_beats.size() - 1)
          fail($sformatf("seq %0d: done before the last carry beat", j.win_seq));
        if (!cb.only_done) begin
          logic [RoundW-1:0] diff = cb.round - j.first_round - RoundW'(j.commit);  // modulo 2^16
          int off = int'(diff);
          int key = off * 8 + int'(cb.beat);
          if (off < 0 || off > 2) begin
            fail($sformatf("seq %0d: carry for round %0d", j.win_seq, cb.round));
            continue;
          end
          if (!got.exists(key)) got[key] = '0;
          got[key] ^= cb.bits;
          carry_beats_seen++;
        end
      end
      for (int key = 0; key < 24; key++) begin
        bit [63:0] want = e.carry.exists(key) ? e.carry[key] : '0;
        bit [63:0] have = got.exists(key) ? got[key] : '0;
        if (want != have)
          fail($sformatf(
               "seq %0d: carry round +%0d beat %0d is %h, expected %h",
               j.win_seq,
               key / 8,
               key % 8,
               have,
               want
               ));
      end
    end

    // result packet
    nbeats = 2 + ((corr && !j.flags.aborted) ? 2 * e.words : 0);
    if (res_beats.size() != nbeats) begin
      fail($sformatf("seq %0d: %0d result beats, expected %0d", j.win_seq, res_beats.size(), nbeats
           ));
    end else begin
      res_hdr_t want = '0;
      h = res_hdr_t'(res_beats[0]);
      want.ctx = j.ctx;
      want.truncated = j.flags.truncated;
      want.aborted = j.flags.aborted;
      want.exp_last = j.flags.exp_last;
      want.commit = j.commit;
      want.first_round = j.first_round;
      want.win_seq = j.win_seq;
      if (!j.flags.aborted) begin
        want.converged = s.converged;
        want.osd = s.osd;
        want.osd_overflow = s.osd_overflow;
        want.osd_failed = s.osd_failed;
        want.graph_error = s.graph_error;
        want.parity_error = s.parity_error || e.parity_bad;
        want.iterations = s.iterations;
        want.legs = s.legs;
      end
      if (h != want) fail($sformatf("seq %0d: header %h, expected %h", j.win_seq, h, want));
      if (!j.flags.aborted && (s.osd || s.osd_overflow || s.osd_failed)) osd_windows++;
      if (j.flags.aborted && (s.osd || s.osd_overflow || s.osd_failed)) osd_aborted++;
      if (res_beats[1] != (j.flags.aborted ? 64'd0 : e.frame))
        fail($sformatf(
             "seq %0d: flips %h, expected %h",
             j.win_seq,
             res_beats[1],
             j.flags.aborted ? 64'd0 : e.frame
             ));
      if (res_beats[1] != 0) flips_seen++;
      for (int k = 0; k < nbeats - 2; k++) begin
        bit [63:0] want_bits;
        for (int i = 0; i < 64; i++) want_bits[i] = sol_bit(b, 64 * k + i);
        if (res_beats[k+2] != want_bits)
          fail($sformatf(
               "seq %0d: correction beat %0d is %h, expected %h",
               j.win_seq,
               k,
               res_beats[k+2],
               want_bits
               ));
        corr_beats_seen++;
      end
    end
    if (done_pulses != done_before + 1)
      fail($sformatf("seq %0d: done pulses %0d", j.win_seq, done_pulses - done_before));
    if (e.parity_bad) begin
      parity_windows++;
      if (parity_events == events_before) fail($sformatf("seq %0d: no parity event", j.win_seq));
    end else if (parity_events != events_before) begin
      fail($sformatf("seq %0d: parity event without a bad word", j.win_seq));
    end
    // one report for each table read with a bad word, however many reads
    if (parity_reports - reports_before != $countones(e.bad_tables))
      fail($sformatf(
           "seq %0d: %0d parity reports for tables %b (%0d bad reads)",
           j.win_seq,
           parity_reports - reports_before,
           e.bad_tables,
           e.bad_reads
           ));
    last_bad_reads = e.bad_reads;
    windows_run++;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // STIMULUS HELPERS
  function automatic job_t make_job(int n, int c, bit first, bit last, bit aborted);
    job_t j = '0;
    j.ctx = 3'($urandom_range(NumCtx - 1));
    j.exp_tag = 4'($urandom_range(15));
    j.win_seq = 16'($urandom());
    j.first_round = 16'($urandom_range(65535));
    j.rounds = RoundCntW'(n);
    j.commit = RoundCntW'(c);
    j.flags.exp_first = first;
    j.flags.exp_last = last;
    j.flags.truncated = last && $urandom_range(1);
    j.flags.aborted = aborted;
    j.ring_base = 7'($urandom());
    j.bpr = 4'($urandom_range(8, 1));
    j.deadline = $urandom();
    return j;
  endfunction

  function automatic dec_sum_t make_sum();
    dec_sum_t s = '0;
    s.converged = 1'($urandom_range(1));
    // post-processor outcome: none, solved (converged), past a limit or no solution
    case ($urandom_range(5))
      0: begin
        s.osd = 1'b1;
        s.converged = 1'b1;
      end
      1: begin
        s.osd_overflow = 1'b1;
        s.converged = 1'b0;
      end
      2: begin
        s.osd_failed = 1'b1;
        s.converged = 1'b0;
      end
      default: ;
    endcase
    s.graph_error = ($urandom_range(9) == 0);
    s.parity_error = ($urandom_range(9) == 0);
    s.iterations = 8'($urandom());
    s.legs = 3'($urandom_range(5));
    s.weight = 24'($urandom());
    return s;
  endfunction

  // Random sparse decisions over the whole buffer, committed rounds or not.
  task automatic fill_solution(int b, int density);
    for (int w = 0; w < SlotWords; w++) begin
      bit [127:0] bits = '0;
      for (int k = 0; k < 128; k++) if ($urandom_range(999) < density) bits[k] = 1'b1;
      sol_write(b, w, bits);
    end
  endtask

  // One to max_lanes entries per write, so the writes start in every bank
  task automatic load_tables(int bad_per_mille, int max_lanes);
    int lanes;
    bit [3:0][31:0] data;
    bit [3:0] bad;
    // every column entry of the templates' pools gets short random lists
    for (int e = 0; e < MechEntries; e += lanes) begin
      lanes = $urandom_range(max_lanes, 1);
      if (lanes > MechEntries - e) lanes = MechEntries - e;
      for (int j = 0; j < 4; j++) begin
        bit [31:0] cc = '0;
        cc[11:0]  = 12'($urandom_range(ObsEntries - 16));
        cc[15:12] = 4'($urandom_range(3));
        cc[27:16] = 12'($urandom_range(BndEntries - 16));
        cc[31:28] = 4'($urandom_range(4));
        if ($urandom_range(19) == 0) cc[15:12] = 4'd15;
        data[j] = cc;
        bad[j]  = $urandom_range(999) < bad_per_mille;
      end
      tbl_write_lanes(TblColCmt, e, lanes, data, bad);
    end
    for (int e = 0; e < ObsEntries; e += lanes) begin
      lanes = $urandom_range(max_lanes, 1);
      if (lanes > ObsEntries - e) lanes = ObsEntries - e;
      for (int j = 0; j < 4; j++) begin
        data[j] = 32'($urandom_range(63));
        bad[j]  = $urandom_range(999) < bad_per_mille;
      end
      tbl_write_lanes(TblObs, e, lanes, data, bad);
    end
    for (int e = 0; e < BndEntries; e += lanes) begin
      lanes = $urandom_range(max_lanes, 1);
      if (lanes > BndEntries - e) lanes = BndEntries - e;
      for (int j = 0; j < 4; j++) begin
        bit [31:0] be = '0;
        be[8:0]  = 9'($urandom_range(511));
        be[10:9] = 2'($urandom_range(3, 1));
        data[j] = be;
        bad[j]  = $urandom_range(999) < bad_per_mille;
      end
      tbl_write_lanes(TblBnd, e, lanes, data, bad);
    end
  endtask

  // PARITY REPORTS AND THEIR CYCLE
  typedef struct {
    longint  offset;  // cycles from the start handshake
    tbl_id_e table_id;
    int      entry;
    int      count;
  } report_t;

  report_t parity_log[$];
  longint  start_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sch_cmt_start_valid && sch_cmt_start_ready) start_seen = total_cycles;
      if (cmt_regs_events.parity_error) begin
        parity_log.push_back('{
            offset: total_cycles - start_seen,
            table_id: cmt_regs_events.parity_table,
            entry: int'(cmt_regs_events.parity_entry),
            count: int'(cmt_regs_parity_count)
        });
      end
    end
  end

  // ORDER OF FIRST ERRORS MET IN ONE CYCLE
  typedef struct {
    tbl_id_e table_id;
    int      entry;
  } bad_word_t;

  bad_word_t order_words[$];
  longint    order_offset[$];  // report cycle of each word stored alone, -1 for none
  job_t      order_job;
  dec_sum_t  order_sum;

  task automatic mark_word(bad_word_t word, bit bad);
    unique case (word.table_id)
      TblColCmt: tbl_write(TblColCmt, word.entry, col_tbl[word.entry], bad);
      TblObs: tbl_write(TblObs, word.entry, obs_tbl[word.entry], bad);
      default: tbl_write(TblBnd, word.entry, bnd_tbl[word.entry], bad);
    endcase
  endtask

  // In every cycle where some of the words report alone, the words stored together must give one
  // report that counts them all and names the lowest table.
  task automatic run_meeting(int picks[$], string what);
    longint offsets[$];
    foreach (picks[i]) mark_word(order_words[picks[i]], 1);
    parity_log.delete();
    run_window(order_job, order_sum, 2, 1'b0);
    foreach (picks[i]) mark_word(order_words[picks[i]], 0);
    foreach (picks[i]) begin
      if (!(order_offset[picks[i]] inside {offsets})) offsets.push_back(order_offset[picks[i]]);
    end
    if (parity_log.size() != offsets.size())
      fail($sformatf("%s: %0d reports, expected %0d", what, parity_log.size(), offsets.size()));
    foreach (offsets[k]) begin
      int first = -1;
      int count = 0;
      int found = 0;
      foreach (picks[i]) begin
        if (order_offset[picks[i]] != offsets[k]) continue;
        count++;
        if (first < 0 || order_words[picks[i]].table_id < order_words[first].table_id)
          first = picks[i];
      end
      foreach (parity_log[r]) begin
        if (parity_log[r].offset != offsets[k]) continue;
        found++;
        if (parity_log[r].table_id != order_words[first].table_id ||
            parity_log[r].entry != order_words[first].entry || parity_log[r].count != count)
          fail($sformatf(
               "%s: table %0d entry %0d count %0d reported, expected table %0d entry %0d count %0d",
               what,
               parity_log[r].table_id,
               parity_log[r].entry,
               parity_log[r].count,
               order_words[first].table_id,
               order_words[first].entry,
               count
               ));
      end
      if (found != 1) fail($sformatf("%s: %0d reports at cycle %0d", what, found, offsets[k]));
    end
  endtask

  // Eight set decisions in word 0 of one committed round, each column with three observables and
  // three boundary entries of its own, so the column lookups run ahead of the list walk. Each
  // word alone gives its report cycle, and words of different tables that report in the same
  // cycle are then stored together.
  task automatic test_report_order();
    int meets[3][3];
    longint met_offset[3][3];
    int best_tables = 0;
    longint best_offset = -1;
    int picks[$];
    bit [127:0] bits = '0;
    p_res_ready   = 100;
    p_carry_ready = 100;
    tmpl_words[0] = 1;
    tmpl_base[0]  = 0;
    for (int c = 0; c < NumCtx; c++) for (int p = 0; p < NumPositions; p++) pos_map[c][p] = '0;
    for (int k = 0; k < 8; k++) begin
      int slot = 3 * k + 1;
      bits[slot] = 1'b1;
      tbl_write(TblColCmt, slot, {4'd3, 12'(16 * k), 4'd3, 12'(16 * k)});
      for (int i = 0; i < 3; i++) begin
        tbl_write(TblObs, 16 * k + i, 32'((3 * k + i) % 64));
        tbl_write(TblBnd, 16 * k + i, {21'd0, 2'd1, 9'(8 * k + i)});
      end
    end
    for (int w = 0; w < SlotWords; w++) sol_write(2, w, (w == 0) ? bits : '0);
    order_job = make_job(2, 1, 1'b0, 1'b0, 1'b0);
    order_sum = make_sum();

    // Candidates
    order_words.delete();
    for (int k = 0; k < 8; k++) begin
      order_words.push_back('{TblColCmt, 3 * k + 1});
      for (int i = 0; i < 3; i++) begin
        order_words.push_back('{TblObs, 16 * k + i});
        order_words.push_back('{TblBnd, 16 * k + i});
      end
    end

    // Each word alone
    order_offset.delete();
    foreach (order_words[i]) begin
      mark_word(order_words[i], 1);
      parity_log.delete();
      run_window(order_job, order_sum, 2, 1'b0);
      mark_word(order_words[i], 0);
      if (parity_log.size() != 1 || parity_log[0].table_id != order_words[i].table_id ||
          parity_log[0].entry != order_words[i].entry || parity_log[0].count != 1) begin
        fail($sformatf("table %0d entry %0d alone: %0d reports", order_words[i].table_id,
                       order_words[i].entry, parity_log.size()));
        order_offset.push_back(-1);
      end else begin
        order_offset.push_back(parity_log[0].offset);
      end
    end

    // Every pair of tables, twice where two cycles allow
    meets = '{default: 0};
    foreach (order_words[a]) begin
      foreach (order_words[b]) begin
        int ra = int'(order_words[a].table_id) - int'(TblColCmt);
        int rb = int'(order_words[b].table_id) - int'(TblColCmt);
        if (ra >= rb || order_offset[a] < 0 || order_offset[a] != order_offset[b]) continue;
        if (meets[ra][rb] >= 2) continue;
        if (meets[ra][rb] == 1 && order_offset[a] == met_offset[ra][rb]) continue;
        met_offset[ra][rb] = order_offset[a];
        meets[ra][rb]++;
        picks = {a, b};
        run_meeting(picks, $sformatf("tables %0d and %0d", order_words[a].table_id,
                                     order_words[b].table_id));
      end
    end
    for (int ra = 0; ra < 3; ra++) begin
      for (int rb = ra + 1; rb < 3; rb++) begin
        $display("report order: tables %0d and %0d met in %0d cycles", ra + 3, rb + 3,
                 meets[ra][rb]);
        if (meets[ra][rb] == 0)
          fail($sformatf("tables %0d and %0d never reported in one cycle", ra + 3, rb + 3));
      end
    end

    // All three tables in one cycle
    foreach (order_words[a]) begin
      bit [2:0] tables = '0;
      if (order_offset[a] < 0) continue;
      foreach (order_words[b]) begin
        if (order_offset[b] == order_offset[a])
          tables[int'(order_words[b].table_id)-int'(TblColCmt)] = 1'b1;
      end
      if ($countones(tables) > best_tables) begin
        best_tables = $countones(tables);
        best_offset = order_offset[a];
      end
    end
    if (best_tables < 3) fail("the three tables never reported in one cycle");
    begin
      bit [2:0] taken = '0;
      picks.delete();
      foreach (order_words[a]) begin
        int r = int'(order_words[a].table_id) - int'(TblColCmt);
        if (order_offset[a] != best_offset || taken[r]) continue;
        taken[r] = 1'b1;
        picks.push_back(a);
      end
      run_meeting(picks, $sformatf("%0d tables", best_tables));
    end
    $display("%0t: report order windows done (%0d), three tables met at cycle %0d", $time,
             windows_run, best_offset);
  endtask

  // TEST SEQUENCE
  initial begin
    int seed;
    seed = 7;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    sch_cmt_start_valid = 1'b0;
    sch_cmt_start_job = '0;
    sch_cmt_start_sum = '0;
    sch_cmt_start_sol = '0;
    regs_cmt_corr_out = 1'b0;
    regs_all_tbl_valid = 1'b0;
    regs_all_tbl = '0;
    eng_sol_wr_en = 1'b0;
    eng_sol_wr_buf = '0;
    eng_sol_wr_word = '0;
    eng_sol_wr_bits = '0;
    for (int t = 0; t < MaxTemplates; t++) begin
      tmpl_words[t] = 0;
      tmpl_base[t]  = 0;
    end
    for (int c = 0; c < NumCtx; c++) for (int p = 0; p < NumPositions; p++) pos_map[c][p] = '0;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    // ----------------------------------------------------------------------
    // a tiny hand-made template: one word, known lists
    tmpl_words[0] = 1;
    tmpl_base[0]  = 0;
    for (int c = 0; c < NumCtx; c++) for (int p = 0; p < NumPositions; p++) pos_map[c][p] = '0;
    // slot 3: observables 5 and 9, boundary (delta 1, det 7) and (delta 2, det 70)
    tbl_write(TblColCmt, 3, {4'd2, 12'd100, 4'd2, 12'd10});
    tbl_write(TblObs, 10, 32'd5);
    tbl_write(TblObs, 11, 32'd9);
    tbl_write(TblBnd, 100, {21'd0, 2'd1, 9'd7});
    tbl_write(TblBnd, 101, {21'd0, 2'd2, 9'd70});
    // slot 130 (word 1 of a two-word template): observable 5 again, boundary (delta 3, det 0)
    tmpl_words[1] = 2;
    tmpl_base[1]  = 0;
    tbl_write(TblColCmt, 130, {4'd1, 12'd102, 4'd1, 12'd12});
    tbl_write(TblObs, 12, 32'd5);
    tbl_write(TblBnd, 102, {21'd0, 2'd3, 9'd0});
    for (int w = 0; w < SlotWords; w++) sol_write(0, w, '0);
    // decisions: slot 3 of round 0, slot 3 of round 1 (committed), slot 3 of round 2 (not)
    sol_write(0, 0, 128'd1 << 3);
    sol_write(0, 1, 128'd1 << 3);
    sol_write(0, 2, 128'd1 << 3);
    begin
      job_t j = make_job(3, 2, 1'b1, 1'b0, 1'b0);
      dec_sum_t s = make_sum();
      run_window(j, s, 0, 1'b1);
      // C = W: round 1's boundary toggles reach past the window
      j = make_job(2, 2, 1'b0, 1'b0, 1'b0);
      run_window(j, s, 0, 1'b1);
      // last window: flips only, no carry
      j = make_job(3, 3, 1'b0, 1'b1, 1'b0);
      run_window(j, s, 0, 1'b0);
      // aborted window
      j = make_job(3, 2, 1'b0, 1'b0, 1'b1);
      run_window(j, s, 0, 1'b1);
      // odd rounds on the two-word template: slot 130 of round 1 sits in word 2
      for (int p = 9; p < NumPositions; p++) for (int c = 0; c < NumCtx; c++) pos_map[c][p] = 4'd1;
      sol_write(0, 2, 128'd1 << 2);
      j = make_job(3, 2, 1'b1, 1'b0, 1'b0);
      run_window(j, s, 0, 1'b1);

      // bad words of slot 3's column entry and first observable, read in both
      // committed rounds of each of two windows: two reports in each window
      for (int c = 0; c < NumCtx; c++) for (int p = 0; p < NumPositions; p++) pos_map[c][p] = '0;
      sol_write(0, 2, '0);
      tbl_write(TblColCmt, 3, {4'd2, 12'd100, 4'd2, 12'd10}, 1'b1);
      tbl_write(TblObs, 10, 32'd5, 1'b1);
      for (int k = 0; k < 2; k++) begin
        int reports_before;
        reports_before = parity_reports;
        j = make_job(3, 2, 1'b0, 1'b0, 1'b0);
        run_window(j, s, 0, 1'b0);
        if (parity_reports - reports_before != 2 || last_bad_reads != 4)
          fail($sformatf(
               "window %0d with repeated bad reads: %0d reports, %0d bad reads",
               k,
               parity_reports - reports_before,
               last_bad_reads
               ));
      end
      tbl_write(TblColCmt, 3, {4'd2, 12'd100, 4'd2, 12'd10});
      tbl_write(TblObs, 10, 32'd5);
    end
    $display("%0t: directed windows done (%0d)", $time, windows_run);

    // ----------------------------------------------------------------------
    // random templates, lists, decisions and backpressure
    for (int t = 0; t < MaxTemplates; t++) begin
      tmpl_words[t] = $urandom_range(3);
      tmpl_base[t]  = 128 * $urandom_range(7);  // pools overlap, which the format allows
    end
    tmpl_base[15]  = MechEntries - 128;  // entries past the table
    tmpl_words[15] = 3;
    tmpl_base[14]  = 256;
    tmpl_words[14] = 3;
    load_tables(0, 4);
    for (int iter = 0; iter < 120; iter++) begin
      int   n = $urandom_range(12, 1);
      int   c = $urandom_range(n, 1);
      bit   last = ($urandom_range(3) == 0);
      int   b = $urandom_range(3);
      job_t j;
      if (last) c = n;
      for (int ctx = 0; ctx < NumCtx; ctx++)
      for (int p = 0; p < NumPositions; p++) pos_map[ctx][p] = 4'($urandom_range(15));
      if (iter % 10 == 9) begin
        // blocks beyond the build: those words count as zero
        for (int ctx = 0; ctx < NumCtx; ctx++)
        for (int p = 0; p < NumPositions; p++) pos_map[ctx][p] = 4'd14;
        n = 12;
        c = last ? 12 : 10;
      end
      p_res_ready   = (iter % 3 == 0) ? 100 : $urandom_range(90, 20);
      p_carry_ready = (iter % 4 == 0) ? 100 : $urandom_range(90, 20);
      fill_solution(b, (iter % 10 == 9) ? 80 : ((iter % 5 == 0) ? 0 : $urandom_range(40, 2)));
      j = make_job(n, c, $urandom_range(1), last, $urandom_range(9) == 0);
      run_window(j, make_sum(), b, $urandom_range(1));
    end
    $display("%0t: random windows done (%0d)", $time, windows_run);

    // ----------------------------------------------------------------------
    // parity errors in all three tables, and writes of up to four entries
    load_tables(30, 4);
    for (int iter = 0; iter < 40; iter++) begin
      int n = $urandom_range(8, 1);
      int c = $urandom_range(n, 1);
      int b = $urandom_range(3);
      fill_solution(b, 30);
      run_window(make_job(n, c, 1'b0, 1'b0, 1'b0), make_sum(), b, 1'b1);
    end
    $display("%0t: parity windows done (%0d, %0d with bad words)", $time, windows_run,
             parity_windows);

    // ----------------------------------------------------------------------
    // reset while a result is held by backpressure, then a start in the first cycle
    begin
      int b = 1;
      fill_solution(b, 20);
      p_res_ready = 0;
      @(negedge clk);
      sch_cmt_start_valid = 1'b1;
      sch_cmt_start_job   = make_job(4, 3, 1'b0, 1'b0, 1'b0);
      sch_cmt_start_sum   = make_sum();
      sch_cmt_start_sol   = 2'(b);
      do @(posedge clk); while (!sch_cmt_start_ready);
      @(negedge clk);
      sch_cmt_start_valid = 1'b0;
      while (!m_axis_res_tvalid) @(posedge clk);
      wait_cycles(5);
      @(negedge clk);
      rst_n = 1'b0;
      @(posedge clk);
      #1;
      if (m_axis_res_tvalid || cmt_ing_carry_valid || sch_cmt_start_ready)
        fail("outputs not quiet in reset");
      wait_cycles(3);
      p_res_ready = 100;
      // the solution store and the tables are written while the unit is in reset
      load_tables(0, 1);
      fill_solution(b, 20);
      run_window(make_job(4, 3, 1'b0, 1'b0, 1'b0), make_sum(), b, 1'b1, 1'b1);
    end
    test_report_order();

    $display(
        "windows %0d, carry beats %0d, non-zero flips %0d, correction beats %0d, parity events %0d",
        windows_run, carry_beats_seen, flips_seen, corr_beats_seen, parity_events);
    if (carry_beats_seen == 0 || flips_seen == 0 || corr_beats_seen == 0 || parity_windows == 0 ||
        osd_windows == 0 || osd_aborted == 0)
      fail("a result part was never exercised");
    if (errors != 0) $fatal(1, "FAIL tb_commit: %0d errors", errors);
    $display("PASS tb_commit");
    $finish;
  end

endmodule
