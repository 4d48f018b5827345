// Assertions for the scheduler: handshakes, queue and buffer bounds, and per-context order.
module lbv_sched_chk
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx   = 8,
    parameter int unsigned JobDepth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic ing_sch_job_valid,
    input logic ing_sch_job_ready,
    input job_t ing_sch_job,
    input logic sch_pg_start_valid,
    input logic sch_pg_start_ready,
    input job_t sch_pg_start_job,
    input logic sch_pg_start_half,
    input logic pg_sch_done,
    input logic sch_eng_load_valid,
    input logic sch_eng_load_ready,
    input job_t sch_eng_load_job,
    input logic sch_eng_load_buf,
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
    input logic ld_done_q,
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
    input logic sch_regs_win_done_valid
);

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

  assert property (@(posedge clk) disable iff (!rst_n) eng_sch_loaded |-> prep_valid_q && ld_sent_q && !ld_done_q)
  else $error("detector load done without a load");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_eng_start_valid && sch_eng_start_ready |-> freed_q || free_fire)
  else $error("decode started before the ring free was sent");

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
  assert property (@(posedge clk) disable iff (!rst_n) sch_regs_win_done_valid |-> $past(
      cmt_sch_done
  ))
  else $error("bank released without a result");

  assert property (@(posedge clk) disable iff (!rst_n) cmt_sch_done |=> sch_regs_win_done_valid)
  else $error("result sent without a bank release");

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

  // PER-CONTEXT ORDER AT COMMIT
  logic [NumCtx-1:0] seen_q;
  logic [NumCtx-1:0][SeqW-1:0] last_seq_q;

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
    .sch_pg_start_valid(sch_pg_start_valid),
    .sch_pg_start_ready(sch_pg_start_ready),
    .sch_pg_start_job(sch_pg_start_job),
    .sch_pg_start_half(sch_pg_start_half),
    .pg_sch_done(pg_sch_done),
    .sch_eng_load_valid(sch_eng_load_valid),
    .sch_eng_load_ready(sch_eng_load_ready),
    .sch_eng_load_job(sch_eng_load_job),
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
    .ld_done_q(ld_done_q),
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
    .sch_regs_win_done_valid(sch_regs_win_done_valid)
);
