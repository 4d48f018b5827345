// Formal harness: the scheduler with two contexts of two jobs and bounded-latency neighbours.
module fv_sched
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx = 2,
    parameter int unsigned JobDepth = 2,
    parameter int unsigned MaxWait = 2,  // cycles a neighbour may hold ready low
    parameter int unsigned MaxBusy = 3,  // cycles a neighbour may take to answer
    parameter int unsigned StallBound = 8,  // cycles with work and no step
    parameter bit CheckDeadline = 1'b1,  // the deadline rule and the deadlines handed on
    parameter bit CheckProgress = 1'b1  // the stall bound, whose induction needs depth 12
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            job_valid,
    input logic                            job_ctx,
    input logic     [       3:0]           job_deadline,  // top bits of the deadline
    input logic                            job_aborted,
    input logic                            job_bank,
    input logic     [NumCtx-1:0]           carry_wait,
    input logic     [NumCtx-1:0][SeqW-1:0] carry_seq,
    input logic     [NumCtx-1:0]           abort,
    input logic                            struct_req,
    input logic                            pg_ready,
    input logic                            pg_done,
    input logic                            pg_parity,
    input logic                            ld_ready,
    input logic                            loaded,
    input logic                            st_ready,
    input logic                            dec_done,
    input dec_sum_t                        dec_sum,
    input logic                            cm_ready,
    input logic                            cm_done
);

  localparam int unsigned CountW = 4;

  // RESET ONCE AT THE START
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // DUT
  job_t             job;
  logic             job_ready;
  logic             grant;
  logic             win_done_valid;
  logic             win_done_bank;
  logic             pg_valid;
  job_t             pg_job;
  logic             pg_half;
  logic             ld_valid;
  job_t             ld_job;
  logic             ld_buf;
  logic             st_valid;
  job_t             st_job;
  logic             st_half;
  logic             st_buf;
  logic       [1:0] st_sol;
  logic             cm_valid;
  job_t             cm_job;
  dec_sum_t         cm_sum;
  logic       [1:0] cm_sol;
  logic             free_valid;
  ring_free_t       free;
  events_t          events;

  lbv_sched #(
      .NumCtx  (NumCtx),
      .JobDepth(JobDepth)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ing_sch_job_valid      (job_valid),
      .ing_sch_job_ready      (job_ready),
      .ing_sch_job            (job),
      .ing_sch_carry_wait     (carry_wait),
      .ing_sch_carry_seq      (carry_seq),
      .regs_sch_abort         (abort),
      .regs_sch_struct_req    (struct_req),
      .sch_regs_struct_grant  (grant),
      .sch_regs_win_done_valid(win_done_valid),
      .sch_regs_win_done_bank (win_done_bank),
      .sch_pg_start_valid     (pg_valid),
      .sch_pg_start_ready     (pg_ready),
      .sch_pg_start_job       (pg_job),
      .sch_pg_start_half      (pg_half),
      .pg_sch_done            (pg_done),
      .pg_sch_done_parity     (pg_parity),
      .sch_eng_load_valid     (ld_valid),
      .sch_eng_load_ready     (ld_ready),
      .sch_eng_load_job       (ld_job),
      .sch_eng_load_buf       (ld_buf),
      .eng_sch_loaded         (loaded),
      .sch_eng_start_valid    (st_valid),
      .sch_eng_start_ready    (st_ready),
      .sch_eng_start_job      (st_job),
      .sch_eng_start_half     (st_half),
      .sch_eng_start_buf      (st_buf),
      .sch_eng_start_sol      (st_sol),
      .eng_sch_done_valid     (dec_done),
      .eng_sch_done_sum       (dec_sum),
      .sch_cmt_start_valid    (cm_valid),
      .sch_cmt_start_ready    (cm_ready),
      .sch_cmt_start_job      (cm_job),
      .sch_cmt_start_sum      (cm_sum),
      .sch_cmt_start_sol      (cm_sol),
      .cmt_sch_done           (cm_done),
      .sch_ing_free_valid     (free_valid),
      .sch_ing_free           (free),
      .sch_regs_events        (events)
  );

  // TRANSFERS
  logic push;
  logic pg_take;
  logic ld_take;
  logic st_take;
  logic cm_take;
  logic pick;
  logic [$clog2(NumCtx)-1:0] pick_ctx;

  assign push = job_valid && job_ready;
  assign pg_take = pg_valid && pg_ready;
  assign ld_take = ld_valid && ld_ready;
  assign st_take = st_valid && st_ready;
  assign cm_take = cm_valid && cm_ready;
  assign pick = u_dut.pick;
  assign pick_ctx = u_dut.node[1].ctx;

  // BOOKKEEPING
  // Per context: jobs pushed, picked, started and committed, and the deadline of each job by
  // its sequence number modulo four. At most three jobs of a context are pushed and not started.
  logic [NumCtx-1:0][CountW-1:0] pushed_q;
  logic [NumCtx-1:0][CountW-1:0] pushed_d1_q;
  logic [NumCtx-1:0][CountW-1:0] pushed_d2_q;
  logic [NumCtx-1:0][CountW-1:0] picked_q;
  logic [NumCtx-1:0][CountW-1:0] started_q;
  logic [NumCtx-1:0][CountW-1:0] committed_q;
  logic [NumCtx-1:0][3:0][3:0] deadline_q;  // top four bits
  logic [CountW-1:0] decoding_q;  // started, not yet done
  logic [CountW-1:0] cm_open_q;  // commits taken, not yet done
  logic [CountW-1:0] picked_all;
  logic [CountW-1:0] started_all;
  logic [CountW-1:0] done_all_q;
  logic [CountW-1:0] cm_done_all_q;
  logic pg_busy_q;
  logic ld_busy_q;

  always @(*) begin
    picked_all  = '0;
    started_all = '0;
    for (int c = 0; c < NumCtx; c++) begin
      picked_all  = picked_all + picked_q[c];
      started_all = started_all + started_q[c];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q      <= '0;
      pushed_d1_q   <= '0;
      pushed_d2_q   <= '0;
      picked_q      <= '0;
      started_q     <= '0;
      committed_q   <= '0;
      deadline_q    <= '0;
      decoding_q    <= '0;
      cm_open_q     <= '0;
      done_all_q    <= '0;
      cm_done_all_q <= '0;
      pg_busy_q     <= 1'b0;
      ld_busy_q     <= 1'b0;
    end else begin
      pushed_d1_q <= pushed_q;
      pushed_d2_q <= pushed_d1_q;
      if (push) begin
        pushed_q[job_ctx] <= pushed_q[job_ctx] + 1'b1;
        deadline_q[job_ctx][pushed_q[job_ctx][1:0]] <= job_deadline;
      end
      if (pick) picked_q[pick_ctx] <= picked_q[pick_ctx] + 1'b1;
      if (st_take) started_q[st_job.ctx[0]] <= started_q[st_job.ctx[0]] + 1'b1;
      if (cm_take) committed_q[cm_job.ctx[0]] <= committed_q[cm_job.ctx[0]] + 1'b1;
      decoding_q <= decoding_q + CountW'(st_take) - CountW'(dec_done);
      cm_open_q  <= cm_open_q + CountW'(cm_take) - CountW'(cm_done);
      if (dec_done) done_all_q <= done_all_q + 1'b1;
      if (cm_done) cm_done_all_q <= cm_done_all_q + 1'b1;
      if (pg_take || pg_done) pg_busy_q <= pg_take;
      if (ld_take || loaded) ld_busy_q <= ld_take;
    end
  end

  // INGEST
  // Jobs of each context arrive in sequence. Deadlines are multiples of 2^28, so that ties,
  // the wrap and differences of exactly 2^31 all occur. Fields the scheduler only carries are
  // zero.

  always @(*) begin
    job = '0;
    job.ctx = CtxW'(job_ctx);
    job.win_seq = SeqW'(pushed_q[job_ctx]);
    job.deadline = {job_deadline, 28'd0};
    job.flags.aborted = job_aborted;
    job.tbl_bank = job_bank;
  end

  // A held job keeps every field but the aborted flag, which an abort of its context may
  // raise before the take, as the ingest does.
  logic job_hold_q;
  logic job_hold_abort_q;
  job_t job_held_q;
  job_t job_kept;
  job_t job_held_kept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_hold_q       <= 1'b0;
      job_hold_abort_q <= 1'b0;
      job_held_q       <= '0;
    end else begin
      job_hold_q       <= job_valid && !job_ready;
      job_hold_abort_q <= abort[job_ctx];
      job_held_q       <= job;
    end
  end

  always @(*) begin
    job_kept = job;
    job_kept.flags.aborted = 1'b0;
    job_held_kept = job_held_q;
    job_held_kept.flags.aborted = 1'b0;
  end

  always @(*) begin
    if (started && rst_n && job_hold_q) begin
      assume (job_valid && (job_kept == job_held_kept));
      assume (job_aborted || !job_held_q.flags.aborted);
      assume (!job_aborted || job_held_q.flags.aborted || job_hold_abort_q);
    end
  end

  // CARRY WAITS
  // As in the ingest: the report names a window, pushed or about to be, whose predecessor has
  // been pushed and has not started its commit. It is the oldest such window, so the head of
  // the context's queue lies from one window before it to two after it: the head cannot pass
  // the predecessor's commit, and a window after the named one is picked only once the one
  // before it has started its decode, which ends only after the carry.
  always @(*) begin
    if (started && rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        if (carry_wait[c]) begin
          assume (carry_seq[c] == SeqW'(CountW'(carry_seq[c])));
          assume (CountW'(carry_seq[c] - committed_q[c]) != '0);
          assume (CountW'(carry_seq[c] - committed_q[c]) <= CountW'(pushed_q[c] - committed_q[c]));
          assume (CountW'(picked_q[c] + 1'b1 - carry_seq[c]) <= CountW'(3));
        end
      end
    end
  end

  // NEIGHBOURS
  // Each takes its start within MaxWait cycles and answers within MaxBusy cycles. The engine
  // holds at most two decodes and the commit unit one commit.
  logic [3:0] pg_wait_q;
  logic [3:0] ld_wait_q;
  logic [3:0] st_wait_q;
  logic [3:0] cm_wait_q;
  logic [3:0] pg_age_q;
  logic [3:0] ld_age_q;
  logic       ld_hold_q;  // the loader's head was held in the cycle before
  logic [3:0] dec_age_q;
  logic [3:0] cm_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pg_wait_q <= '0;
      ld_wait_q <= '0;
      st_wait_q <= '0;
      cm_wait_q <= '0;
      pg_age_q  <= '0;
      ld_age_q  <= '0;
      ld_hold_q <= 1'b0;
      dec_age_q <= '0;
      cm_age_q  <= '0;
    end else begin
      pg_wait_q <= (pg_valid && !pg_ready) ? pg_wait_q + 1'b1 : '0;
      ld_wait_q <= (ld_valid && !ld_ready) ? ld_wait_q + 1'b1 : '0;
      st_wait_q <= (st_valid && !st_ready) ? st_wait_q + 1'b1 : '0;
      cm_wait_q <= (cm_valid && !cm_ready) ? cm_wait_q + 1'b1 : '0;
      pg_age_q  <= (pg_busy_q && !pg_done) ? pg_age_q + 1'b1 : '0;
      // A held load does not age: the loader ends it only after the carry or a cancel.
      ld_age_q  <= (ld_busy_q && !loaded) ? ld_age_q + 4'(!u_dut.sch_eng_load_hold) : '0;
      ld_hold_q <= u_dut.sch_eng_load_hold;
      dec_age_q <= ((decoding_q != '0) && !dec_done) ? dec_age_q + 1'b1 : '0;
      cm_age_q  <= ((cm_open_q != '0) && !cm_done) ? cm_age_q + 1'b1 : '0;
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      assume (!pg_ready || !pg_busy_q);
      assume (!ld_ready || !ld_busy_q);
      assume (!st_ready || (decoding_q < 2));
      assume (!cm_ready || (cm_open_q == '0));
      assume (!pg_done || pg_busy_q);
      assume (!loaded || ld_busy_q);
      assume (!loaded || !ld_hold_q);
      assume (!dec_done || (decoding_q != '0));
      assume (!cm_done || (cm_open_q != '0));
      if (pg_wait_q >= 4'(MaxWait) && !pg_busy_q) assume (pg_ready);
      if (ld_wait_q >= 4'(MaxWait) && !ld_busy_q) assume (ld_ready);
      if (st_wait_q >= 4'(MaxWait) && (decoding_q == '0)) assume (st_ready);
      if (cm_wait_q >= 4'(MaxWait) && (cm_open_q == '0)) assume (cm_ready);
      if (pg_age_q >= 4'(MaxBusy)) assume (pg_done);
      if (ld_age_q >= 4'(MaxBusy)) assume (loaded);
      if (dec_age_q >= 4'(MaxBusy)) assume (dec_done);
      if (cm_age_q >= 4'(MaxBusy)) assume (cm_done);
    end
  end

  // PROGRESS
  // Cycles in which work is left, admission is open and nothing moves.
  logic       work;
  logic       step;
  logic [4:0] stall_q;

  assign work = (pushed_q != committed_q) || (cm_open_q != '0);
  assign step = pick || pg_take || pg_done || ld_take || loaded || st_take || dec_done ||
                cm_take || cm_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else if (work && !step && !struct_req && !grant) begin
      if (stall_q != '1) stall_q <= stall_q + 1'b1;
    end else begin
      stall_q <= '0;
    end
  end

  // DEADLINE RULE
  // With every deadline a multiple of 2^28, comparing the top four bits modulo 16 gives the
  // same order as comparing the deadlines modulo 2^32.
  function automatic logic earlier(input logic [3:0] a, input logic [3:0] b);
    logic [3:0] distance;
    distance = a - b;
    return distance[3];
  endfunction

  // A head waits for its carry when the wait names it or an earlier window, because no job
  // here starts an experiment. The pick sees that a cycle late.
  logic [NumCtx-1:0] head_held;
  logic [NumCtx-1:0] head_held_d1_q;

  always @(*) begin
    for (int c = 0; c < NumCtx; c++) begin
      head_held[c] = carry_wait[c] && (CountW'(picked_q[c] - carry_seq[c]) <= CountW'(2));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_held_d1_q <= '0;
    else head_held_d1_q <= head_held;
  end

  logic [3:0] pick_deadline;
  logic       pick_passes;  // a waiting head of another context goes before the pick
  logic       pick_held_first;  // the pick waits for its carry and another head does not

  always @(*) begin
    pick_deadline   = deadline_q[pick_ctx][picked_q[pick_ctx][1:0]];
    pick_passes     = 1'b0;
    pick_held_first = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      logic [3:0] other;
      other = deadline_q[c][picked_q[c][1:0]];
      if ((c != int'(pick_ctx)) && (picked_q[c] != pushed_d2_q[c]) &&
          head_held_d1_q[pick_ctx] && !head_held_d1_q[c]) begin
        pick_held_first = 1'b1;
      end
      if ((c != int'(pick_ctx)) && (picked_q[c] != pushed_d2_q[c]) &&
          (head_held_d1_q[c] == head_held_d1_q[pick_ctx]) && ((earlier(
              other, pick_deadline
          ) && !earlier(
              pick_deadline, other
          )) || ((earlier(
              other, pick_deadline
          ) == earlier(
              pick_deadline, other
          )) && (c < int'(pick_ctx))))) begin
        pick_passes = 1'b1;
      end
    end
  end

  // A decode start taken while its load's head waits for the carry
  logic st_held;

  assign st_held = st_take && u_dut.sch_eng_load_hold;

  // INVARIANTS
  // The queue pointers, the queued entries and the job RAM, the job in preparation and the
  // solution slots, each tied to the counts above, make the properties inductive. They read
  // the pops rather than the picks, so they hold whatever the pick's latency.
  localparam int unsigned PtrW = (JobDepth > 1) ? $clog2(JobDepth) : 1;
  localparam int unsigned TagW = PtrW + 2;
  localparam int unsigned SolBufs = 4;

  logic [NumCtx-1:0][CountW-1:0] popped_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) popped_q <= '0;
    else if (u_dut.pop) popped_q[u_dut.pop_ctx] <= popped_q[u_dut.pop_ctx] + 1'b1;
  end

  job_t [NumCtx-1:0][JobDepth-1:0] ram_job;
  logic [NumCtx-1:0][CountW-1:0] slot_count;
  logic [SolBufs-1:0][CountW-1:0] slot_seq;
  logic [SolBufs-1:0] slot_live;

  always @(*) begin
    for (int c = 0; c < NumCtx; c++) begin
      for (int e = 0; e < JobDepth; e++) ram_job[c][e] = u_dut.u_job_ram.g_flops.mem[c*JobDepth+e];
    end
    slot_count = '0;
    for (int k = 0; k < SolBufs; k++) begin
      logic [1:0] slot;
      logic ctx;
      slot = 2'(u_dut.cmt_ptr_q + 3'(k));
      ctx = u_dut.slot_job_q[slot].ctx[0];
      slot_live[k] = 3'(k) < 3'(u_dut.alloc_ptr_q - u_dut.cmt_ptr_q);
      slot_seq[k] = committed_q[ctx] + slot_count[ctx];
      if (slot_live[k]) slot_count[ctx] = slot_count[ctx] + 1'b1;
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        assert (u_dut.wr_ptr_q[c] == pushed_q[c][PtrW:0]);
        assert (u_dut.rd_ptr_q[c] == popped_q[c][PtrW:0]);
        assert (CountW'(pushed_q[c] - popped_q[c]) <= CountW'(JobDepth));
        assert (CountW'(pushed_q[c] - pushed_d1_q[c]) <= CountW'(1));
        assert (CountW'(pushed_d1_q[c] - pushed_d2_q[c]) <= CountW'(1));
        assert (CountW'(pushed_d2_q[c] - popped_q[c]) <= CountW'(JobDepth));
        assert (CountW'(picked_q[c] - popped_q[c]) ==
                CountW'(u_dut.pick_valid_q && (u_dut.pick_ctx_q == 1'(c))));
        assert (CountW'(popped_q[c] - started_q[c]) ==
                CountW'(u_dut.prep_valid_q && (u_dut.prep_ctx_q == 1'(c))));
        assert (CountW'(started_q[c] - committed_q[c]) == slot_count[c]);
        if (pushed_q[c] != popped_q[c]) begin
          assert (u_dut.head_tag_q[c] == popped_q[c][TagW-1:0]);
          assert (u_dut.head_deadline_q[c] == {deadline_q[c][popped_q[c][1:0]], 28'd0});
          assert (!u_dut.head_first_q[c]);
        end
        for (int k = 0; k < JobDepth; k++) begin
          logic [CountW-1:0] seq;
          seq = popped_q[c] + CountW'(k);
          if (CountW'(k) < CountW'(pushed_q[c] - popped_q[c])) begin
            assert (u_dut.entry_tag_q[c][seq[PtrW-1:0]] == seq[TagW-1:0]);
            assert (!u_dut.entry_first_q[c][seq[PtrW-1:0]]);
            assert (u_dut.entry_deadline_q[c][seq[PtrW-1:0]] == {deadline_q[c][seq[1:0]], 28'd0});
            assert (ram_job[c][seq[PtrW-1:0]].win_seq == SeqW'(seq));
            assert (ram_job[c][seq[PtrW-1:0]].ctx == CtxW'(c));
            assert (ram_job[c][seq[PtrW-1:0]].deadline == {deadline_q[c][seq[1:0]], 28'd0});
          end
        end
      end
      assert (!(u_dut.pick_valid_q && u_dut.prep_valid_q));
      if (u_dut.prep_valid_q) begin
        assert (u_dut.job_rd.win_seq == SeqW'(started_q[u_dut.prep_ctx_q]));
        assert (u_dut.job_rd.ctx == CtxW'(u_dut.prep_ctx_q));
        assert (u_dut.job_rd.deadline ==
                {deadline_q[u_dut.prep_ctx_q][started_q[u_dut.prep_ctx_q][1:0]], 28'd0});
        assert (u_dut.prep_tag_q == started_q[u_dut.prep_ctx_q][TagW-1:0]);
      end
      assert (pg_busy_q == (u_dut.pg_sent_q && !u_dut.pg_done_q));
      assert (ld_busy_q == u_dut.ld_busy_q);
      if (pg_busy_q) assert (u_dut.prep_valid_q);
      if (u_dut.prep_valid_q && u_dut.prep_skip_q) begin
        assert (u_dut.pg_done_q && !u_dut.pg_sent_q && !u_dut.ld_sent_q);
      end
      // A skipped job frees its ring only once the loader no longer holds a job of its context.
      if (u_dut.prep_valid_q && u_dut.prep_skip_q && u_dut.freed_q) begin
        assert (!(u_dut.ld_busy_q && (u_dut.ld_ctx_q == u_dut.prep_ctx_q)));
      end
      if (u_dut.prep_valid_q && !u_dut.prep_skip_q) begin
        assert (!u_dut.pg_done_q || u_dut.pg_sent_q);
      end
      // The loader holds the job in preparation once it was sent, and a started job otherwise.
      if (u_dut.prep_valid_q && !u_dut.prep_skip_q && u_dut.ld_sent_q) begin
        assert (u_dut.ld_ctx_q == u_dut.prep_ctx_q);
        assert (u_dut.ld_tag_q == u_dut.prep_tag_q);
        assert (!u_dut.ld_started_q);
      end else if (u_dut.ld_busy_q) begin
        assert (u_dut.ld_started_q);
      end
      // No other job of its context starts while the loader holds a started job, so its load
      // is held only while the job before it has not committed.
      if (u_dut.ld_busy_q && u_dut.ld_started_q) begin
        assert (u_dut.ld_tag_q == TagW'(started_q[u_dut.ld_ctx_q] - 1'b1));
        // its solution slot is not yet committed and holds its job
        assert (3'(2'(u_dut.ld_slot_q - u_dut.cmt_ptr_q[1:0])) < 3'(u_dut.alloc_ptr_q - u_dut.cmt_ptr_q));
        assert (u_dut.slot_job_q[u_dut.ld_slot_q].ctx == CtxW'(u_dut.ld_ctx_q));
        assert (u_dut.slot_job_q[u_dut.ld_slot_q].win_seq ==
                SeqW'(CountW'(started_q[u_dut.ld_ctx_q] - 1'b1)));
      end
      assert (3'(u_dut.cmt_ptr_q - u_dut.free_ptr_q) <= 3'(u_dut.done_ptr_q - u_dut.free_ptr_q));
      assert (3'(u_dut.done_ptr_q - u_dut.free_ptr_q) <= 3'(u_dut.alloc_ptr_q - u_dut.free_ptr_q));
      assert (3'(u_dut.alloc_ptr_q - u_dut.free_ptr_q) <= 3'(SolBufs));
      assert (decoding_q == CountW'(3'(u_dut.alloc_ptr_q - u_dut.done_ptr_q)));
      assert (cm_open_q == CountW'(3'(u_dut.cmt_ptr_q - u_dut.free_ptr_q)));
      assert (decoding_q <= CountW'(2));
      assert (cm_open_q <= CountW'(1));
      assert (CountW'(started_all - cm_done_all_q) == CountW'(3'(u_dut.alloc_ptr_q - u_dut.free_ptr_q)));
      for (int k = 0; k < SolBufs; k++) begin
        if (slot_live[k]) begin
          assert (u_dut.slot_job_q[2'(u_dut.cmt_ptr_q + 3'(k))].win_seq == SeqW'(slot_seq[k]));
          assert (u_dut.slot_job_q[2'(u_dut.cmt_ptr_q + 3'(k))].ctx[CtxW-1:1] == '0);
        end
      end
    end
  end

  // PROPERTIES
  logic drained;
  assign drained = (picked_all == started_all) && (started_all == cm_done_all_q) &&
                   (cm_open_q == '0) && (decoding_q == '0) && !pg_busy_q && !ld_busy_q;

  logic req_drained_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_drained_q <= 1'b0;
    else req_drained_q <= struct_req && drained && !pick;
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        // nothing is handed on before it arrives, or twice
        assert (CountW'(pushed_q[c] - picked_q[c]) <= CountW'(JobDepth));
        assert (CountW'(picked_q[c] - started_q[c]) <= CountW'(1));
        assert (CountW'(started_q[c] - committed_q[c]) <= CountW'(4));
      end
      // every context's windows leave in order, and each is the job that was pushed
      if (st_take) begin
        assert (st_job.win_seq == SeqW'(started_q[st_job.ctx[0]]));
        if (CheckDeadline) begin
          assert (st_job.deadline ==
                  {deadline_q[st_job.ctx[0]][started_q[st_job.ctx[0]][1:0]], 28'd0});
        end
      end
      if (cm_take) assert (cm_job.win_seq == SeqW'(committed_q[cm_job.ctx[0]]));
      // the pick is a waiting job, and no other context's waiting job has an earlier deadline
      if (pick) begin
        assert (picked_q[pick_ctx] != pushed_q[pick_ctx]);
        if (CheckDeadline) assert (!pick_passes);
        if (CheckDeadline) assert (!pick_held_first);
      end
      // no admission during a structural update, and the grant only with nothing in flight
      if (struct_req || grant) assert (!pick);
      if (grant) assert (drained);
      if (grant) assert (!pg_valid && !ld_valid && !st_valid && !cm_valid);
      if (req_drained_q && struct_req) assert (grant);
      // progress
      if (CheckProgress) assert (stall_q < 5'(StallBound));
      // reachability
      cover (cm_take && (committed_q[1] == 2) && (committed_q[0] == 2));
      cover (pick && (pushed_d2_q[0] != picked_q[0]) && (pushed_d2_q[1] != picked_q[1]) &&
             (pick_ctx == 1'b1));
      cover (grant && (pushed_q[0] != picked_q[0]));
      cover (st_held);
      cover (pick && head_held_d1_q[0] && (pick_ctx == 1'b1) && earlier(
          deadline_q[0][picked_q[0][1:0]], deadline_q[1][picked_q[1][1:0]]
      ));
    end
  end

endmodule
