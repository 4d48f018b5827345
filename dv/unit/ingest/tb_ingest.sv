// Unit test of the syndrome ingest against the reference model in tb_ingest_pkg.
module tb_ingest;
  import lbv_pkg::*;
  import tb_ingest_pkg::*;

  localparam int NumCtx = 4;
  localparam longint Watchdog = 400000;

  // CLOCK, RESET AND CYCLE COUNT
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   rst_req = 1'b0;  // reset asserts at once and releases on the next rising edge
  longint cycle = 0;  // same count as the block's deadline clock
  longint total_cycles = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (total_cycles > Watchdog) begin
      $error("watchdog: test did not finish");
      $fatal(1, "FAIL tb_ingest");
    end
  end

  always @(posedge clk) begin
    if (rst_req) rst_n <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // DUT
  logic                                  s_axis_syn_tvalid;
  logic                                  s_axis_syn_tready;
  logic        [         63:0]           s_axis_syn_tdata;
  logic                                  s_axis_syn_tlast;
  ctx_cfg_t    [   NumCtx-1:0]           regs_ing_cfg;
  logic        [   NumCtx-1:0]           regs_ing_abort;
  logic                                  regs_ing_abort_next;
  logic                                  ing_sch_job_valid;
  logic                                  ing_sch_job_ready;
  job_t                                  ing_sch_job;
  logic        [   NumCtx-1:0]           ing_sch_carry_wait;
  logic        [   NumCtx-1:0][SeqW-1:0] ing_sch_carry_seq;
  logic                                  eng_ing_rd_valid;
  logic                                  eng_ing_rd_ready;
  logic        [     CtxW-1:0]           eng_ing_rd_ctx;
  logic        [RingAddrW-1:0]           eng_ing_rd_addr;
  logic                                  ing_eng_rd_valid;
  logic        [         63:0]           ing_eng_rd_data;
  logic                                  sch_ing_free_valid;
  ring_free_t                            sch_ing_free;
  logic                                  cmt_ing_carry_valid;
  logic                                  cmt_ing_carry_ready;
  carry_t                                cmt_ing_carry;
  ctx_status_t [   NumCtx-1:0]           ing_regs_status;
  logic                                  ing_regs_bad_packet;
  logic        [   NumCtx-1:0]           regs_ing_tbl_bank;
  logic                                  ing_regs_form_valid;
  logic                                  ing_regs_form_bank;

  lbv_ingest #(
      .NumCtx(NumCtx)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_syn_tvalid  (s_axis_syn_tvalid),
      .s_axis_syn_tready  (s_axis_syn_tready),
      .s_axis_syn_tdata   (s_axis_syn_tdata),
      .s_axis_syn_tlast   (s_axis_syn_tlast),
      .regs_ing_cfg       (regs_ing_cfg),
      .regs_ing_abort     (regs_ing_abort),
      .regs_ing_abort_next(regs_ing_abort_next),
      .regs_ing_tbl_bank  (regs_ing_tbl_bank),
      .ing_sch_job_valid  (ing_sch_job_valid),
      .ing_sch_job_ready  (ing_sch_job_ready),
      .ing_sch_job        (ing_sch_job),
      .ing_sch_carry_wait (ing_sch_carry_wait),
      .ing_sch_carry_seq  (ing_sch_carry_seq),
      .eng_ing_rd_valid   (eng_ing_rd_valid),
      .eng_ing_rd_ready   (eng_ing_rd_ready),
      .eng_ing_rd_ctx     (eng_ing_rd_ctx),
      .eng_ing_rd_addr    (eng_ing_rd_addr),
      .ing_eng_rd_valid   (ing_eng_rd_valid),
      .ing_eng_rd_data    (ing_eng_rd_data),
      .sch_ing_free_valid (sch_ing_free_valid),
      .sch_ing_free       (sch_ing_free),
      .cmt_ing_carry_valid(cmt_ing_carry_valid),
      .cmt_ing_carry_ready(cmt_ing_carry_ready),
      .cmt_ing_carry      (cmt_ing_carry),
      .ing_regs_status    (ing_regs_status),
      .ing_regs_bad_packet(ing_regs_bad_packet),
      .ing_regs_form_valid(ing_regs_form_valid),
      .ing_regs_form_bank (ing_regs_form_bank)
  );

  IngestModel model = new(NumCtx);
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endfunction

  // CONFIGURATION
  ctx_cfg_t cfg_reg[NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) regs_ing_cfg[c] = cfg_reg[c];
  end

  // STREAM DRIVER
  PacketQueue pkts = new();  // beats to send
  int         p_valid = 100;  // percent of cycles with a beat offered
  int         beats_accepted = 0;

  bit         first_accept_pending = 1'b0;

  always @(posedge clk) begin
    if (!rst_req) begin
      s_axis_syn_tvalid <= 1'b0;
    end else begin
      bit hold;
      bit fire;
      fire = s_axis_syn_tvalid && s_axis_syn_tready;
      hold = s_axis_syn_tvalid && !s_axis_syn_tready;
      if (fire) begin
        if (first_accept_pending && cycle != 0)
          fail($sformatf("first beat after reset taken %0d cycles late", cycle));
        first_accept_pending = 1'b0;
        model.beat(s_axis_syn_tdata, s_axis_syn_tlast, cycle);
        void'(pkts.q.pop_front());
        beats_accepted++;
      end
      if (!hold) begin
        if (pkts.q.size() > 0 && ($urandom_range(99) < p_valid)) begin
          s_axis_syn_tvalid <= 1'b1;
          s_axis_syn_tdata  <= pkts.q[0][63:0];
          s_axis_syn_tlast  <= pkts.q[0][64];
        end else begin
          s_axis_syn_tvalid <= 1'b0;
        end
      end
    end
  end

  // PACKET BUILDERS

  function automatic void push_round(int c, int round, bit first, bit fin, int kind = 0,
                                     int bpr = -1);
    pkts.round(c, (bpr >= 0) ? bpr : model.cfg[(c<NumCtx)?c : 0].bpr(), round, first, fin, kind);
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_stream();
    while (pkts.q.size() != 0 || s_axis_syn_tvalid) @(posedge clk);
  endtask

  // MOCK SCHEDULER AND COMMIT
  // Jobs are checked against the model when they arrive, their detectors are
  // read back through the ring port, the ring is freed and a random carry is
  // returned for every window that does not end its experiment. A job formed
  // ahead of the carry before it is read only once the ingest no longer
  // reports it waiting.
  typedef struct {
    job_t      job;
    WinModel   w;
    bit        sch_aborted;  // aborted in the scheduler: no load and no carry
    bit [63:0] exp_beat[$];
    bit [63:0] exp_mask[$];
  } pend_job_t;

  pend_job_t  pend_q                                                [     $];
  int         p_job_ready = 100;
  int         p_rd = 100;
  int         carry_delay_max = 0;
  bit         carry_enable = 1'b1;
  bit         hold_free                                             [NumCtx];
  ring_free_t held_free_q                                           [     $];
  int         jobs_seen = 0;
  int         jobs_aborted = 0;
  int         carries_sent = 0;
  int         loads_checked = 0;
  int         loads_held = 0;  // cycles a load waited for its carry

  typedef enum {
    MkIdle,
    MkLoad,
    MkFree,
    MkCarryWait,
    MkCarry
  } mock_state_e;
  mock_state_e mk_state = MkIdle;
  pend_job_t mk_job;
  int mk_rd_issued;
  int mk_rd_done;
  bit [63:0] mk_rd_data[$];
  carry_t mk_carry_q[$];
  carry_t stale_q[$];
  int mk_delay;
  bit mk_stale = 1'b0;  // sending carries of ended experiments
  int carry_owed[NumCtx];  // windows sent whose carry has not ended

  // BANK SELECTION, FORMATION EVENTS AND TAKES
  // The selection changes at random every cycle. Each formation pulse is kept with the
  // selection and the sequence numbers of its cycle, and given to the context whose sequence
  // number moves in the next cycle. A context's jobs leave in the order of its formations.
  // Each take of the job builder is kept with the budgets of its cycle and matched to the next
  // job that leaves the ingest, because the builder takes one window at a time.
  typedef struct {
    longint cycle;
    bit bank;
    logic [NumCtx-1:0] selection;
    logic [NumCtx-1:0][SeqW-1:0] seq_at;
    logic [NumCtx-1:0][SeqW-1:0] seq_after;
  } form_t;

  typedef struct {
    longint cycle;
    logic [NumCtx-1:0][DeadlineW-1:0] budget;
  } take_t;

  form_t form_ctx_q[NumCtx][$];
  form_t form_pend;
  bit form_after = 1'b0;
  int forms_seen = 0;
  take_t take_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (form_ctx_q[c]) form_ctx_q[c].delete();
      take_q.delete();
      form_after = 1'b0;
    end else begin
      // A carry is owed from the formation until the job shows it needs none, or its carry ends.
      if (form_after) begin
        int moved;
        moved = 0;
        for (int c = 0; c < NumCtx; c++) begin
          form_pend.seq_after[c] = ing_regs_status[c].win_seq;
          if (form_pend.seq_after[c] != form_pend.seq_at[c]) begin
            moved++;
            carry_owed[c]++;
            form_ctx_q[c].push_back(form_pend);
          end
        end
        if (moved != 1)
          fail($sformatf(
               "formation event moved %0d sequence numbers (%p to %p)",
               moved,
               form_pend.seq_at,
               form_pend.seq_after
               ));
        form_after = 1'b0;
      end
      if (ing_regs_form_valid) begin
        form_pend.cycle = cycle;
        form_pend.bank = ing_regs_form_bank;
        form_pend.selection = regs_ing_tbl_bank;
        for (int c = 0; c < NumCtx; c++) form_pend.seq_at[c] = ing_regs_status[c].win_seq;
        form_after = 1'b1;
        forms_seen++;
      end
      if (dut.u_issue.state_q == 3'd1) begin
        take_t t;
        t.cycle = cycle;
        for (int c = 0; c < NumCtx; c++) t.budget[c] = regs_ing_cfg[c].budget;
        take_q.push_back(t);
      end
    end
    regs_ing_tbl_bank <= NumCtx'($urandom);
  end

  function automatic void check_form(job_t j, output take_t t, output bit found);
    int c = int'(j.ctx);
    form_t f;
    found = 1'b0;
    if (take_q.size() == 0) begin
      fail($sformatf("job ctx %0d seq %0d without a take", c, j.win_seq));
      return;
    end
    t = take_q.pop_front();
    found = 1'b1;
    if (c >= NumCtx || form_ctx_q[c].size() == 0) begin
      fail($sformatf("job ctx %0d seq %0d without a formation event", c, j.win_seq));
      return;
    end
    f = form_ctx_q[c].pop_front();
    if (f.bank != f.selection[c] || j.tbl_bank != f.selection[c])
      fail($sformatf(
           "job ctx %0d seq %0d: bank %0d, event bank %0d, selected %0d at its formation",
           c,
           j.win_seq,
           j.tbl_bank,
           f.bank,
           f.selection[c]
           ));
    if (f.seq_at[c] != j.win_seq || f.seq_after[c] != SeqW'(j.win_seq + 1'b1))
      fail($sformatf(
           "job ctx %0d seq %0d: formation event with sequence %0d then %0d",
           c,
           j.win_seq,
           f.seq_at[c],
           f.seq_after[c]
           ));
  endfunction

  // DEADLINES
  // A deadline counts from the cycle of the tlast of the window's last round, with the budget
  // its context had at the take. A window taken after the abort pulse that closed its
  // experiment leaves flagged aborted and counts from the take.
  longint abort_cycle[NumCtx];
  int deadlines_tlast = 0;
  int deadlines_take = 0;
  int budgets_moved = 0;  // budget written between the last tlast and the take
  longint late_most = 0;  // cycles from the last tlast to the take

  always @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (!rst_n) abort_cycle[c] = -1;
      else if (regs_ing_abort[c]) abort_cycle[c] = cycle;
    end
  end

  function automatic void check_deadline(job_t j, WinModel w, take_t t);
    int c = int'(j.ctx);
    int last = w.start + w.rounds - 1;
    longint tlast = w.e.arrive[last];
    logic [DeadlineW-1:0] due_tlast = DeadlineW'(tlast + longint'(t.budget[c]));
    logic [DeadlineW-1:0] due_take = DeadlineW'(t.cycle + longint'(t.budget[c]));
    if (j.flags.aborted && (w.abort_at >= 0) && (t.cycle > w.abort_at)) begin
      deadlines_take++;
      if (j.deadline != due_take)
        fail($sformatf(
             "job ctx %0d seq %0d: deadline %0d, expected %0d from its take at %0d after the abort at %0d",
             c,
             j.win_seq,
             j.deadline,
             due_take,
             t.cycle,
             w.abort_at
             ));
      return;
    end
    deadlines_tlast++;
    if (!j.flags.aborted && (t.cycle - tlast > late_most)) late_most = t.cycle - tlast;
    if (t.budget[c] != DeadlineW'(w.e.arrive_budget[last])) budgets_moved++;
    if (j.deadline != due_tlast)
      fail($sformatf(
           "job ctx %0d seq %0d: deadline %0d, expected %0d from the tlast of round %0d at %0d (taken at %0d)",
           c,
           j.win_seq,
           j.deadline,
           due_tlast,
           last,
           tlast,
           t.cycle
           ));
  endfunction

  function automatic void check_job(job_t j, output pend_job_t p);
    int c = int'(j.ctx);
    WinModel w;
    take_t t;
    bit formed;
    p.job = j;
    p.sch_aborted = 1'b0;
    check_form(j, t, formed);
    if (c >= NumCtx || model.ctx[c].wins.size() == 0) begin
      fail($sformatf("unexpected job ctx %0d seq %0d", c, j.win_seq));
      p.w = null;
      return;
    end
    w   = model.ctx[c].wins.pop_front();
    p.w = w;
    if (formed) check_deadline(j, w, t);
    // The scheduler flags the jobs it holds at the abort pulse, and the ingest every job it
    // hands over later.
    if (!j.flags.aborted && (w.abort_at >= 0) && (cycle > w.abort_at))
      fail($sformatf(
           "job ctx %0d seq %0d handed over at %0d after the abort at %0d, not aborted",
           c,
           w.seq,
           cycle,
           w.abort_at
           ));
    if (j.win_seq != SeqW'(w.seq) || j.first_round != RoundW'(w.start) ||
        j.rounds != RoundCntW'(w.rounds) || j.commit != RoundCntW'(w.commit) ||
        j.exp_tag != ExpTagW'(w.e.tag) || j.bpr != BprW'((w.e.dets + 63) / 64) ||
        j.flags.exp_first != w.exp_first || j.flags.exp_last != w.exp_last ||
        j.flags.truncated != w.truncated) begin
      fail($sformatf(
           "job ctx %0d: got seq %0d start %0d rounds %0d commit %0d tag %0d bpr %0d first %0d last %0d trunc %0d, expected seq %0d start %0d rounds %0d commit %0d tag %0d first %0d last %0d trunc %0d",
           c,
           j.win_seq,
           j.first_round,
           j.rounds,
           j.commit,
           j.exp_tag,
           j.bpr,
           j.flags.exp_first,
           j.flags.exp_last,
           j.flags.truncated,
           w.seq,
           w.start,
           w.rounds,
           w.commit,
           w.e.tag,
           w.exp_first,
           w.exp_last,
           w.truncated
           ));
    end
    if (j.flags.aborted) begin
      jobs_aborted++;
      if (!w.may_abort) fail($sformatf("job ctx %0d seq %0d aborted without an abort", c, w.seq));
      model.ctx[c].abort_seen = 1;
    end else if (w.may_abort && model.ctx[c].abort_seen) begin
      fail($sformatf("job ctx %0d seq %0d decoded after an aborted window", c, w.seq));
    end
    if (!w.may_abort) model.ctx[c].abort_seen = 0;
    if (!j.flags.aborted) begin
      for (int r = 0; r < w.rounds; r++) begin
        if (j.sched[r] != SchedW'(w.e.sched[w.start+r]))
          fail($sformatf("job ctx %0d seq %0d: schedule of round %0d", c, w.seq, r));
      end
      for (int r = w.rounds; r < MaxRounds; r++) begin
        if (j.sched[r] != '0)
          fail($sformatf("job ctx %0d seq %0d: schedule beyond window", c, w.seq));
      end
    end
  endfunction

  // The expected detectors are taken when the load starts, because a job can
  // arrive before the carry of the window before it.
  function automatic void expect_load(ref pend_job_t p);
    p.exp_beat.delete();
    p.exp_mask.delete();
    for (int i = 0; i < p.w.rounds * int'(p.job.bpr); i++) begin
      p.exp_beat.push_back(model.window_beat(p.w, i));
      p.exp_mask.push_back(model.window_mask(p.w, i));
    end
  endfunction

  function automatic void build_carry(WinModel w, job_t j);
    int n = int'(j.bpr);
    mk_carry_q.delete();
    for (int t = 0; t < 3; t++) begin
      for (int b = 0; b < n; b++) begin
        if ($urandom_range(99) < 40) begin
          carry_t cb;
          bit [63:0] bits = {$urandom(), $urandom()};
          for (int i = 0; i < 64; i++) if (64 * b + i >= w.e.dets) bits[i] = 1'b0;
          cb = '0;
          cb.ctx = j.ctx;
          cb.exp_tag = j.exp_tag;
          cb.round = RoundW'(w.start + w.commit + t);
          cb.beat = 3'(b);
          cb.bits = bits;
          mk_carry_q.push_back(cb);
          model.carry(w, t, b, bits);
        end
      end
    end
    if (mk_carry_q.size() > 0 && $urandom_range(1)) begin
      // the done rides on the last data beat
      mk_carry_q[$].done = 1'b1;
    end else begin
      carry_t cd = '0;
      cd.ctx = j.ctx;
      cd.exp_tag = j.exp_tag;
      cd.done = 1'b1;
      cd.only_done = 1'b1;
      mk_carry_q.push_back(cd);
    end
  endfunction

  // Internal mock state uses blocking updates; the ports use nonblocking ones.
  always @(posedge clk) begin
    if (!rst_req) begin
      mk_state = MkIdle;
      foreach (carry_owed[c]) carry_owed[c] = 0;
      pend_q.delete();
      held_free_q.delete();
      mk_carry_q.delete();
      ing_sch_job_ready   <= 1'b0;
      eng_ing_rd_valid    <= 1'b0;
      sch_ing_free_valid  <= 1'b0;
      cmt_ing_carry_valid <= 1'b0;
    end else begin
      bit rd_fire;
      bit cy_fire;
      rd_fire = eng_ing_rd_valid && eng_ing_rd_ready;
      cy_fire = cmt_ing_carry_valid && cmt_ing_carry_ready;

      // jobs
      if (ing_sch_job_valid && ing_sch_job_ready) begin
        pend_job_t p;
        check_job(ing_sch_job, p);
        jobs_seen++;
        if ((ing_sch_job.flags.aborted || ing_sch_job.flags.exp_last) &&
            carry_owed[ing_sch_job.ctx] > 0)
          carry_owed[ing_sch_job.ctx]--;
        if (p.w != null) pend_q.push_back(p);
      end
      ing_sch_job_ready <= ($urandom_range(99) < p_job_ready);
      for (int c = 0; c < NumCtx; c++) if (regs_ing_abort[c]) abort_pending(c);

      // frees
      sch_ing_free_valid <= 1'b0;
      if (held_free_q.size() > 0 && !hold_free[held_free_q[0].ctx] && mk_state != MkFree) begin
        sch_ing_free_valid <= 1'b1;
        sch_ing_free       <= held_free_q.pop_front();
      end

      // read responses
      if (ing_eng_rd_valid) begin
        mk_rd_data.push_back(ing_eng_rd_data);
        mk_rd_done++;
      end
      if (rd_fire) mk_rd_issued++;
      if (cy_fire) begin
        if (cmt_ing_carry.done && !mk_stale && carry_owed[cmt_ing_carry.ctx] > 0)
          carry_owed[cmt_ing_carry.ctx]--;
        void'(mk_carry_q.pop_front());
        carries_sent++;
      end

      unique case (mk_state)
        MkIdle: begin
          if (pend_q.size() > 0) begin
            mk_job = pend_q.pop_front();
            if (mk_job.job.flags.aborted) mk_job.sch_aborted = 1'b1;
            if (!mk_job.sch_aborted) expect_load(mk_job);
            mk_stale = 1'b0;
            mk_rd_issued = 0;
            mk_rd_done = 0;
            mk_rd_data.delete();
            mk_state = mk_job.sch_aborted ? MkFree : MkLoad;
          end else if (stale_q.size() > 0) begin
            mk_carry_q = stale_q;
            mk_stale   = 1'b1;
            stale_q.delete();
            mk_state = MkCarry;
          end
        end
        MkLoad: begin
          int total;
          bit held;
          total = int'(mk_job.job.rounds) * int'(mk_job.job.bpr);
          held = ing_sch_carry_wait[mk_job.job.ctx] &&
              (ing_sch_carry_seq[mk_job.job.ctx] == mk_job.job.win_seq);
          if (held) loads_held++;
          if (mk_job.sch_aborted) begin
            // cancelled by an abort: the load stops and the window sends no carry
            eng_ing_rd_valid <= 1'b0;
            mk_state = MkFree;
          end else begin
            if (held && mk_rd_issued != 0) begin
              fail($sformatf(
                   "ctx %0d seq %0d waits for its carry during its load",
                   mk_job.job.ctx,
                   mk_job.job.win_seq
                   ));
            end
            if (!(eng_ing_rd_valid && !eng_ing_rd_ready)) begin
              if (mk_rd_issued < total && !held && ($urandom_range(99) < p_rd)) begin
                eng_ing_rd_valid <= 1'b1;
                eng_ing_rd_ctx   <= mk_job.job.ctx;
                eng_ing_rd_addr  <= RingAddrW'(int'(mk_job.job.ring_base) + mk_rd_issued);
              end else begin
                eng_ing_rd_valid <= 1'b0;
              end
            end
            if (mk_rd_done == total) begin
              if (!mk_job.w.may_abort) begin
                loads_checked++;
                for (int i = 0; i < total; i++) begin
                  if ((mk_rd_data[i] & mk_job.exp_mask[i]) !=
                    (mk_job.exp_beat[i] & mk_job.exp_mask[i]))
                    fail($sformatf(
                         "ctx %0d seq %0d beat %0d: detectors %h, expected %h",
                         mk_job.job.ctx,
                         mk_job.job.win_seq,
                         i,
                         mk_rd_data[i] & mk_job.exp_mask[i],
                         mk_job.exp_beat[i] & mk_job.exp_mask[i]
                         ));
                end
              end
              eng_ing_rd_valid <= 1'b0;
              mk_state = MkFree;
            end
          end
        end
        MkFree: begin
          ring_free_t f;
          f.ctx = mk_job.job.ctx;
          f.exp_tag = mk_job.job.exp_tag;
          f.upto = RingAddrW'(int'(mk_job.job.ring_base) +
                              int'(mk_job.job.commit) * int'(mk_job.job.bpr));
          if (hold_free[f.ctx] || held_free_q.size() > 0) begin
            held_free_q.push_back(f);
          end else begin
            sch_ing_free_valid <= 1'b1;
            sch_ing_free       <= f;
          end
          if (!mk_job.sch_aborted && !mk_job.job.flags.exp_last && carry_enable) begin
            build_carry(mk_job.w, mk_job.job);
            mk_delay = $urandom_range(carry_delay_max);
            mk_state = MkCarryWait;
          end else begin
            mk_state = MkIdle;
          end
        end
        MkCarryWait: begin
          if (mk_delay == 0) mk_state = MkCarry;
          else mk_delay--;
        end
        MkCarry: begin
          if (!(cmt_ing_carry_valid && !cmt_ing_carry_ready)) begin
            if (mk_carry_q.size() > 0) begin
              cmt_ing_carry_valid <= 1'b1;
              cmt_ing_carry       <= mk_carry_q[0];
            end else begin
              cmt_ing_carry_valid <= 1'b0;
              mk_state = MkIdle;
            end
          end
        end
        default: mk_state = MkIdle;
      endcase
    end
  end

  // CARRY WAIT
  // A context reports a window held for its carry only while a carry is owed to it. The carry
  // queues behind round commits in the ring writer, so the report may outlast its last beat.
  int carry_wait_cycles = 0;
  int owed_off[NumCtx];  // cycles since the context last had a carry owed

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (owed_off[c]) owed_off[c] = 0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (ing_sch_carry_wait[c]) begin
          carry_wait_cycles++;
          if (owed_off[c] > 40)
            fail($sformatf(
                 "context %0d waits for a carry it is not owed (%0d cycles)", c, owed_off[c]));
        end
        owed_off[c] = (carry_owed[c] > 0) ? 0 : owed_off[c] + 1;
      end
    end
  end

  // BAD PACKET PULSES AND COVERAGE
  int bad_pulses = 0;
  int cov_carry_ring = 0;
  int cov_carry_buf = 0;
  int cov_carry_acc = 0;
  int cov_carry_drop = 0;
  int cov_commit_buf = 0;
  int cov_ring_full = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ing_regs_bad_packet) bad_pulses++;
      if (dut.u_ring.carry_to_ring) cov_carry_ring++;
      if (dut.u_ring.carry_to_cbuf) cov_carry_buf++;
      if (dut.u_ring.carry_cbuf_rmw) cov_carry_acc++;
      if (dut.u_ring.sel_carry && !dut.u_ring.win_ring_qry_live) cov_carry_drop++;
      if (dut.u_ring.sel_commit && dut.u_ring.commit_use_cbuf) cov_commit_buf++;
      if (dut.u_ring.parse_ring_evt_valid && !dut.u_ring.parse_ring_evt.trunc &&
          !dut.u_ring.parse_ring_evt.aborted && !dut.u_ring.evt_room)
        cov_ring_full++;
    end
  end

  bit debug = 1'b0;
  initial debug = $test$plusargs("debug");
  always @(posedge clk) begin
    if (debug && rst_n) begin
      if (s_axis_syn_tvalid && s_axis_syn_tready)
        $display("%0t beat %h last %0d", $time, s_axis_syn_tdata, s_axis_syn_tlast);
      if (ing_sch_job_valid && ing_sch_job_ready)
        $display(
            "%0t job ctx %0d seq %0d start %0d rounds %0d commit %0d flags %b",
            $time,
            ing_sch_job.ctx,
            ing_sch_job.win_seq,
            ing_sch_job.first_round,
            ing_sch_job.rounds,
            ing_sch_job.commit,
            ing_sch_job.flags
        );
      if (cmt_ing_carry_valid && cmt_ing_carry_ready)
        $display(
            "%0t carry ctx %0d tag %0d round %0d beat %0d done %0d",
            $time,
            cmt_ing_carry.ctx,
            cmt_ing_carry.exp_tag,
            cmt_ing_carry.round,
            cmt_ing_carry.beat,
            cmt_ing_carry.done
        );
    end
  end

  // READINESS IN RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      if (s_axis_syn_tready || cmt_ing_carry_ready || eng_ing_rd_ready || ing_sch_job_valid ||
          ing_eng_rd_valid)
        fail("a port is ready or valid in reset");
    end
  end

  // QUIESCENCE AND STATUS CHECKS
  task automatic drain(int quiet = 60);
    int calm = 0;
    while (calm < quiet) begin
      @(posedge clk);
      if (pkts.q.size() != 0 || s_axis_syn_tvalid || pend_q.size() != 0 || mk_state != MkIdle ||
          ing_sch_job_valid || held_free_q.size() != 0)
        calm = 0;
      else calm++;
    end
  endtask

  task automatic check_quiet(string phase);
    for (int c = 0; c < NumCtx; c++) begin
      CtxModel cm = model.ctx[c];
      if (cm.wins.size() != 0)
        fail($sformatf(
             "%s: ctx %0d has %0d formed windows that never left", phase, c, cm.wins.size()));
      if (ing_regs_status[c].open != cm.open ||
          ing_regs_status[c].expected_round != RoundW'(cm.expected) ||
          ing_regs_status[c].last_error != 3'(cm.last_error) ||
          ing_regs_status[c].exp_tag != ExpTagW'(cm.tag) ||
          ing_regs_status[c].win_seq != SeqW'(cm.seq))
        fail($sformatf(
             "%s: ctx %0d status open %0d exp %0d err %0d tag %0d seq %0d, expected %0d %0d %0d %0d %0d",
             phase,
             c,
             ing_regs_status[c].open,
             ing_regs_status[c].expected_round,
             ing_regs_status[c].last_error,
             ing_regs_status[c].exp_tag,
             ing_regs_status[c].win_seq,
             cm.open,
             cm.expected,
             cm.last_error,
             cm.tag,
             cm.seq
             ));
    end
    begin
      int unmatched = take_q.size();
      foreach (form_ctx_q[c]) unmatched += form_ctx_q[c].size();
      if (forms_seen != jobs_seen || unmatched != 0)
        fail($sformatf(
             "%s: %0d formation events for %0d jobs, %0d formations or takes unmatched",
             phase,
             forms_seen,
             jobs_seen,
             unmatched
             ));
    end
    if (bad_pulses != model.bad_count)
      fail($sformatf("%s: %0d bad packets counted, expected %0d", phase, bad_pulses, model.bad_count
           ));
    $display(
        "%0t: %s done: jobs %0d (aborted %0d), loads %0d (%0d cycles held), carries %0d, bad %0d",
        $time, phase, jobs_seen, jobs_aborted, loads_checked, loads_held, carries_sent, bad_pulses);
  endtask

  // Drains the traffic and checks every context against the model. The work
  // runs in its own process, so that the test sequence stays small.
  string cp_name;
  bit    cp_req = 1'b0;
  bit    cp_done = 1'b0;

  task automatic checkpoint(string name);
    cp_name = name;
    cp_req  = 1'b1;
    wait (cp_done);
    cp_req = 1'b0;
    wait (!cp_done);
  endtask

  initial begin
    forever begin
      wait (cp_req);
      drain();
      check_quiet(cp_name);
      cp_done = 1'b1;
      wait (!cp_req);
      cp_done = 1'b0;
    end
  end

  task automatic set_cfg(int c, bit en, int w, int cm, int m, longint budget = 1000);
    ctx_cfg_t k = '0;
    model.cfg[c].enable = en;
    model.cfg[c].rounds = w;
    model.cfg[c].commit = cm;
    model.cfg[c].dets = m;
    // the last context's deadlines pass 2^32
    model.cfg[c].budget = (c == NumCtx - 1) ? 64'hFFFF_FF00 + budget : budget + 100 * c;
    k.enable = en;
    k.rounds = RoundCntW'(w);
    k.commit = RoundCntW'(cm);
    k.dets = 10'(m);
    k.phases = 2'd2;
    k.max_iter = 8'd1;
    k.budget = DeadlineW'(model.cfg[c].budget);
    cfg_reg[c] = k;
  endtask

  bit pause_stim = 1'b0;

  // At the abort pulse, as in the scheduler, the jobs of the context not yet
  // loaded are aborted: they read no detectors and send no carry, and a load
  // in progress is cancelled. Every window of the context formed before the
  // pulse is marked with its cycle.
  function automatic void abort_pending(int c);
    foreach (pend_q[i]) begin
      if (int'(pend_q[i].job.ctx) == c) begin
        pend_q[i].w.may_abort = 1;
        pend_q[i].sch_aborted = 1'b1;
      end
    end
    if (mk_state == MkLoad && int'(mk_job.job.ctx) == c) begin
      mk_job.w.may_abort = 1;
      mk_job.sch_aborted = 1'b1;
    end
    foreach (model.ctx[c].wins[i]) begin
      if (model.ctx[c].wins[i].abort_at < 0) model.ctx[c].wins[i].abort_at = cycle;
    end
  endfunction

  task automatic abort_pulse(int c);
    regs_ing_abort[c] = 1'b1;
    @(posedge clk);
    model.abort(c);
    @(negedge clk);
    regs_ing_abort[c] = 1'b0;
  endtask

  // Writes CMD.abort of a context whatever the stream does.
  task automatic abort_now(int c);
    @(negedge clk);
    regs_ing_abort_next = 1'b1;
    @(negedge clk);
    regs_ing_abort_next = 1'b0;
    abort_pulse(c);
  endtask

  task automatic do_abort(int c);
    pause_stim = 1'b1;
    wait_stream();
    wait_cycles(3);
    abort_now(c);
    pause_stim = 1'b0;
  endtask

  // Raises the abort pulse of a context in the cycle of an internal event:
  // 0, a take with no carry owed; 1, a carry end reaching the window
  // bookkeeping; 2, the ring taking a carry's last beat.
  task automatic abort_at_event(int c, int kind);
    forever begin
      @(negedge clk);
      if (kind == 0 && dut.u_issue.state_q == 3'd1 && int'(dut.u_issue.take_ctx_q) == c &&
          dut.u_window.walk_count_q[c] == '0)
        break;
      if (kind == 1 && dut.u_ring.carry_done_s1 && int'(dut.u_ring.ctx_s1) == c) break;
      if (kind == 2 && dut.u_ring.sel_carry && dut.u_ring.carry_q.done &&
          int'(dut.u_ring.carry_q.ctx) == c)
        break;
    end
    abort_pulse(c);
  endtask

  task automatic wait_stalled(int cycles);
    int stalled = 0;
    while (stalled < cycles) begin
      @(posedge clk);
      if (s_axis_syn_tvalid && !s_axis_syn_tready) stalled++;
      else stalled = 0;
    end
  endtask

  // Writes CMD.abort of a context on the edge that takes the next header, and
  // checks that tready stays low in the three cycles after the write.
  task automatic abort_at_drop(int c);
    do
      @(negedge clk);
    while (!(s_axis_syn_tvalid && s_axis_syn_tready && dut.u_parse.state_q == 2'd0));
    @(posedge clk);
    @(negedge clk);
    regs_ing_abort_next = 1'b1;
    #1;
    if (s_axis_syn_tready) fail("tready high in the first cycle after an abort write");
    @(negedge clk);
    regs_ing_abort_next = 1'b0;
    regs_ing_abort[c]   = 1'b1;
    #1;
    if (s_axis_syn_tready) fail("tready high in the second cycle after an abort write");
    @(posedge clk);
    model.abort(c);
    @(negedge clk);
    regs_ing_abort[c] = 1'b0;
    #1;
    if (s_axis_syn_tready) fail("tready high in the third cycle after an abort write");
  endtask

  // Offers the next experiment's rounds from the cycle in which the abort
  // write is decoded, as the register block does it. The model takes the abort
  // first, and no beat may be taken until the abort has reached the parser.
  task automatic abort_then_rounds(int c, int rounds);
    int taken_early;
    pause_stim = 1'b1;
    wait_stream();
    @(negedge clk);
    for (int r = 0; r < rounds; r++) push_round(c, r, r == 0, r == rounds - 1);
    pause_stim = 1'b0;
    @(negedge clk);
    regs_ing_abort_next = 1'b1;
    model.abort(c);
    taken_early = beats_accepted;
    @(negedge clk);
    regs_ing_abort_next = 1'b0;
    regs_ing_abort[c]   = 1'b1;
    @(negedge clk);
    regs_ing_abort[c] = 1'b0;
    if (beats_accepted != taken_early)
      fail($sformatf("ctx %0d: a beat was taken while the abort was on its way", c));
  endtask

  // Whole experiments on several contexts, rounds interleaved at random.
  int next_round [NumCtx];
  int left_rounds[NumCtx];

  task automatic run_experiments(int nctx_mask, int rounds_min, int rounds_max, int p_bad = 0);
    for (int c = 0; c < NumCtx; c++) begin
      if (nctx_mask[c]) begin
        next_round[c]  = 0;
        left_rounds[c] = $urandom_range(rounds_max, rounds_min);
      end else begin
        left_rounds[c] = 0;
      end
    end
    forever begin
      int c;
      int live = 0;
      for (int k = 0; k < NumCtx; k++) if (left_rounds[k] > 0) live++;
      if (live == 0) break;
      do c = $urandom_range(NumCtx - 1); while (left_rounds[c] == 0);
      if (p_bad > 0 && $urandom_range(99) < p_bad && next_round[c] > 0) begin
        int kind = $urandom_range(4);
        unique case (kind)
          0: push_round(c, next_round[c] + 1, 1'b0, 1'b0);  // out of sequence
          1: push_round(c, next_round[c], 1'b0, 1'b0, 1);  // early tlast
          2: push_round(c, next_round[c], 1'b0, 1'b0, 2);  // missing tlast
          3: push_round(c, 0, 1'b1, 1'b0);  // first round mid-experiment
          default: push_round(c, next_round[c], 1'b0, 1'b0, 3);  // header only
        endcase
        if (kind == 3) begin
          next_round[c]  = 1;  // the bad first round is dropped, the context is closed
          left_rounds[c] = 0;
        end else begin
          left_rounds[c] = 0;
        end
      end else begin
        bit fin = (left_rounds[c] == 1);
        push_round(c, next_round[c], next_round[c] == 0, fin);
        next_round[c]++;
        left_rounds[c]--;
      end
      while (pkts.q.size() > 40 || pause_stim) @(posedge clk);
    end
  endtask

  // TEST SEQUENCE
  initial begin
    begin
      int seed;
      seed = 20261220;
      void'($value$plusargs("seed=%d", seed));
      void'($urandom(seed));
    end
    regs_ing_abort = '0;
    regs_ing_abort_next = 1'b0;
    eng_ing_rd_ctx = '0;
    eng_ing_rd_addr = '0;
    sch_ing_free = '0;
    cmt_ing_carry = '0;
    s_axis_syn_tdata = '0;
    s_axis_syn_tlast = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      set_cfg(c, 1'b0, 1, 1, 1);
      hold_free[c] = 1'b0;
    end
    rst_n   = 1'b0;
    rst_req = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_req = 1'b1;
    wait_cycles(2);

    // ----------------------------------------------------------------------
    // C = W and C = W - 1, final round early and on a window boundary
    set_cfg(0, 1'b1, 4, 4, 100);  // C = W, 2 beats per round
    set_cfg(1, 1'b1, 4, 3, 64);  // C = W - 1
    set_cfg(2, 1'b1, 2, 1, 512);  // 8 beats per round, C < W - 1
    set_cfg(3, 1'b1, 1, 1, 1);
    // ctx 0: 10 rounds, final round early (window 2 has 2 rounds)
    // ctx 1: 7 rounds, final round ends the window at s = 3 exactly
    for (int r = 0; r < 10; r++) push_round(0, r, r == 0, r == 9);
    for (int r = 0; r < 7; r++) push_round(1, r, r == 0, r == 6);
    for (int r = 0; r < 6; r++) push_round(2, r, r == 0, r == 5);
    for (int r = 0; r < 3; r++) push_round(3, r, r == 0, r == 2);
    checkpoint("formation");

    // C = W with the next round sent only after the carry: carries before their round
    carry_delay_max = 0;
    for (int r = 0; r < 12; r++) begin
      push_round(0, r, r == 0, r == 11);
      if (r % 4 == 3) begin
        wait_stream();
        wait_cycles(120);
      end
    end
    // ctx 1 with rounds all present before the carry: carries after their round
    for (int r = 0; r < 10; r++) push_round(1, r, r == 0, r == 9);
    checkpoint("carry timing");

    // final round on a window boundary for C = W and C = W - 1
    for (int r = 0; r < 8; r++) push_round(0, r, r == 0, r == 7);
    for (int r = 0; r < 4; r++) push_round(1, r, r == 0, r == 3);
    push_round(3, 0, 1'b1, 1'b1);  // one-round experiment
    checkpoint("final on boundary");

    // W = C = 1 with rounds sent one by one: carries of consecutive windows
    // meet in the early-carry buffer before their round arrives
    set_cfg(3, 1'b1, 1, 1, 70);
    carry_delay_max = 0;
    for (int r = 0; r < 10; r++) begin
      push_round(3, r, r == 0, r == 9);
      wait_stream();
      wait_cycles(80);
    end
    checkpoint("early carries");

    // ----------------------------------------------------------------------
    // every bad packet kind
    set_cfg(3, 1'b0, 1, 1, 1);
    push_round(3, 0, 1'b1, 1'b0);  // disabled context
    push_round(5, 0, 1'b1, 1'b0, 0, 1);  // context beyond the build
    push_round(1, 4, 1'b1, 1'b0);  // first round not 0 on a closed context
    push_round(1, 0, 1'b0, 1'b0);  // no first round on a closed context
    push_round(1, 0, 1'b1, 1'b0, 1);  // first round cut short: stays closed
    checkpoint("bad on closed");
    for (int r = 0; r < 6; r++) push_round(0, r, r == 0, 1'b0);
    push_round(0, 7, 1'b0, 1'b0);  // out of sequence: truncated after 2 rounds
    for (int r = 0; r < 5; r++) push_round(1, r, r == 0, 1'b0);
    push_round(1, 5, 1'b0, 1'b0, 1);  // early tlast
    for (int r = 0; r < 3; r++) push_round(2, r, r == 0, 1'b0);
    push_round(2, 3, 1'b0, 1'b0, 2);  // missing tlast
    checkpoint("bad mid-experiment 1");
    for (int r = 0; r < 4; r++) push_round(0, r, r == 0, 1'b0);  // C = W: no truncated window
    push_round(0, 0, 1'b1, 1'b0);  // first round mid-experiment
    for (int r = 0; r < 3; r++) push_round(1, r, r == 0, 1'b0);
    push_round(1, 3, 1'b0, 1'b0, 3);  // header only
    push_round(2, 0, 1'b1, 1'b0);
    push_round(2, 1, 1'b0, 1'b1, 0, 7);  // one payload beat short at tlast
    checkpoint("bad mid-experiment 2");

    // ----------------------------------------------------------------------
    // stale carry: an old experiment's carry meets the next experiment
    set_cfg(3, 1'b1, 3, 3, 64);
    carry_enable = 1'b0;
    for (int r = 0; r < 3; r++) push_round(3, r, r == 0, 1'b0);
    drain();
    do_abort(3);
    drain();
    carry_enable = 1'b1;
    for (int r = 0; r < 3; r++) push_round(3, r, r == 0, 1'b0);
    wait_stream();
    wait_cycles(4);
    begin
      carry_t cb;
      cb = '0;
      cb.ctx = 3'd3;
      cb.exp_tag = ExpTagW'(model.ctx[3].tag - 1);
      cb.round = 16'd3;
      cb.bits = '1;
      stale_q.push_back(cb);
      cb.done = 1'b1;
      cb.only_done = 1'b1;
      stale_q.push_back(cb);
    end
    for (int r = 3; r < 9; r++) push_round(3, r, 1'b0, r == 8);
    checkpoint("stale carry");

    // ----------------------------------------------------------------------
    // abort with windows formed and waiting for carries
    set_cfg(2, 1'b1, 3, 1, 128);
    carry_delay_max = 300;
    for (int r = 0; r < 14; r++) push_round(2, r, r == 0, 1'b0);
    wait_stream();
    wait_cycles(200);
    do_abort(2);
    checkpoint("abort");
    carry_delay_max = 20;
    for (int r = 0; r < 8; r++) push_round(2, r, r == 0, r == 7);
    checkpoint("after abort");
    // abort of an ended experiment whose windows still wait
    carry_delay_max = 400;
    for (int r = 0; r < 9; r++) push_round(2, r, r == 0, r == 8);
    wait_stream();
    wait_cycles(150);
    do_abort(2);
    checkpoint("abort after final");
    carry_delay_max = 20;

    // ----------------------------------------------------------------------
    // three experiments on one context: the third waits until the windows of
    // the first have all left
    set_cfg(0, 1'b1, 2, 2, 64);
    carry_delay_max = 300;
    begin
      int stalled;
      stalled = 0;
      for (int r = 0; r < 6; r++) push_round(0, r, r == 0, r == 5);
      push_round(0, 0, 1'b1, 1'b1);
      push_round(0, 0, 1'b1, 1'b1);
      push_round(1, 0, 1'b1, 1'b1);
      while (pkts.q.size() != 0) begin
        @(posedge clk);
        if (s_axis_syn_tvalid && !s_axis_syn_tready) stalled++;
      end
      if (stalled < 50) fail($sformatf("third experiment held only %0d cycles", stalled));
    end
    checkpoint("three experiments");
    carry_delay_max = 20;

    // ----------------------------------------------------------------------
    // abort while a round of the context is being received
    set_cfg(0, 1'b1, 4, 3, 100);
    for (int r = 0; r < 5; r++) push_round(0, r, r == 0, 1'b0);
    pkts.q.push_back({1'b0, pkts.header(0, 1'b0, 1'b0, 7, 5)});
    wait_stream();
    do_abort(0);
    pkts.q.push_back({1'b0, 64'h1234});
    pkts.q.push_back({1'b1, 64'h5678});  // clean: dropped without a count
    checkpoint("abort mid-packet");
    for (int r = 0; r < 2; r++) push_round(0, r, r == 0, 1'b0);
    pkts.q.push_back({1'b0, pkts.header(0, 1'b0, 1'b0, 9, 2)});
    wait_stream();
    do_abort(0);
    pkts.q.push_back({1'b1, 64'h9abc});  // short: counted, nothing truncated
    checkpoint("abort mid-packet, short");

    // abort written on the edge that takes the header of a bad packet: the
    // drop of its payload must keep tready low for three cycles
    set_cfg(0, 1'b1, 2, 2, 512);
    for (int r = 0; r < 3; r++) push_round(0, r, r == 0, 1'b0);
    wait_stream();
    do_abort(0);
    push_round(0, 3, 1'b0, 1'b0);  // closed context: dropped with code 2
    push_round(0, 4, 1'b0, 1'b0);
    abort_at_drop(0);
    checkpoint("abort at a dropped header");

    // ----------------------------------------------------------------------
    // abort with the next experiment offered at once
    set_cfg(1, 1'b1, 3, 2, 100);
    carry_delay_max = 200;
    for (int r = 0; r < 9; r++) push_round(1, r, r == 0, 1'b0);
    wait_stream();
    wait_cycles(40);
    abort_then_rounds(1, 5);
    checkpoint("first round after abort, open context");
    for (int r = 0; r < 7; r++) push_round(1, r, r == 0, r == 6);
    wait_stream();
    wait_cycles(20);
    abort_then_rounds(1, 5);
    checkpoint("first round after abort, ended experiment");
    carry_delay_max = 20;

    // ----------------------------------------------------------------------
    // windows taken long after their last round behind a held job queue, with a
    // budget written and an abort while they wait. The registers refuse a budget
    // write while the context is enabled, but the ingest takes the budget at the
    // take and is checked for it here.
    set_cfg(0, 1'b1, 2, 2, 64, 300);
    set_cfg(1, 1'b1, 2, 2, 100, 400);
    set_cfg(2, 1'b1, 2, 2, 64, 500);
    set_cfg(3, 1'b1, 2, 2, 64, 600);
    p_job_ready = 0;
    for (int x = 0; x < 2; x++) begin
      for (int c = 0; c < NumCtx; c++) begin
        for (int r = 0; r < 2; r++) push_round(c, r, r == 0, r == 1);
      end
    end
    wait_stream();
    wait_cycles(300);
    @(negedge clk);
    set_cfg(1, 1'b1, 2, 2, 100, 2000);
    wait_cycles(100);
    do_abort(2);
    wait_cycles(300);
    p_job_ready = 100;
    checkpoint("late windows");

    // ----------------------------------------------------------------------
    // ring full: frees held, the stream stalls for every context
    set_cfg(0, 1'b1, 4, 4, 100);
    hold_free[0] = 1'b1;
    begin
      int beats_before;
      int stalled;
      beats_before = beats_accepted;
      stalled = 0;
      for (int r = 0; r < 80; r++) push_round(0, r, r == 0, r == 79);
      push_round(1, 0, 1'b1, 1'b1);
      while (stalled < 400) begin
        @(posedge clk);
        if (s_axis_syn_tvalid && !s_axis_syn_tready) stalled++;
        else stalled = 0;
      end
      // 64 rounds of 3 beats fill the ring, and two more wait in staging
      if (beats_accepted - beats_before < 64 * 3 || beats_accepted - beats_before > 66 * 3 + 1)
        fail($sformatf("ring full after %0d beats", beats_accepted - beats_before));
      if (pkts.q.size() == 0) fail("ring full: stream was not held");
      hold_free[0] = 1'b0;
    end
    checkpoint("ring full");

    // ----------------------------------------------------------------------
    // windows numbered as they are formed: with no job taken and no carry
    // back, SEQ counts every window, and each window keeps the bank of its
    // formation and the deadline of its last tlast when it is taken late
    set_cfg(0, 1'b1, 1, 1, 64);
    set_cfg(1, 1'b1, 3, 2, 100);
    p_job_ready = 0;
    for (int r = 0; r < 9; r++) push_round(0, r, r == 0, r == 8);
    for (int r = 0; r < 7; r++) push_round(1, r, r == 0, r == 6);
    wait_stream();
    wait_cycles(40);
    for (int c = 0; c < 2; c++) begin
      if (ing_regs_status[c].win_seq != SeqW'(model.ctx[c].seq))
        fail($sformatf(
             "ctx %0d: SEQ %0d with no job taken, %0d windows formed",
             c,
             ing_regs_status[c].win_seq,
             model.ctx[c].seq
             ));
    end
    wait_cycles(500);
    p_job_ready = 100;
    checkpoint("numbered at formation");

    // ----------------------------------------------------------------------
    // abort of a context whose abort event waits behind another context's
    // round without ring room: the windows handed over meanwhile leave aborted
    set_cfg(0, 1'b1, 4, 4, 100);
    set_cfg(1, 1'b1, 1, 1, 64);
    p_job_ready = 0;
    for (int r = 0; r < 6; r++) push_round(1, r, r == 0, 1'b0);
    wait_stream();
    wait_cycles(40);
    hold_free[0] = 1'b1;
    for (int r = 0; r < 70; r++) push_round(0, r, r == 0, r == 69);
    wait_stalled(100);
    abort_now(1);
    p_job_ready = 100;
    wait_cycles(400);
    hold_free[0] = 1'b0;
    checkpoint("abort behind a full ring");

    // ----------------------------------------------------------------------
    // abort of a context with a full ring while no job is taken: the abort
    // lands without waiting for room, and the next experiment's rounds are
    // taken before any job is
    set_cfg(2, 1'b1, 1, 1, 64);
    p_job_ready = 0;
    for (int r = 0; r < 140; r++) push_round(2, r, r == 0, 1'b0);
    wait_stalled(100);
    abort_now(2);
    for (int r = 0; r < 3; r++) push_round(2, r, r == 0, r == 2);
    wait_cycles(400);
    if (pkts.q.size() != 0 || s_axis_syn_tvalid)
      fail($sformatf("stream held after an abort at a full ring, %0d beats left", pkts.q.size()));
    p_job_ready = 100;
    checkpoint("abort at a full ring");

    // ----------------------------------------------------------------------
    // abort pulse against the carry walk: in the cycle of the experiment's
    // first take, in the cycle the end of window 0's carry reaches the window
    // bookkeeping, and in the cycle the ring takes that carry's last beat.
    // Two experiments follow each, and every window must leave.
    set_cfg(3, 1'b1, 2, 1, 64);
    carry_delay_max = 100;
    for (int kind = 0; kind < 3; kind++) begin
      for (int r = 0; r < 6; r++) push_round(3, r, r == 0, r == 5);
      abort_at_event(3, kind);
      for (int x = 0; x < 2; x++) begin
        for (int r = 0; r < 4; r++) push_round(3, r, r == 0, r == 3);
      end
      checkpoint($sformatf("abort against the carry walk, case %0d", kind));
    end
    carry_delay_max = 20;

    // ----------------------------------------------------------------------
    // reset in mid-packet, then a transfer in the first cycle after reset
    push_round(0, 0, 1'b1, 1'b0);
    push_round(1, 0, 1'b1, 1'b0);
    while (dut.u_parse.state_q != 2'd1) @(posedge clk);
    @(negedge clk);
    rst_req = 1'b0;
    rst_n   = 1'b0;
    pkts.q.delete();
    wait_cycles(4);
    model.reset();
    bad_pulses = 0;
    for (int r = 0; r < 5; r++) push_round(1, r, r == 0, r == 4);
    first_accept_pending = 1'b1;
    @(negedge clk);
    rst_req = 1'b1;
    wait_cycles(3);
    if (first_accept_pending) fail("first beat after reset not taken");
    checkpoint("reset");

    // ----------------------------------------------------------------------
    // random traffic with backpressure, bad packets and aborts
    p_valid = 70;
    p_job_ready = 60;
    p_rd = 70;
    carry_delay_max = 60;
    for (int iter = 0; iter < 12; iter++) begin
      for (int c = 0; c < NumCtx; c++) begin
        int w;
        int cm;
        int m;
        w  = $urandom_range(6, 1);
        cm = (iter % 3 == 0) ? w : $urandom_range(w, 1);
        m  = $urandom_range(512, 1);
        while (w * ((m + 63) / 64) > 64) m = $urandom_range(512, 1);
        set_cfg(c, 1'b1, w, cm, m, $urandom_range(5000));
      end
      fork
        run_experiments(4'b1111, 1, 24, (iter % 2) ? 6 : 0);
        begin
          if (iter % 4 == 1) begin
            wait_cycles($urandom_range(1500, 200));
            do_abort($urandom_range(NumCtx - 1));
          end
        end
      join
      checkpoint($sformatf("random %0d", iter));
    end

    $display(
        "coverage: carry to ring %0d, to buffer %0d, accumulated %0d, discarded %0d, applied at write %0d, ring-full cycles %0d",
        cov_carry_ring, cov_carry_buf, cov_carry_acc, cov_carry_drop, cov_commit_buf,
        cov_ring_full);
    if (cov_carry_ring == 0 || cov_carry_buf == 0 || cov_carry_acc == 0 || cov_carry_drop == 0 ||
        cov_commit_buf == 0 || cov_ring_full == 0)
      fail("a carry or ring path was never exercised");
    $display("carry wait reported in %0d context cycles, loads held %0d cycles", carry_wait_cycles,
             loads_held);
    if (carry_wait_cycles == 0) fail("no window was ever formed ahead of its carry");
    if (loads_held == 0) fail("no detector load waited for its carry");
    $display(
        "deadlines: %0d from the last tlast, %0d from the take, latest take %0d cycles after its tlast, %0d budgets written in between",
        deadlines_tlast, deadlines_take, late_most, budgets_moved);
    if (deadlines_take == 0) fail("no window aborted before its take was checked");
    if (late_most < 500) fail("no window was taken long after its last round");
    if (budgets_moved == 0)
      fail("no budget was written between a window's last round and its take");
    if (errors != 0) $fatal(1, "FAIL tb_ingest: %0d errors", errors);
    $display("PASS tb_ingest");
    $finish;
  end

endmodule
