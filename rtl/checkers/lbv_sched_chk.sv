// Assertions for the scheduler: handshakes, queue and buffer bounds, and per-context order.
module lbv_sched_chk
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx = 8,
    parameter int unsigned JobDepth = 4,
    localparam int unsigned PtrW = (JobDepth > 1) ? $clog2(JobDepth) : 1,
    localparam int unsigned TagW = PtrW + 2
) (
    input logic clk,
    input logic rst_n,
    input logic ing_sch_job_valid,
    input logic ing_sch_job_ready,
    input job_t ing_sch_job,
    input logic [NumCtx-1:0] ing_sch_carry_wait,
    input logic [NumCtx-1:0][SeqW-1:0] ing_sch_carry_seq,
    input logic sch_pg_start_valid,
    input logic sch_pg_start_ready,
    input job_t sch_pg_start_job,
    input logic sch_pg_start_half,
    input logic pg_sch_done,
    input logic sch_eng_load_valid,
    input logic sch_eng_load_ready,
    input job_t sch_eng_load_job,
    input logic sch_eng_load_buf,
    input logic sch_eng_load_hold,
    input logic sch_eng_load_cancel,
    input logic eng_sch_loaded,
    input logic sch_eng_start_valid,
    input logic sch_eng_start_ready,
    input job_t sch_eng_start_job,
    input logic sch_eng_start_half,
    input logic sch_eng_start_buf,
    input logic [1:0] sch_eng_start_sol,
    input logic eng_sch_done_valid,
    input logic sch_cmt_start_valid,
    input logic sch_cmt_start_ready,
    input job_t sch_cmt_start_job,
    input dec_sum_t sch_cmt_start_sum,
    input logic [1:0] sch_cmt_start_sol,
    input logic cmt_sch_done,
    input logic sch_ing_free_valid,
    input logic prep_valid_q,
    input logic pg_sent_q,
    input logic pg_done_q,
    input logic ld_sent_q,
    input logic ld_busy_q,
    input logic prep_skip_q,
    input logic prep_aborted_q,
    input logic freed_q,
    input logic free_fire,
    input logic [2:0] alloc_ptr_q,
    input logic [2:0] done_ptr_q,
    input logic [2:0] cmt_ptr_q,
    input logic [2:0] free_ptr_q,
    input logic [NumCtx-1:0] queue_empty,
    input logic [NumCtx-1:0] queue_full,
    input logic pop,
    input logic [$clog2(NumCtx)-1:0] pop_ctx,
    input logic pick,
    input logic pick_valid_q,
    input logic regs_sch_struct_req,
    input logic sch_regs_struct_grant,
    input logic sch_regs_win_done_valid,
    input logic [$clog2(NumCtx)-1:0] pick_ctx,
    input logic [NumCtx-1:0] head_valid,
    input logic [NumCtx-1:0] head_held,
    input logic [NumCtx-1:0][DeadlineW-1:0] head_deadline,
    input logic [NumCtx-1:0][TagW-1:0] head_tag,
    input logic [NumCtx-1:0][PtrW:0] wr_ptr_q,
    input logic [NumCtx-1:0][PtrW:0] rd_ptr_q,
    input logic [NumCtx-1:0][JobDepth-1:0][TagW-1:0] entry_tag_q,
    input logic [NumCtx-1:0][JobDepth-1:0][DeadlineW-1:0] entry_deadline_q,
    input job_t job_rd,
    input logic ld_started_q,
    input logic [$clog2(NumCtx)-1:0] ld_ctx_q,
    input logic [TagW-1:0] ld_tag_q,
    input logic [$clog2(NumCtx)-1:0] prep_ctx_q,
    input logic [TagW-1:0] prep_tag_q
);

  // HEADS AS THE PICK SEES THEM
  // The pick compares the heads of the cycle before.
  logic [NumCtx-1:0] head_valid_q;
  logic [NumCtx-1:0] head_held_q;
  logic [NumCtx-1:0][DeadlineW-1:0] head_deadline_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
    end else begin
      head_valid_q <= head_valid;
    end
  end

  always_ff @(posedge clk) begin
    head_held_q     <= head_held;
    head_deadline_q <= head_deadline;
  end

  // OFFERS HOLD UNTIL TAKEN
  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_pg_start_valid && !sch_pg_start_ready |=>
                   sch_pg_start_valid && $stable(
      sch_pg_start_job
  ) && $stable(
      sch_pg_start_half
  ))
  else $error("prior start withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_eng_load_valid && !sch_eng_load_ready |=>
                   sch_eng_load_valid && $stable(
      sch_eng_load_job
  ) && $stable(
      sch_eng_load_buf
  ))
  else $error("detector load withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_eng_start_valid && !sch_eng_start_ready |=>
                   sch_eng_start_valid && $stable(
      sch_eng_start_job
  ) && $stable(
      sch_eng_start_half
  ) && $stable(
      sch_eng_start_buf
  ) && $stable(
      sch_eng_start_sol
  ))
  else $error("decode start withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_cmt_start_valid && !sch_cmt_start_ready |=>
                   sch_cmt_start_valid && $stable(
      sch_cmt_start_job
  ) && $stable(
      sch_cmt_start_sum
  ) && $stable(
      sch_cmt_start_sol
  ))
  else $error("commit start withdrawn or changed");

  // QUEUES
  assert property (@(posedge clk) disable iff (!rst_n)
                   ing_sch_job_valid && ing_sch_job_ready |-> !queue_full[ing_sch_job.ctx[$clog2(
      NumCtx
  )-1:0]])
  else $error("job pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !queue_empty[pop_ctx])
  else $error("job popped from an empty queue");

  // PREPARATION
  assert property (@(posedge clk) disable iff (!rst_n) pg_sch_done |-> prep_valid_q && pg_sent_q && !pg_done_q)
  else $error("prior done without a prior start");

  assert property (@(posedge clk) disable iff (!rst_n) eng_sch_loaded |-> ld_busy_q)
  else $error("detector load done without a load");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_eng_start_valid && sch_eng_start_ready && prep_skip_q |-> freed_q)
  else $error("skipped job started before its ring free was sent");

  // The job in preparation offers its load only when the loader's job, if
  // any, has started, so the loader's jobs keep the order of the decodes.
  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_eng_load_valid && sch_eng_load_ready |-> !ld_busy_q || eng_sch_loaded)
  else $error("detector load taken while the loader holds a job");

  assert property (@(posedge clk) disable iff (!rst_n) sch_ing_free_valid |-> $past(free_fire))
  else $error("ring free without a load");

  // SOLUTION BUFFERS: decode start, engine done, commit start and commit done in that order
  assert property (@(posedge clk) disable iff (!rst_n) 3'(alloc_ptr_q - free_ptr_q) <= 3'd4)
  else $error("more than four solution buffers allocated");

  assert property (@(posedge clk) disable iff (!rst_n) eng_sch_done_valid |-> alloc_ptr_q != done_ptr_q)
  else $error("decode done with no decode in flight");

  assert property (@(posedge clk) disable iff (!rst_n) sch_cmt_start_valid |-> cmt_ptr_q != done_ptr_q)
  else $error("commit offered before its decode finished");

  assert property (@(posedge clk) disable iff (!rst_n) cmt_sch_done |-> cmt_ptr_q != free_ptr_q)
  else $error("commit done with no commit in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_eng_start_valid |-> sch_eng_start_sol == alloc_ptr_q[1:0])
  else $error("decode start names a buffer out of turn");

  // BANK RELEASE
  // The commit's done follows the last beat of the result by one cycle, and the bank is free
  // from that cycle on, so the release goes out in the cycle of the done.
  assert property (@(posedge clk) disable iff (!rst_n) sch_regs_win_done_valid |-> cmt_sch_done)
  else $error("bank released without a result");

  assert property (@(posedge clk) disable iff (!rst_n) cmt_sch_done |-> sch_regs_win_done_valid)
  else $error("result sent without a bank release in its cycle");

  // STRUCTURAL UPDATE
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_sch_struct_req || sch_regs_struct_grant |-> !pick)
  else $error("window admitted during a structural update");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_regs_struct_grant |->
                   !pick_valid_q && !prep_valid_q && (alloc_ptr_q == free_ptr_q))
  else $error("structural grant with a window in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_regs_struct_grant |->
                   !sch_pg_start_valid && !sch_eng_load_valid && !sch_eng_start_valid &&
                   !sch_cmt_start_valid)
  else $error("window started during a structural grant");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !regs_sch_struct_req |=> !sch_regs_struct_grant)
  else $error("structural grant without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_sch_struct_req && !pick_valid_q && !prep_valid_q &&
                   (alloc_ptr_q == free_ptr_q) |=> sch_regs_struct_grant)
  else $error("structural grant withheld after the drain");

  // DEADLINE ORDER
  // A head that waits for its carry goes after every head that does not. Within the pick's
  // class the order holds only when one head (an anchor) has every other within the 2^31 cycles
  // after it, (d - anchor) mod 2^32 < 2^31. The pick then has no strictly earlier head and no
  // equal deadline of a lower context. Otherwise the modular order is a cycle or a tie at 2^31,
  // no earliest head exists, and the pick is free.
  function automatic logic earlier(input logic [DeadlineW-1:0] a, input logic [DeadlineW-1:0] b);
    logic [DeadlineW-1:0] distance;
    distance = a - b;
    return distance[DeadlineW-1];
  endfunction

  logic [NumCtx-1:0] peer;  // waiting heads of the pick's class
  logic [NumCtx-1:0] anchor;
  logic ordered;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      peer[c] = head_valid_q[c] && (head_held_q[c] == head_held_q[pick_ctx]);
    end
    for (int c = 0; c < NumCtx; c++) begin
      anchor[c] = peer[c];
      for (int d = 0; d < NumCtx; d++) begin
        if (peer[d] && earlier(head_deadline_q[d], head_deadline_q[c])) anchor[c] = 1'b0;
      end
    end
  end

  assign ordered = |anchor;

  assert property (@(posedge clk) disable iff (!rst_n) pick |-> head_valid_q[pick_ctx])
  else $error("pick of a context with no waiting job");

  for (genvar c = 0; c < NumCtx; c++) begin : g_deadline
    logic first;
    assign first = earlier(head_deadline_q[c], head_deadline_q[pick_ctx]);

    assert property (@(posedge clk) disable iff (!rst_n)
                     pick && head_valid_q[c] && (pick_ctx != c) |->
                     !(head_held_q[pick_ctx] && !head_held_q[c]))
    else $error("context %0d passed over by a head that waits for its carry", c);

    assert property (@(posedge clk) disable iff (!rst_n)
                     pick && ordered && head_valid_q[c] && (pick_ctx != c) &&
                     (head_held_q[c] == head_held_q[pick_ctx]) |->
                     !first && !((head_deadline_q[c] == head_deadline_q[pick_ctx]) &&
                                 (c < pick_ctx)))
    else $error("context %0d passed over with an earlier deadline", c);
  end : g_deadline

  // CARRY BEFORE DETECTORS
  // The head of a load stays held while the ingest reports its job waiting,
  // unless the load is cancelled.
  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_eng_load_valid && sch_eng_load_ready && !prep_aborted_q &&
                   ing_sch_carry_wait[sch_eng_load_job.ctx] &&
                   (ing_sch_carry_seq[sch_eng_load_job.ctx] == sch_eng_load_job.win_seq) |=>
                   sch_eng_load_hold || sch_eng_load_cancel || !ing_sch_carry_wait[$past(
      sch_eng_load_job.ctx
  )] || (ing_sch_carry_seq[$past(
      sch_eng_load_job.ctx
  )] != $past(
      sch_eng_load_job.win_seq
  )))
  else $error("detector load of a job waiting for its carry not held");

  // EVERY JOB HANDED ON ONCE, IN ORDER
  // Per context, jobs arrive with consecutive sequence numbers and start decode and commit in
  // the same order. Counts of each step bound what is held between them.
  logic [NumCtx-1:0] push_seen_q;
  logic [NumCtx-1:0] start_seen_q;
  logic [NumCtx-1:0][SeqW-1:0] push_seq_q;
  logic [NumCtx-1:0][SeqW-1:0] start_seq_q;
  logic [NumCtx-1:0][3:0] queued_q;  // pushed, decode not started
  logic [NumCtx-1:0][3:0] decoding_q;  // decode started, commit not started

  for (genvar c = 0; c < NumCtx; c++) begin : g_handed
    logic push_here;
    logic start_here;
    logic commit_here;
    assign push_here = ing_sch_job_valid && ing_sch_job_ready && (ing_sch_job.ctx == CtxW'(c));
    assign start_here = sch_eng_start_valid && sch_eng_start_ready &&
        (sch_eng_start_job.ctx == CtxW'(c));
    assign commit_here = sch_cmt_start_valid && sch_cmt_start_ready &&
        (sch_cmt_start_job.ctx == CtxW'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        push_seen_q[c]  <= 1'b0;
        start_seen_q[c] <= 1'b0;
        push_seq_q[c]   <= '0;
        start_seq_q[c]  <= '0;
        queued_q[c]     <= '0;
        decoding_q[c]   <= '0;
      end else begin
        if (push_here) begin
          push_seen_q[c] <= 1'b1;
          push_seq_q[c]  <= ing_sch_job.win_seq;
        end
        if (start_here) begin
          start_seen_q[c] <= 1'b1;
          start_seq_q[c]  <= sch_eng_start_job.win_seq;
        end
        queued_q[c]   <= queued_q[c] + 4'(push_here) - 4'(start_here);
        decoding_q[c] <= decoding_q[c] + 4'(start_here) - 4'(commit_here);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     push_here && push_seen_q[c] |-> ing_sch_job.win_seq == push_seq_q[c] + 1'b1)
    else $error("context %0d pushed out of window order", c);

    assert property (@(posedge clk) disable iff (!rst_n)
                     start_here && start_seen_q[c] |->
                     sch_eng_start_job.win_seq == start_seq_q[c] + 1'b1)
    else $error("context %0d started out of window order", c);

    assert property (@(posedge clk) disable iff (!rst_n) start_here |-> queued_q[c] != '0)
    else $error("context %0d started a decode it was never given", c);

    assert property (@(posedge clk) disable iff (!rst_n) commit_here |-> decoding_q[c] != '0)
    else $error("context %0d committed a window it never decoded", c);

    assert property (@(posedge clk) disable iff (!rst_n) queued_q[c] <= 4'(JobDepth + 1))
    else $error("context %0d holds more jobs than its queue and the preparation", c);
  end : g_handed

  // A load that outlives its job's start belongs to the last job its context started, so its
  // hold names no later window.
  assert property (@(posedge clk) disable iff (!rst_n)
                   ld_busy_q && ld_started_q |->
                   start_seen_q[ld_ctx_q] && (ld_tag_q == start_seq_q[ld_ctx_q][TagW-1:0]))
  else $error("loader holds a job other than the last one its context started");

  // QUEUE AND PREPARATION INVARIANTS
  // The unbounded proof of the job queue rests on these.
  logic [TagW-1:0] pop_tag;
  logic [DeadlineW-1:0] pop_deadline;

  assign pop_tag = entry_tag_q[pop_ctx][rd_ptr_q[pop_ctx][PtrW-1:0]];
  assign pop_deadline = entry_deadline_q[pop_ctx][rd_ptr_q[pop_ctx][PtrW-1:0]];

  assert property (@(posedge clk) disable iff (!rst_n) !(pick_valid_q && prep_valid_q))
  else $error("pick in flight beside a job in preparation");

  for (genvar c = 0; c < NumCtx; c++) begin : g_queued
    assert property (@(posedge clk) disable iff (!rst_n)
                     !queue_empty[c] |->
                     (head_deadline[c] == entry_deadline_q[c][rd_ptr_q[c][PtrW-1:0]]) &&
                     (head_tag[c] == entry_tag_q[c][rd_ptr_q[c][PtrW-1:0]]))
    else $error("context %0d head registers differ from its oldest entry", c);

    for (genvar k = 1; k < JobDepth; k++) begin : g_behind
      assert property (@(posedge clk) disable iff (!rst_n)
                       (PtrW + 1)'(wr_ptr_q[c] - rd_ptr_q[c]) > (PtrW + 1)'(k) |->
                       entry_tag_q[c][PtrW'(rd_ptr_q[c][PtrW-1:0] + PtrW'(k))] ==
                       entry_tag_q[c][rd_ptr_q[c][PtrW-1:0]] + TagW'(k))
      else $error("context %0d queues jobs out of sequence", c);
    end : g_behind
  end : g_queued

  assert property (@(posedge clk) disable iff (!rst_n) pop |=> (job_rd.win_seq[TagW-1:0] == $past(
      pop_tag
  )) && (job_rd.deadline == $past(
      pop_deadline
  )) && (job_rd.ctx == CtxW'($past(
      pop_ctx
  ))))
  else $error("job read from the RAM differs from its queue entry");
  assert property (@(posedge clk) disable iff (!rst_n)
                   prep_valid_q |-> (job_rd.win_seq[TagW-1:0] == prep_tag_q) &&
                   (job_rd.ctx == CtxW'(prep_ctx_q)))
  else $error("job in preparation changed");
  assert property (@(posedge clk) disable iff (!rst_n)
                   prep_valid_q && prep_skip_q |->
                   pg_done_q && !pg_sent_q && !ld_sent_q)
  else $error("skipped job sent to prior generation or the detector load");
  assert property (@(posedge clk) disable iff (!rst_n)
                   prep_valid_q && !prep_skip_q |-> !pg_done_q || pg_sent_q)
  else $error("priors done before they were sent");
  assert property (@(posedge clk) disable iff (!rst_n)
                   pg_sent_q && !pg_done_q |-> prep_valid_q)
  else $error("priors outstanding with no job in preparation");
  assert property (@(posedge clk) disable iff (!rst_n)
                   prep_valid_q && !prep_skip_q && ld_sent_q |->
                   (ld_ctx_q == prep_ctx_q) && (ld_tag_q == prep_tag_q) && !ld_started_q)
  else $error("loader does not hold the job in preparation");
  assert property (@(posedge clk) disable iff (!rst_n)
                   ld_busy_q && !(prep_valid_q && !prep_skip_q && ld_sent_q) |-> ld_started_q)
  else $error("loader holds a job that is neither in preparation nor started");
  assert property (@(posedge clk) disable iff (!rst_n)
                   (3'(cmt_ptr_q - free_ptr_q) <= 3'(done_ptr_q - free_ptr_q)) &&
                   (3'(done_ptr_q - free_ptr_q) <= 3'(alloc_ptr_q - free_ptr_q)))
  else $error("solution buffer pointers out of order");

  // PER-CONTEXT ORDER AT COMMIT
  logic [NumCtx-1:0] seen_q;
  logic [NumCtx-1:0][SeqW-1:0] last_seq_q;

  // LOAD OF A STARTED WINDOW
  // A window whose decode starts before its detector load ends goes to commit
  // only after the load, and flagged aborted when the load was cancelled.
  logic       start_take;
  logic       open_load_q;
  logic [1:0] open_sol_q;
  logic [3:0] sol_cancelled_q;

  assign start_take = sch_eng_start_valid && sch_eng_start_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_load_q <= 1'b0;
      open_sol_q  <= '0;
    end else if (eng_sch_loaded) begin
      open_load_q <= 1'b0;
    end else if (start_take && ld_busy_q && !prep_skip_q) begin
      open_load_q <= 1'b1;
      open_sol_q  <= sch_eng_start_sol;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sol_cancelled_q <= '0;
    end else begin
      if (start_take) begin
        sol_cancelled_q[sch_eng_start_sol] <= !eng_sch_loaded && ld_busy_q && !prep_skip_q &&
            sch_eng_load_cancel;
      end
      if (open_load_q && sch_eng_load_cancel) sol_cancelled_q[open_sol_q] <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_cmt_start_valid |-> !(open_load_q && (sch_cmt_start_sol == open_sol_q)))
  else $error("commit start offered while the window's detector load runs");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_cmt_start_valid && sol_cancelled_q[sch_cmt_start_sol] |->
                   sch_cmt_start_job.flags.aborted)
  else $error("window with a cancelled detector load committed without its abort flag");

  for (genvar c = 0; c < NumCtx; c++) begin : g_order
    logic take;
    assign take = sch_cmt_start_valid && sch_cmt_start_ready && (sch_cmt_start_job.ctx == CtxW'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_q[c] <= 1'b0;
        last_seq_q[c] <= '0;
      end else if (take) begin
        seen_q[c] <= 1'b1;
        last_seq_q[c] <= sch_cmt_start_job.win_seq;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     take && seen_q[c] |-> sch_cmt_start_job.win_seq == last_seq_q[c] + 1'b1)
    else $error("context %0d committed out of window order", c);
  end : g_order

endmodule

bind lbv_sched lbv_sched_chk #(
    .NumCtx  (NumCtx),
    .JobDepth(JobDepth)
) u_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ing_sch_job_valid(ing_sch_job_valid),
    .ing_sch_job_ready(ing_sch_job_ready),
    .ing_sch_job(ing_sch_job),
    .ing_sch_carry_wait(ing_sch_carry_wait),
    .ing_sch_carry_seq(ing_sch_carry_seq),
    .sch_pg_start_valid(sch_pg_start_valid),
    .sch_pg_start_ready(sch_pg_start_ready),
    .sch_pg_start_job(sch_pg_start_job),
    .sch_pg_start_half(sch_pg_start_half),
    .pg_sch_done(pg_sch_done),
    .sch_eng_load_valid(sch_eng_load_valid),
    .sch_eng_load_ready(sch_eng_load_ready),
    .sch_eng_load_job(sch_eng_load_job),
    .sch_eng_load_hold(sch_eng_load_hold),
    .sch_eng_load_cancel(sch_eng_load_cancel),
    .sch_eng_load_buf(sch_eng_load_buf),
    .eng_sch_loaded(eng_sch_loaded),
    .sch_eng_start_valid(sch_eng_start_valid),
    .sch_eng_start_ready(sch_eng_start_ready),
    .sch_eng_start_job(sch_eng_start_job),
    .sch_eng_start_half(sch_eng_start_half),
    .sch_eng_start_buf(sch_eng_start_buf),
    .sch_eng_start_sol(sch_eng_start_sol),
    .eng_sch_done_valid(eng_sch_done_valid),
    .sch_cmt_start_valid(sch_cmt_start_valid),
    .sch_cmt_start_ready(sch_cmt_start_ready),
    .sch_cmt_start_job(sch_cmt_start_job),
    .sch_cmt_start_sum(sch_cmt_start_sum),
    .sch_cmt_start_sol(sch_cmt_start_sol),
    .cmt_sch_done(cmt_sch_done),
    .sch_ing_free_valid(sch_ing_free_valid),
    .prep_valid_q(prep_valid_q),
    .pg_sent_q(pg_sent_q),
    .pg_done_q(pg_done_q),
    .ld_sent_q(ld_sent_q),
    .ld_busy_q(ld_busy_q),
    .prep_skip_q(prep_skip_q),
    .prep_aborted_q(prep_aborted_q),
    .freed_q(freed_q),
    .free_fire(free_fire),
    .alloc_ptr_q(alloc_ptr_q),
    .done_ptr_q(done_ptr_q),
    .cmt_ptr_q(cmt_ptr_q),
    .free_ptr_q(free_ptr_q),
    .queue_empty(queue_empty),
    .queue_full(queue_full),
    .pop(pop),
    .pop_ctx(pop_ctx),
    .pick(pick),
    .pick_valid_q(pick_valid_q),
    .regs_sch_struct_req(regs_sch_struct_req),
    .sch_regs_struct_grant(sch_regs_struct_grant),
    .sch_regs_win_done_valid(sch_regs_win_done_valid),
    .pick_ctx(node[1].ctx),
    .head_valid(head_valid),
    .head_held(head_held),
    .head_deadline(head_deadline_q),
    .head_tag(head_tag_q),
    .wr_ptr_q(wr_ptr_q),
    .rd_ptr_q(rd_ptr_q),
    .entry_tag_q(entry_tag_q),
    .entry_deadline_q(entry_deadline_q),
    .job_rd(job_rd),
    .ld_started_q(ld_started_q),
    .ld_ctx_q(ld_ctx_q),
    .ld_tag_q(ld_tag_q),
    .prep_ctx_q(prep_ctx_q),
    .prep_tag_q(prep_tag_q)
);
