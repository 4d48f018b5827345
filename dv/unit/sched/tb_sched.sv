// Scheduler test: four contexts, job order, aborts, carry holds, buffer allocation, ring frees and idle events.
module tb_sched;
  import lbv_pkg::*;

  localparam int unsigned NumCtx = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  logic job_valid = 0, job_ready;
  job_t job_data = '0;
  logic [NumCtx-1:0] carry_wait = '0;
  logic [NumCtx-1:0][SeqW-1:0] carry_seq = '0;
  logic [NumCtx-1:0] abort = '0;
  logic struct_req = 0, struct_grant;
  logic win_done_valid, win_done_bank;
  logic pg_valid, pg_ready = 0, pg_half, pg_done = 0, pg_parity = 0;
  job_t pg_job;
  logic ld_valid, ld_ready = 0, ld_buf, loaded = 0;
  logic ld_hold_out, ld_cancel_out;
  job_t ld_job;
  logic st_valid, st_ready = 0, st_half, st_buf;
  logic [1:0] st_sol;
  job_t st_job;
  logic done_valid = 0;
  dec_sum_t done_sum = '0;
  logic cm_valid, cm_ready = 0, cm_done = 0;
  job_t cm_job;
  dec_sum_t cm_sum;
  logic [1:0] cm_sol;
  logic free_valid;
  ring_free_t free;
  events_t events;

  lbv_sched #(
      .NumCtx(NumCtx)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ing_sch_job_valid(job_valid),
      .ing_sch_job_ready(job_ready),
      .ing_sch_job(job_data),
      .ing_sch_carry_wait(carry_wait),
      .ing_sch_carry_seq(carry_seq),
      .regs_sch_abort(abort),
      .regs_sch_struct_req(struct_req),
      .sch_regs_struct_grant(struct_grant),
      .sch_regs_win_done_valid(win_done_valid),
      .sch_regs_win_done_bank(win_done_bank),
      .sch_pg_start_valid(pg_valid),
      .sch_pg_start_ready(pg_ready),
      .sch_pg_start_job(pg_job),
      .sch_pg_start_half(pg_half),
      .pg_sch_done(pg_done),
      .pg_sch_done_parity(pg_parity),
      .sch_eng_load_valid(ld_valid),
      .sch_eng_load_ready(ld_ready),
      .sch_eng_load_job(ld_job),
      .sch_eng_load_buf(ld_buf),
      .sch_eng_load_hold(ld_hold_out),
      .sch_eng_load_cancel(ld_cancel_out),
      .eng_sch_loaded(loaded),
      .sch_eng_start_valid(st_valid),
      .sch_eng_start_ready(st_ready),
      .sch_eng_start_job(st_job),
      .sch_eng_start_half(st_half),
      .sch_eng_start_buf(st_buf),
      .sch_eng_start_sol(st_sol),
      .eng_sch_done_valid(done_valid),
      .eng_sch_done_sum(done_sum),
      .sch_cmt_start_valid(cm_valid),
      .sch_cmt_start_ready(cm_ready),
      .sch_cmt_start_job(cm_job),
      .sch_cmt_start_sum(cm_sum),
      .sch_cmt_start_sol(cm_sol),
      .cmt_sch_done(cm_done),
      .sch_ing_free_valid(free_valid),
      .sch_ing_free(free),
      .sch_regs_events(events)
  );

  int errors = 0;
  int checks = 0;
  int cycle = 0;

  initial begin
    #50_000_000;
    $error("watchdog: test did not finish");
    $fatal(1, "FAIL tb_sched");
  end

  function automatic void fail(input string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
  endfunction

  function automatic void check(input string what, input longint seen, input longint expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: seen %0d expected %0d", what, seen, expected));
  endfunction

  function automatic int rnd(input int lo, input int hi);
    return $urandom_range(lo, hi);
  endfunction

  // KNOBS
  int jobs_to_send = 0;
  int job_rate = 30;  // percent of free cycles that offer a job
  int ing_abort_rate = 0;  // percent of jobs the ingest forms already aborted
  int first_rate = 50;  // percent of jobs that start an experiment
  int abort_rate = 0;  // host aborts per 10,000 cycles and context
  bit offer_abort = 0;  // an abort of an offered job's context flags it aborted, as the ingest does
  int pg_min = 3, pg_max = 40;
  int ld_min = 2, ld_max = 30;
  int dec_min = 5, dec_max = 80;
  int sweep_min = 2, sweep_max = 12;
  int cm_min = 1, cm_max = 40;
  int layout_error_rate = 0;  // percent of started windows ended without waiting for their fill
  int ready_rate = 80;
  bit check_idle = 1;
  bit [NumCtx-1:0] ctx_mask = '1;  // contexts that send jobs
  // A context on a carry chain sends a job while the one before it is not yet committed, and
  // reports that the job waits for its carry until that commit is taken, as the ingest does for
  // a window formed ahead of its carry. It sends no further job meanwhile.
  bit [NumCtx-1:0] carry_chain = '0;
  bit random_carry = 1;  // other contexts' waits toggle at random, naming their newest job
  // A context on a carry walk sends jobs freely and reports the oldest job whose predecessor
  // owes its carry, as the ingest does: the predecessor has not started its commit, is not
  // aborted and does not end its experiment. Every later job that does not start an experiment
  // waits too, unreported.
  bit [NumCtx-1:0] carry_walk = '0;
  int walk_from[NumCtx];  // jobs before this one owe no carry
  typedef enum {
    DeadlineBudget,   // formation cycle plus the context's budget, plus a base
    DeadlineConstant  // every job the same
  } deadline_mode_e;
  deadline_mode_e deadline_mode = DeadlineBudget;
  bit [31:0] deadline_base = 0;
  bit [31:0] budget[NumCtx] = '{default: 2000};
  int struct_rate = 0;  // structural requests per 10,000 cycles
  int struct_min = 1, struct_max = 300;  // request length in cycles

  // JOB RECORDS
  // Every stamp is the cycle in which the transfer or pulse was on the wires, -1 before it.
  typedef struct {
    job_t job;
    int push;
    int appear;
    int offer;
    int pg_take;
    int pg_done;
    bit pg_half;
    bit pg_parity;
    int ld_take;
    int ld_done;
    bit ld_buf;
    int start;
    bit aborted;
    bit layout_error;
    bit [1:0] sol;
    bit start_half;
    int done;
    dec_sum_t sum;
    int commit;
    int cm_done;
    int freed;
  } rec_t;

  rec_t recs[int];
  int cm_pending[$];
  int offered_jobs = 0;
  int order[$];
  int ctx_order[NumCtx][$];
  int next_seq[NumCtx];
  int abort_at[NumCtx][$];
  bit sol_busy[4];
  int sol_max = 0;
  int offered = 0;
  int first_push = -1, first_pg_done = -1;
  int starts_with_overlap = 0;
  int aborted_starts = 0;
  int skipped_starts = 0;
  int overtakes = 0;  // picks ahead of an older job of another context
  int overtakes_by_ctx[NumCtx];
  int ties = 0;
  int wrapped_picks = 0;  // picks whose deadline is past 2^32 from a later one
  int free_picks = 0;  // picks among heads whose modular order has no earliest
  int carry_passes = 0;  // picks past an earlier head that waited for its carry
  int carry_holds = 0;  // cycles a prepared job's detector load waited for its carry
  int offer_aborts = 0;  // offered jobs flagged aborted before their take
  int late_cancels = 0;  // windows ended early by a layout error whose fill an abort then cancelled
  int held_loads = 0;  // cycles the loader's head was held
  localparam int HeldHistory = 5;
  bit [NumCtx-1:0] held_wait_q[HeldHistory];  // carry waits of the last cycles, newest first
  bit [NumCtx-1:0][SeqW-1:0] held_seq_q[HeldHistory];
  int struct_since = -1;  // first cycle of the running request
  bit struct_req_prev = 0;
  int struct_quiet = 0;  // cycles requested, drained and not yet granted
  int struct_timer = 0;
  int grants = 0;
  int held_appear = 0;  // windows that waited through a request
  int release_cycle[$];  // commit done of each window whose bank is not yet released
  bit release_bank[$];
  int releases = 0;

  function automatic int key_of(input job_t j);
    return int'(j.ctx) * 65536 + int'(j.win_seq);
  endfunction

  function automatic bit same_job(input job_t a, input job_t b);
    job_t x;
    job_t y;
    x = a;
    y = b;
    x.flags.aborted = 0;
    y.flags.aborted = 0;
    return x == y;
  endfunction

  function automatic bit abort_in(input int ctx, input int from, input int upto);
    foreach (abort_at[ctx][i]) if (abort_at[ctx][i] >= from && abort_at[ctx][i] <= upto) return 1;
    return 0;
  endfunction

  function automatic bit known(input job_t j, input string where);
    if (!recs.exists(key_of(j)) || !same_job(j, recs[key_of(j)].job)) begin
      fail($sformatf("%s carries a job that was never formed", where));
      return 0;
    end
    return 1;
  endfunction

  // The newest job of a chain context waits for its carry while the job before it has not
  // started its commit.
  function automatic bit chain_ahead(input int c);
    int pred;
    if (!carry_chain[c] || next_seq[c] < 2) return 0;
    pred = c * 65536 + next_seq[c] - 2;
    return recs.exists(pred) && recs[pred].commit < 0;
  endfunction

  function automatic int walk_target(input int c);
    for (int seq = walk_from[c] + 1; seq < next_seq[c]; seq++) begin
      int pred;
      int k;
      pred = c * 65536 + seq - 1;
      k = c * 65536 + seq;
      if (!recs.exists(pred) || !recs.exists(k)) return -1;
      if ((recs[pred].commit >= 0) || recs[pred].job.flags.aborted || recs[k].job.flags.exp_first)
      begin
        if (walk_from[c] == seq - 1) walk_from[c] = seq;
        continue;
      end
      return seq;
    end
    return -1;
  endfunction

  // The engine starts a window's first leg only once its detectors are read.
  function automatic bit filled(input int k);
    return recs[k].ld_take < 0 || (recs[k].ld_done >= 0 && recs[k].ld_done <= cycle);
  endfunction

  function automatic bit held_now(input int c, input int seq);
    return carry_wait[c] && (int'(carry_seq[c]) == seq);
  endfunction

  // A job waits for its carry when the report names it, or names an earlier job of its
  // context less than eight windows back and the job does not start an experiment.
  function automatic bit waits(input bit wait_bit, input int named, input job_t j);
    int ahead;
    ahead = int'(j.win_seq) - named;
    return wait_bit && ((ahead == 0) || ((ahead > 0) && (ahead < 8) && !j.flags.exp_first));
  endfunction

  // The pick sees the wait a few cycles before the job appears, so these look back.
  function automatic bit held_any(input int c, input job_t j);
    for (int i = 0; i < HeldHistory; i++) begin
      if (waits(held_wait_q[i][c], int'(held_seq_q[i][c]), j)) return 1;
    end
    return 0;
  endfunction

  function automatic bit held_all(input int c, input job_t j);
    for (int i = 0; i < HeldHistory; i++) begin
      if (!waits(held_wait_q[i][c], int'(held_seq_q[i][c]), j)) return 0;
    end
    return 1;
  endfunction

  // Deadline a is earlier than b when (a - b) mod 2^32 has its top bit set.
  function automatic bit earlier(input bit [31:0] a, input bit [31:0] b);
    bit [31:0] distance;
    distance = a - b;
    return distance[31];
  endfunction

  // The order of a set of deadlines holds only when one of them has every other within the
  // 2^31 cycles after it.
  function automatic bit in_order(input bit [31:0] deadlines[$]);
    foreach (deadlines[i]) begin
      bit anchor;
      anchor = 1;
      foreach (deadlines[k]) if (earlier(deadlines[k], deadlines[i])) anchor = 0;
      if (anchor) return 1;
    end
    return 0;
  endfunction

  // A job appears when it is first offered to the prior generator, the loader or, when it skips
  // both, the engine. Older jobs of its context must have appeared. The pick is two cycles
  // before the appearance and sees the queues of the cycle before it, so every other context's
  // oldest waiting job pushed five or more cycles earlier must have a later deadline, or an
  // equal one and a higher context. A job that skips its preparation is first seen at its
  // decode start, which may wait for a solution buffer long after the pick, so only the order
  // inside its context is checked.
  function automatic void appear(input int key, input bit pick_seen = 1);
    rec_t j;
    bit   ordered;
    if (recs[key].appear >= 0) return;
    recs[key].appear = cycle;
    j = recs[key];
    if ($test$plusargs("trace")) begin
      $display("[%0d] appear ctx %0d seq %0d formed %0d deadline %0d aborted %0d", cycle,
               j.job.ctx, j.job.win_seq, j.push, j.job.deadline, j.job.flags.aborted);
    end
    // Admission takes two cycles from the pick, and the pick stops with the request.
    if (pick_seen && struct_since >= 0 && struct_since <= cycle - 3) begin
      fail($sformatf(
           "context %0d window %0d started during a structural request from %0d",
           j.job.ctx,
           j.job.win_seq,
           struct_since
           ));
    end
    if (struct_grant) fail("window started during a structural grant");
    // Heads pushed after the pick can only take the order away, so all of them are counted.
    begin
      bit [31:0] deadlines[$];
      deadlines.push_back(j.job.deadline);
      foreach (ctx_order[c]) begin
        if (c == j.job.ctx) continue;
        foreach (ctx_order[c][i]) begin
          if (recs[ctx_order[c][i]].appear < 0) begin
            deadlines.push_back(recs[ctx_order[c][i]].job.deadline);
            break;
          end
        end
      end
      ordered = in_order(deadlines);
      if (pick_seen && !ordered) free_picks++;
    end
    foreach (ctx_order[c]) begin
      rec_t h;
      int   hk;
      hk = -1;
      foreach (ctx_order[c][i]) begin
        if (ctx_order[c][i] != key && recs[ctx_order[c][i]].appear < 0) begin
          hk = ctx_order[c][i];
          break;
        end
      end
      if (hk < 0) continue;
      h = recs[hk];
      if (c == j.job.ctx) begin
        if (h.job.win_seq < j.job.win_seq) begin
          fail($sformatf(
               "context %0d window %0d overtaken by window %0d", c, h.job.win_seq, j.job.win_seq));
        end
      end else if (pick_seen && h.push <= cycle - 5) begin
        bit head_first;
        bit pick_first;
        bit head_held;
        bit pick_held;
        // at exactly 2^31 apart each is earlier than the other, which counts as a tie
        head_first = earlier(h.job.deadline, j.job.deadline);
        pick_first = earlier(j.job.deadline, h.job.deadline);
        // a head that waits for its carry goes after every head that does not
        head_held  = held_any(c, h.job);
        pick_held  = held_any(int'(j.job.ctx), j.job);
        if (held_all(int'(j.job.ctx), j.job) && !head_held) begin
          fail($sformatf(
               "context %0d window %0d, waiting for its carry, went before context %0d window %0d",
               j.job.ctx,
               j.job.win_seq,
               c,
               h.job.win_seq
               ));
        end
        if (head_held && !pick_held && (head_first || c < j.job.ctx)) carry_passes++;
        if (head_held || pick_held || !ordered) begin
          // either order may hold while a wait changes, and none holds without an earliest
        end else if ((head_first && !pick_first) || (head_first == pick_first && c < j.job.ctx)) begin
          fail($sformatf(
               "context %0d window %0d (deadline %0d) passed over for context %0d (deadline %0d)",
               c,
               h.job.win_seq,
               h.job.deadline,
               j.job.ctx,
               j.job.deadline
               ));
        end
        if (h.push < j.push) begin
          overtakes++;
          overtakes_by_ctx[j.job.ctx]++;
        end
        if (h.job.deadline == j.job.deadline) ties++;
        if (j.job.deadline > h.job.deadline) wrapped_picks++;
      end
    end
  endfunction

  function automatic job_t new_job(input int ctx);
    job_t j;
    j = '0;
    j.ctx = 3'(ctx);
    j.exp_tag = 4'($urandom);
    j.win_seq = 16'(next_seq[ctx]);
    next_seq[ctx]++;
    j.first_round = 16'($urandom);
    j.rounds = 6'(rnd(1, 32));
    j.commit = 6'(rnd(1, j.rounds));
    j.ring_base = 7'($urandom);
    j.bpr = 4'(rnd(1, 8));
    j.flags.truncated = 1'($urandom);
    j.flags.exp_first = (rnd(0, 99) < first_rate);
    j.flags.exp_last = 1'($urandom);
    j.flags.aborted = (rnd(0, 99) < ing_abort_rate);
    case (deadline_mode)
      DeadlineConstant: j.deadline = deadline_base;
      default: j.deadline = deadline_base + 32'(cycle) + budget[ctx];
    endcase
    j.tbl_bank = 1'($urandom);
    for (int r = 0; r < MaxRounds; r++) j.sched[r] = 8'($urandom);
    return j;
  endfunction

  // ENVIRONMENT STATE
  int pg_key = -1, pg_timer = 0;
  int ld_key = -1, ld_timer = 0;
  int cm_key = -1, cm_timer = 0;
  typedef enum {
    EngIdle,
    EngLoad,
    EngDecode,
    EngSweep,
    EngExport
  } eng_mode_e;
  eng_mode_e eng_mode = EngIdle;
  int eng_timer = 0;
  int eng_cur = -1;
  int eng_next = -1;
  int eng_queue[$];
  int idle_prior_expected = 0, idle_ingest_expected = 0, idle_carry_expected = 0;
  int idle_prior_seen = 0, idle_ingest_seen = 0, idle_carry_seen = 0;
  int first_prior_expected = 0, first_prior_seen = 0;
  bit [3:0] pending_events = '0;

  function automatic int decode_time(input int key);
    return (recs[key].aborted || recs[key].layout_error) ? 1 : rnd(dec_min, dec_max);
  endfunction

  // The window whose half and detector buffer the engine reads: the one loading or decoding.
  function automatic int engine_reader();
    if (eng_mode == EngLoad || eng_mode == EngDecode) return eng_cur;
    if (eng_mode == EngSweep) return eng_next;
    return -1;
  endfunction

  function automatic void reset_env();
    recs.delete();
    order.delete();
    foreach (ctx_order[c]) ctx_order[c].delete();
    foreach (abort_at[c]) abort_at[c].delete();
    foreach (sol_busy[s]) sol_busy[s] = 0;
    pg_key = -1;
    ld_key = -1;
    cm_key = -1;
    cm_pending.delete();
    eng_mode = EngIdle;
    eng_cur  = -1;
    eng_next = -1;
    eng_queue.delete();
    first_push = -1;
    first_pg_done = -1;
    struct_since = -1;
    struct_req_prev = 0;
    struct_quiet = 0;
    release_cycle.delete();
    release_bank.delete();
  endfunction

  always @(posedge clk) begin
    if (rst_n) step();
    cycle <= cycle + 1;
  end

  task automatic step();
    bit pg_take;
    bit ld_take;
    bit st_take;
    bit cm_take;

    // STRUCTURAL REQUEST OF THIS CYCLE
    if (struct_req) begin
      if (struct_since < 0) struct_since = cycle;
    end else begin
      if (struct_since >= 0) begin
        foreach (order[i]) begin
          if (recs[order[i]].appear < 0 && recs[order[i]].push < struct_since) held_appear++;
        end
      end
      struct_since = -1;
    end
    if (struct_grant && !struct_req_prev) fail("structural grant without a request");

    // TRANSFERS OF THIS CYCLE
    if (job_valid && job_ready) begin
      rec_t r;
      r = '{
          job: job_data,
          push: cycle,
          appear: -1,
          offer: -1,
          pg_take: -1,
          pg_done: -1,
          ld_take: -1,
          ld_done: -1,
          start: -1,
          done: -1,
          commit: -1,
          cm_done: -1,
          freed: -1,
          default: 0
      };
      recs[key_of(job_data)] = r;
      order.push_back(key_of(job_data));
      ctx_order[job_data.ctx].push_back(key_of(job_data));
      if (first_push < 0) first_push = cycle;
    end
    for (int c = 0; c < NumCtx; c++) if (abort[c]) abort_at[c].push_back(cycle);

    pg_take = pg_valid && pg_ready;
    if (pg_valid && known(pg_job, "prior start")) begin
      int k;
      k = key_of(pg_job);
      appear(k);
      if (pg_take) begin
        if (engine_reader() >= 0 && recs[engine_reader()].start_half == pg_half) begin
          fail("prior generation into the half the engine reads");
        end
        recs[k].pg_take = cycle;
        recs[k].pg_half = pg_half;
        recs[k].pg_parity = (rnd(0, 7) == 0);
        pg_key = k;
        pg_timer = rnd(pg_min, pg_max);
      end
    end

    ld_take = ld_valid && ld_ready;
    if (ld_valid && known(ld_job, "detector load")) begin
      int k;
      k = key_of(ld_job);
      appear(k);
      if (ld_take) begin
        if (engine_reader() >= 0 && recs[engine_reader()].ld_buf == ld_buf &&
            recs[engine_reader()].ld_take >= 0) begin
          fail("detector load into the buffer the engine reads");
        end
        recs[k].ld_take = cycle;
        recs[k].ld_buf = ld_buf;
        ld_key = k;
        ld_timer = rnd(ld_min, ld_max);
      end
    end

    // The head of the load in the loader stays held while its carry is owed.
    if (ld_key >= 0 && recs[ld_key].ld_take < cycle && held_now(
            int'(recs[ld_key].job.ctx), int'(recs[ld_key].job.win_seq)
        ) && !recs[ld_key].job.flags.aborted && !abort_in(
            int'(recs[ld_key].job.ctx), recs[ld_key].push - 1, cycle
        ) && !ld_hold_out) begin
      fail($sformatf(
           "context %0d window %0d: detector load not held for its carry",
           recs[ld_key].job.ctx,
           recs[ld_key].job.win_seq
           ));
    end
    if (ld_hold_out) held_loads++;

    st_take = st_valid && st_ready;
    if (st_valid && known(st_job, "decode start")) begin
      int k;
      k = key_of(st_job);
      appear(k, 0);
      if (recs[k].offer < 0) begin
        recs[k].offer = cycle;
        offered++;
      end
      if (st_take) begin
        rec_t r;
        bit   must;
        bit   may;
        r = recs[k];
        recs[k].start = cycle;
        recs[k].aborted = st_job.flags.aborted;
        recs[k].layout_error = (layout_error_rate > 0) && (rnd(0, 99) < layout_error_rate);
        recs[k].sol = st_sol;
        recs[k].start_half = st_half;
        // Aborted when the host aborted the context after the job was formed and before the
        // start was offered; the cycles at either end may go both ways.
        must = r.job.flags.aborted || abort_in(r.job.ctx, r.push + 1, r.offer - 2);
        may = must || abort_in(r.job.ctx, r.push - 1, r.offer);
        if (st_job.flags.aborted != must && !(may && st_job.flags.aborted)) begin
          fail($sformatf(
               "context %0d window %0d aborted %0d, expected %0d",
               r.job.ctx,
               r.job.win_seq,
               st_job.flags.aborted,
               must
               ));
        end
        if (r.pg_take < 0 || r.ld_take < 0) begin
          if (!st_job.flags.aborted) fail("decode start of a job that skipped its preparation");
          if (r.pg_take >= 0 || r.ld_take >= 0) fail("preparation started for a skipped job");
        end else begin
          if (r.pg_done < 0 || r.pg_done >= cycle) fail("decode start before its priors");
          if (r.ld_take < 0 || r.ld_take >= cycle) fail("decode start before its detector load");
          check("decode half", st_half, r.pg_half);
          check("decode buffer", st_buf, r.ld_buf);
        end
        if (sol_busy[st_sol]) fail($sformatf("solution buffer %0d allocated twice", st_sol));
        sol_busy[st_sol] = 1;
        if (eng_mode == EngDecode) starts_with_overlap++;
        if (st_job.flags.aborted) aborted_starts++;
        if (r.pg_take < 0) skipped_starts++;
      end
    end

    if (done_valid) begin
      int k;
      k = eng_queue.pop_front();
      recs[k].done = cycle;
      recs[k].sum = done_sum;
    end

    cm_take = cm_valid && cm_ready;
    if (cm_take && known(cm_job, "commit start")) begin
      int k;
      rec_t r;
      dec_sum_t sum;
      k = key_of(cm_job);
      r = recs[k];
      if (ctx_order[cm_job.ctx].size() == 0 || ctx_order[cm_job.ctx][0] != k) begin
        fail($sformatf("context %0d window %0d committed out of order", cm_job.ctx, cm_job.win_seq
             ));
      end else begin
        void'(ctx_order[cm_job.ctx].pop_front());
      end
      if (r.done < 0 || r.done >= cycle) fail("commit before the decode finished");
      if (r.ld_take >= 0 && (r.ld_done < 0 || r.ld_done >= cycle)) begin
        fail($sformatf("context %0d window %0d committed before its detector load ended",
                       cm_job.ctx, cm_job.win_seq));
      end
      // A load cancelled by an abort also turns the result into an aborted one.
      begin
        bit must;
        bit may;
        must = r.aborted || (r.ld_take >= 0 && abort_in(r.job.ctx, r.ld_take + 1, r.ld_done - 1));
        may  = must || (r.ld_take >= 0 && abort_in(r.job.ctx, r.ld_take - 1, r.ld_done + 1));
        if (cm_job.flags.aborted != must && !(may && cm_job.flags.aborted)) begin
          fail($sformatf("commit aborted flag %0d, expected %0d", cm_job.flags.aborted, must));
        end
        if (r.layout_error && !r.aborted && r.ld_take >= 0 && r.done >= 0 && r.done < r.ld_done &&
            abort_in(r.job.ctx, r.done, r.ld_done - 1)) begin
          late_cancels++;
        end
      end
      check("commit solution buffer", cm_sol, r.sol);
      sum = r.sum;
      sum.parity_error = sum.parity_error | r.pg_parity;
      check("commit summary", cm_sum, sum);
      recs[k].commit = cycle;
      cm_pending.push_back(k);
      cm_key   = k;
      cm_timer = rnd(cm_min, cm_max);
    end

    if (cm_done) begin
      if (cm_pending.size() == 0) begin
        fail("commit done without a commit");
      end else begin
        int k;
        k = cm_pending.pop_front();
        recs[k].cm_done = cycle;
        sol_busy[recs[k].sol] = 0;
        release_cycle.push_back(cycle);
        release_bank.push_back(recs[k].job.tbl_bank);
      end
    end

    // Each result releases its window's bank in the cycle of its commit done.
    if (win_done_valid) begin
      releases++;
      if (release_cycle.size() == 0) begin
        fail("bank released with no result sent");
      end else begin
        check("bank release cycle", cycle, release_cycle.pop_front());
        check("bank released", win_done_bank, release_bank.pop_front());
      end
    end

    if (free_valid) begin
      int k;
      k = -1;
      foreach (order[i]) begin
        if (recs[order[i]].job.ctx == free.ctx && recs[order[i]].freed < 0) begin
          k = order[i];
          break;
        end
      end
      if (k < 0) begin
        fail("ring free with no window to free");
      end else begin
        rec_t r;
        r = recs[k];
        recs[k].freed = cycle;
        check("free tag", free.exp_tag, r.job.exp_tag);
        check("free upto", free.upto,
              (int'(r.job.ring_base) + int'(r.job.commit) * int'(r.job.bpr)) % 128);
        if (r.ld_take >= 0 && (r.ld_done < 0 || r.ld_done >= cycle))
          fail("ring free before the load");
      end
    end

    // IDLE AND FIRST-PRIOR EVENTS FOR THIS CYCLE
    begin
      bit waiting;
      bit prep;
      bit prep_pg;
      bit prep_ld;
      bit prep_carry;
      bit engine_idle;
      int started;
      int finished;
      started = 0;
      finished = 0;
      waiting = 0;
      prep = 0;
      prep_pg = 0;
      prep_ld = 0;
      prep_carry = 0;
      foreach (order[i]) begin
        rec_t r;
        r = recs[order[i]];
        if (r.start >= 0 && r.start < cycle) started++;
        if (r.done >= 0 && r.done < cycle) finished++;
        if (r.push < cycle && (r.start < 0 || r.start >= cycle)) begin
          waiting = 1;
          if (r.appear >= 0 && r.appear <= cycle) begin
            prep = 1;
            prep_pg = r.pg_done >= 0 && r.pg_done < cycle;
            prep_carry = !r.job.flags.aborted && held_now(int'(r.job.ctx), int'(r.job.win_seq));
            prep_ld = (r.ld_take >= 0 && r.ld_take < cycle) && !st_valid;
          end
        end
      end
      engine_idle = (started > 0) && (started == finished) && !st_take;
      // The events are registered, so this cycle's are seen in the next one.
      if (check_idle) begin
        idle_prior_expected += pending_events[0];
        idle_ingest_expected += pending_events[1];
        idle_carry_expected += pending_events[2];
        first_prior_expected += pending_events[3];
        pending_events[0] = engine_idle && ((prep && !prep_pg && !prep_carry) ||
            (!prep && waiting && !struct_req && !struct_grant));
        pending_events[1] = engine_idle && prep && prep_pg && !prep_ld && !prep_carry;
        pending_events[2] = engine_idle && prep && prep_carry;
        pending_events[3] = first_push >= 0 && first_push < cycle &&
            (first_pg_done < 0 || first_pg_done >= cycle);
        idle_prior_seen += events.idle_prior;
        idle_ingest_seen += events.idle_ingest;
        idle_carry_seen += events.idle_carry;
        first_prior_seen += events.first_prior;
      end
      if (prep && prep_carry) carry_holds++;
      begin
        int n;
        n = 0;
        foreach (sol_busy[s]) n += sol_busy[s];
        if (n > sol_max) sol_max = n;
      end
    end

    // STRUCTURAL GRANT
    begin
      bit quiet;
      quiet = pg_key < 0 && ld_key < 0 && eng_mode == EngIdle && cm_pending.size() == 0;
      foreach (order[i]) begin
        rec_t r;
        r = recs[order[i]];
        if (r.appear >= 0 && (r.cm_done < 0 || r.cm_done >= cycle)) quiet = 0;
      end
      if (struct_grant) begin
        grants++;
        if (!quiet) fail("structural grant with a window in flight");
      end
      if (struct_req && !struct_grant && quiet) begin
        if (++struct_quiet > 6) fail("structural grant withheld after the drain");
      end else begin
        struct_quiet = 0;
      end
    end

    // NEXT CYCLE: INGEST AND HOST
    struct_req_prev = struct_req;
    if (struct_rate > 0) begin
      if (struct_req) begin
        if (struct_timer > 0) struct_timer--;
        else struct_req <= 0;
      end else if (rnd(0, 9999) < struct_rate) begin
        struct_req <= 1;
        struct_timer = rnd(struct_min, struct_max);
      end
    end
    if (!job_valid || job_ready) begin
      int c;
      c = rnd(0, NumCtx - 1);
      if (offered_jobs < jobs_to_send && rnd(
              0, 99
          ) < job_rate && ctx_mask[c] && !chain_ahead(
              c
          )) begin
        job_valid <= 1;
        job_data  <= new_job(c);
        offered_jobs++;
      end else begin
        job_valid <= 0;
      end
    end else if (offer_abort && abort[job_data.ctx] && !job_data.flags.aborted) begin
      job_data.flags.aborted <= 1;
      offer_aborts++;
    end
    for (int c = 0; c < NumCtx; c++) abort[c] <= (rnd(0, 9999) < abort_rate);
    for (int i = HeldHistory - 1; i > 0; i--) begin
      held_wait_q[i] = held_wait_q[i-1];
      held_seq_q[i]  = held_seq_q[i-1];
    end
    held_wait_q[0] = carry_wait;
    held_seq_q[0]  = carry_seq;
    for (int c = 0; c < NumCtx; c++) begin
      carry_seq[c] <= SeqW'(next_seq[c] - 1);
      if (carry_walk[c]) begin
        int target;
        target = walk_target(c);
        carry_wait[c] <= (target >= 0);
        if (target >= 0) carry_seq[c] <= SeqW'(target);
        if (abort[c]) walk_from[c] = next_seq[c];
      end else if (carry_chain[c]) carry_wait[c] <= chain_ahead(c);
      else if (!random_carry) carry_wait[c] <= 0;
      else if (rnd(0, 399) == 0) carry_wait[c] <= !carry_wait[c];
    end

    // PRIOR GENERATOR
    pg_done <= 0;
    if (pg_key >= 0 && !pg_take) begin
      if (pg_timer > 0) begin
        pg_timer--;
      end else begin
        pg_done   <= 1;
        pg_parity <= recs[pg_key].pg_parity;
        recs[pg_key].pg_done = cycle + 1;
        if (first_pg_done < 0) first_pg_done = cycle + 1;
        pg_key = -1;
      end
    end
    pg_ready <= (pg_key < 0) && (rnd(0, 99) < ready_rate);

    // DETECTOR LOADER
    loaded   <= 0;
    if (ld_key >= 0 && !ld_take && !(ld_hold_out && !ld_cancel_out)) begin
      if (ld_timer > 0) begin
        ld_timer--;
      end else begin
        loaded <= 1;
        recs[ld_key].ld_done = cycle + 1;
        ld_key = -1;
      end
    end
    ld_ready   <= (ld_key < 0) && (rnd(0, 99) < ready_rate);

    // ENGINE
    // It takes a start when idle or in the cycle its export sweep begins; otherwise it exports
    // alone and a later start runs a load-only sweep.
    done_valid <= 0;
    if (st_take) begin
      int k;
      k = key_of(st_job);
      eng_queue.push_back(k);
      if (eng_mode == EngIdle) begin
        eng_cur   = k;
        eng_mode  = EngLoad;
        eng_timer = rnd(sweep_min, sweep_max);
      end else begin
        eng_next  = k;
        eng_mode  = EngSweep;
        eng_timer = rnd(sweep_min, sweep_max);
      end
    end else begin
      case (eng_mode)
        EngLoad: begin
          if (eng_timer > 0) eng_timer--;
          else if (filled(eng_cur) || recs[eng_cur].layout_error) begin
            eng_mode  = EngDecode;
            eng_timer = decode_time(eng_cur);
          end
        end
        EngDecode: begin
          if (eng_timer > 0) eng_timer--;
          else begin
            eng_mode  = EngExport;
            eng_timer = rnd(sweep_min, sweep_max);
          end
        end
        EngSweep: begin
          if (eng_timer > 0) eng_timer--;
          else begin
            // the next window then waits for its detectors as after a load sweep
            done_valid <= 1;
            done_sum   <= dec_sum_t'({$urandom, $urandom});
            eng_cur   = eng_next;
            eng_next  = -1;
            eng_mode  = EngLoad;
            eng_timer = 0;
          end
        end
        EngExport: begin
          if (eng_timer > 0) eng_timer--;
          else begin
            done_valid <= 1;
            done_sum   <= dec_sum_t'({$urandom, $urandom});
            eng_cur  = -1;
            eng_mode = EngIdle;
          end
        end
        default: ;
      endcase
    end
    st_ready <= (eng_mode == EngIdle) || (eng_mode == EngDecode && eng_timer == 0);

    // COMMIT
    cm_done  <= 0;
    if (cm_key >= 0 && !cm_take) begin
      if (cm_timer > 0) cm_timer--;
      else begin
        cm_done <= 1;
        cm_key = -1;
      end
    end
    cm_ready <= (cm_key < 0) && !cm_take && (rnd(0, 99) < ready_rate);
  endtask

  function automatic bit all_committed();
    foreach (order[i]) if (recs[order[i]].cm_done < 0) return 0;
    return 1;
  endfunction

  task automatic drain_and_check(input string phase);
    int guard;
    guard = 0;
    while (offered_jobs < jobs_to_send || job_valid || !all_committed() || pg_key >= 0 ||
           eng_mode != EngIdle) begin
      @(posedge clk);
      if (++guard > 400_000) begin
        fail($sformatf("%s: windows still in flight", phase));
        break;
      end
    end
    repeat (20) @(posedge clk);
    foreach (order[i]) begin
      rec_t r;
      r = recs[order[i]];
      if (r.cm_done < 0)
        fail($sformatf("%s: context %0d window %0d never committed", phase, r.job.ctx, r.job.win_seq
             ));
      if (r.freed < 0)
        fail($sformatf(
             "%s: context %0d window %0d ring never freed", phase, r.job.ctx, r.job.win_seq));
    end
    foreach (sol_busy[s])
      if (sol_busy[s]) fail($sformatf("%s: solution buffer %0d still held", phase, s));
    if (release_cycle.size() != 0)
      fail($sformatf("%s: %0d banks never released", phase, release_cycle.size()));
    if (check_idle) begin
      check({phase, ": idle cycles for priors"}, idle_prior_seen, idle_prior_expected);
      check({phase, ": idle cycles for detectors"}, idle_ingest_seen, idle_ingest_expected);
      check({phase, ": idle cycles for carries"}, idle_carry_seen, idle_carry_expected);
      check({phase, ": first prior latency"}, first_prior_seen, first_prior_expected);
    end
    $display(
        "%s: %0d windows, %0d overlapped starts, %0d aborted, %0d skipped, %0d solution buffers at most, idle %0d/%0d/%0d, first prior %0d, %0d grant cycles, %0d held windows",
        phase, order.size(), starts_with_overlap, aborted_starts, skipped_starts, sol_max,
        idle_prior_seen, idle_ingest_seen, idle_carry_seen, first_prior_seen, grants, held_appear);
  endtask

  task automatic reset_all(input bit keep_struct = 0);
    @(negedge clk);
    rst_n = 0;
    job_valid = 0;
    abort = '0;
    pg_ready = 0;
    pg_done = 0;
    ld_ready = 0;
    loaded = 0;
    st_ready = 0;
    done_valid = 0;
    cm_ready = 0;
    cm_done = 0;
    reset_env();
    if (!keep_struct) struct_req = 0;
    idle_prior_expected = 0;
    idle_ingest_expected = 0;
    idle_carry_expected = 0;
    idle_prior_seen = 0;
    idle_ingest_seen = 0;
    idle_carry_seen = 0;
    first_prior_expected = 0;
    first_prior_seen = 0;
    pending_events = '0;
    offered_jobs = 0;
    jobs_to_send = 0;
    foreach (next_seq[c]) next_seq[c] = 0;
    foreach (walk_from[c]) walk_from[c] = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    check("free valid in reset", free_valid, 0);
    check("prior start in reset", pg_valid, 0);
    check("decode start in reset", st_valid, 0);
    check("commit start in reset", cm_valid, 0);
    check("structural grant in reset", struct_grant, 0);
    check("bank release in reset", win_done_valid, 0);
    rst_n = 1;
  endtask

  // Reset while an update is granted, with the request kept, then a job in the first cycle.
  task automatic reset_mid_update();
    int guard;
    jobs_to_send = offered_jobs + 60;
    repeat (400) @(posedge clk);
    @(negedge clk);
    struct_req = 1;
    guard = 0;
    while (!struct_grant && guard < 20_000) begin
      @(negedge clk);
      guard++;
    end
    check("grant after the drain", struct_grant, 1);
    repeat (30) @(negedge clk);
    reset_all(1);
    job_valid = 1;
    job_data = new_job(1);
    offered_jobs = 1;
    jobs_to_send = 1;
    @(negedge clk);
    check("job taken in the first cycle", recs.exists(key_of(job_data)), 1);
    check("grant in the second cycle", struct_grant, 1);
    repeat (50) @(negedge clk);
    check("held window still waiting", recs[key_of(job_data)].appear, -1);
    struct_req = 0;
    @(negedge clk);
    check("grant ends after the request", struct_grant, 0);
    drain_and_check("reset in an update");
  endtask

  // One job on each context while a structural request holds admission, with budgets that
  // make the modular order of the four heads a cycle, then the request cleared. The first pick
  // has no earliest head to take.
  task automatic cyclic_deadlines();
    int free_before;
    free_before  = free_picks;
    random_carry = 0;
    repeat (4) @(negedge clk);
    struct_req = 1;
    budget = '{32'hFFFF_FF94, 32'h7FFF_FFF0, 32'h7FFF_FEB8, 32'h8000_0263};
    for (int c = 0; c < NumCtx; c++) begin
      job_valid = 1;
      job_data  = new_job(c);
      offered_jobs++;
      jobs_to_send = offered_jobs;
      @(negedge clk);
      while (!recs.exists(key_of(job_data))) @(negedge clk);
    end
    repeat (20) @(negedge clk);
    struct_req = 0;
    drain_and_check("cyclic deadlines");
    if (free_picks == free_before) fail("no pick among heads without an earliest deadline");
    random_carry = 1;
    budget = '{default: 2000};
  endtask

  task automatic run_phase(input string name, input int jobs);
    jobs_to_send += jobs;
    drain_and_check(name);
  endtask

  initial begin
    reset_all();

    // Steady traffic with every latency random.
    run_phase("steady", 300);

    // Fast engine, slow priors and loads: the engine waits, and the idle causes are counted.
    dec_min = 2;
    dec_max = 6;
    pg_max  = 120;
    ld_max  = 150;
    run_phase("slow preparation", 150);

    // Slow commit: all four solution buffers fill and the decode start waits for one.
    pg_max   = 10;
    ld_max   = 10;
    cm_min   = 80;
    cm_max   = 200;
    job_rate = 90;
    run_phase("slow commit", 120);
    check("all solution buffers used", sol_max, 4);

    // Budgets that reorder the contexts.
    cm_min   = 1;
    cm_max   = 40;
    job_rate = 60;
    budget   = '{40000, 500, 12000, 3000};
    run_phase("budgets", 300);

    // A context on a tight budget overtakes older windows of the others.
    budget = '{50000, 50000, 50000, 0};
    run_phase("tight budget", 200);
    if (overtakes_by_ctx[3] == 0) fail("the tight-budget context never overtook");

    // Equal deadlines everywhere: the lower context goes first.
    deadline_mode = DeadlineConstant;
    deadline_base = 32'h0001_2345;
    run_phase("equal deadlines", 200);
    if (ties == 0) fail("no pick between equal deadlines");

    // Deadlines that pass 2^32 during the phase.
    deadline_mode = DeadlineBudget;
    deadline_base = 32'hFFFF_FFFF - 32'(cycle) - 32'd8000;
    budget = '{3000, 100, 9000, 20000};
    run_phase("wrap-around", 300);
    if (wrapped_picks == 0) fail("no pick across the wrap of the deadline");
    deadline_base = 0;
    budget = '{default: 2000};
    cyclic_deadlines();

    // Context 0 has the tightest budget but waits for each window's carry: the others go first
    // meanwhile, and alone it leaves the engine idle for its carries.
    carry_chain = 4'b0001;
    random_carry = 0;
    budget = '{0, 3000, 3000, 3000};
    run_phase("carry wait", 200);
    if (carry_passes == 0) fail("no window went ahead of a context waiting for its carry");
    if (carry_holds == 0) fail("no detector load waited for its carry");
    if (held_loads == 0) fail("no load held its head for a carry");
    begin
      int idle_before;
      idle_before = idle_carry_seen;
      ctx_mask = 4'b0001;
      run_phase("carry wait alone", 40);
      if (idle_carry_seen == idle_before) fail("no idle cycle counted for a carry");
    end
    ctx_mask = '1;
    carry_chain = '0;
    random_carry = 1;
    budget = '{default: 2000};

    // Context 0 walks its carries with several windows formed ahead and slow commits: a job
    // behind the one the report names waits as well and goes after the other contexts.
    begin
      int passes_before;
      passes_before = carry_passes;
      carry_walk = 4'b0001;
      random_carry = 0;
      budget = '{0, 3000, 3000, 3000};
      cm_min = 40;
      cm_max = 200;
      job_rate = 70;
      first_rate = 10;
      run_phase("carry walk", 300);
      if (carry_passes == passes_before) fail("no window went ahead of a context on a carry walk");
      carry_walk = '0;
      random_carry = 1;
      budget = '{default: 2000};
      cm_min = 1;
      cm_max = 40;
      job_rate = 30;
      first_rate = 50;
    end

    // Structural requests of random length under traffic.
    cm_min = 1;
    cm_max = 40;
    job_rate = 30;
    struct_rate = 20;
    struct_min = 50;
    struct_max = 1500;
    run_phase("structural updates", 300);
    if (grants == 0 || held_appear == 0) fail("structural requests never granted or held a window");
    struct_rate = 0;
    reset_mid_update();

    // Host aborts and jobs formed aborted, with the idle accounting off.
    reset_all();
    check_idle = 0;
    cm_min = 1;
    cm_max = 40;
    dec_min = 5;
    dec_max = 80;
    job_rate = 60;
    ing_abort_rate = 5;
    abort_rate = 8;
    run_phase("aborts", 300);
    abort_rate = 800;
    run_phase("abort bursts", 200);

    // Aborts that meet a job offered and not yet taken, which the ingest flags aborted
    // before the take and the scheduler must report aborted.
    ing_abort_rate = 0;
    offer_abort = 1;
    job_rate = 90;
    dec_min = 40;
    dec_max = 200;
    abort_rate = 30;
    run_phase("aborts of offered jobs", 200);
    $display("%0d offered jobs flagged aborted before their take", offer_aborts);
    if (offer_aborts == 0) fail("no abort met a job offered and not taken");
    offer_abort = 0;
    dec_min = 5;
    dec_max = 80;
    job_rate = 60;
    ing_abort_rate = 5;

    // Windows stopped by a layout error finish before their fill, which context 0 holds for its
    // carry, and aborts land in that fill after the decode summary is in.
    ctx_mask = 4'b0001;
    carry_chain = 4'b0001;
    random_carry = 0;
    cm_min = 40;
    cm_max = 200;
    layout_error_rate = 70;
    abort_rate = 30;
    run_phase("aborts after a layout error", 200);
    if (late_cancels == 0) fail("no abort landed in the fill of a window ended by a layout error");
    ctx_mask = '1;
    carry_chain = '0;
    random_carry = 1;
    cm_min = 1;
    cm_max = 40;
    layout_error_rate = 0;

    // Reset in the middle of traffic, then traffic again from the first cycle.
    abort_rate = 0;
    ing_abort_rate = 0;
    jobs_to_send = offered_jobs + 100;
    repeat (3000) @(posedge clk);
    reset_all();
    check_idle = 1;
    run_phase("after reset", 150);

    if (releases == 0) fail("no bank was released");
    $display(
        "%0d checks, %0d cycles, %0d bank releases, %0d overtakes, %0d ties, %0d wrapped picks, %0d picks past a carry wait, %0d cycles of held loads, %0d fills cancelled after a layout error",
        checks, cycle, releases, overtakes, ties, wrapped_picks, carry_passes, carry_holds,
        late_cancels);
    if (errors != 0) $fatal(1, "FAIL tb_sched: %0d errors", errors);
    $display("PASS tb_sched");
    $finish;
  end

endmodule
