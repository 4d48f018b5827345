// Assertions on the syndrome ingest: handshakes, queues and ring occupancy.
module lbv_ingest_chk
  import lbv_pkg::*;
#(
    parameter  int unsigned NumCtx  = 8,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic        s_axis_syn_tvalid,
    input logic        s_axis_syn_tready,
    input logic [63:0] s_axis_syn_tdata,
    input logic        s_axis_syn_tlast,

    input logic ing_sch_job_valid,
    input logic ing_sch_job_ready,
    input job_t ing_sch_job,
    input logic [NumCtx-1:0] regs_ing_abort,

    input logic eng_ing_rd_valid,
    input logic eng_ing_rd_ready,
    input logic ing_eng_rd_valid,

    input logic   cmt_ing_carry_valid,
    input logic   cmt_ing_carry_ready,
    input carry_t cmt_ing_carry,

    input logic ing_regs_form_valid,
    input logic ing_regs_form_bank,

    // internal state
    input logic [          2:0]                evt_count,
    input logic                                evt_push,
    input logic                                evt_pop,
    input logic [          1:0]                bufs_used,
    input logic [   NumCtx-1:0][          1:0] exps,
    input logic [   NumCtx-1:0][  RingAddrW:0] wr_ptr,
    input logic [   NumCtx-1:0][  RingAddrW:0] free_ptr,
    input logic                                commit_sel,
    input logic                                carry_sel,
    input logic                                carry_wait,
    input logic                                trunc_sel,
    input logic                                abort_sel,
    input logic                                pass_sel,
    input logic [DeadlineW-1:0]                cycle,
    input logic                                info_rd_valid,
    input logic [RoundIdxW-1:0]                info_rd_index,
    input logic [DeadlineW-1:0]                info_rd_stamp,
    input logic [   NumCtx-1:0]                win_ready,
    input logic [  CtxIdxW-1:0]                form_ctx,
    input logic [   NumCtx-1:0][     SeqW-1:0] formed,
    input logic [   NumCtx-1:0][     SeqW-1:0] taken,
    input logic [   NumCtx-1:0][          4:0] walk_count,
    input logic [   NumCtx-1:0]                walk_owed,
    input logic [  CtxIdxW-1:0]                take_ctx,
    input logic [   NumCtx-1:0]                take_hot,
    input logic [   NumCtx-1:0][  RingAddrW:0] used,
    input logic [   NumCtx-1:0][          7:0] room,
    input logic [     BprW-1:0]                commit_beat,
    input logic [     BprW-1:0]                commit_bpr,
    input logic [  CtxIdxW-1:0]                qry_ctx,
    input logic [   NumCtx-1:0]                qry_live_now,
    input logic [   NumCtx-1:0]                qry_in_range_now,
    input logic [   NumCtx-1:0]                qry_present_now,
    input logic [   NumCtx-1:0][RingAddrW-1:0] qry_beat_now,
    input logic                                qry_live,
    input logic                                qry_in_range,
    input logic                                qry_present,
    input logic [RingAddrW-1:0]                qry_beat
);

  // Checking starts on the first edge after reset. The ports in reset are
  // checked by the testbench, because sampling the asynchronous reset on the
  // clock here would mix its synchronous and asynchronous use.
  // The start value covers a power-on from random state, where the
  // synchronized reset may start low and show no falling edge.
  logic live = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // HANDSHAKES
  // An abort of the job's context flags an offered job aborted before the
  // take, so the aborted flag is held apart from the other fields.
  job_t job_kept;
  logic job_abort;  // abort of the offered job's context

  always_comb begin
    job_kept = ing_sch_job;
    job_kept.flags.aborted = 1'b0;
  end

  assign job_abort = regs_ing_abort[ing_sch_job.ctx[CtxIdxW-1:0]];

  a_job_hold :
  assert property (@(posedge clk) disable iff (!live)
                   ing_sch_job_valid && !ing_sch_job_ready |=>
                   ing_sch_job_valid && $stable(
      job_kept
  ));

  // An abort of the context in a cycle of the offer flags the job aborted in
  // the next, because the scheduler's queue would miss it after the take.
  a_job_aborted_by_abort :
  assert property (@(posedge clk) disable iff (!live)
                   ing_sch_job_valid && !ing_sch_job_ready |=>
                   ing_sch_job.flags.aborted == $past(
      ing_sch_job.flags.aborted || job_abort
  ));

  c_job_aborted_offered :
  cover property (@(posedge clk) disable iff (!live)
                  ing_sch_job_valid && !ing_sch_job_ready && !ing_sch_job.flags.aborted ##1
                  ing_sch_job.flags.aborted);

  a_job_shape :
  assert property (@(posedge clk) disable iff (!live)
                   ing_sch_job_valid |->
                   (ing_sch_job.rounds != '0) && (ing_sch_job.rounds <= RoundCntW'(MaxRounds)) &&
                   (ing_sch_job.commit <= ing_sch_job.rounds) && (ing_sch_job.commit != '0) &&
                   (ing_sch_job.bpr != '0) && (ing_sch_job.bpr <= BprW'(8)));

  a_job_last_commits_all :
  assert property (@(posedge clk) disable iff (!live)
                   ing_sch_job_valid && ing_sch_job.flags.exp_last |->
                   ing_sch_job.commit == ing_sch_job.rounds);

  a_read_response :
  assert property (@(posedge clk) disable iff (!live) ing_eng_rd_valid == $past(
      eng_ing_rd_valid && eng_ing_rd_ready
  ));

  // environment: stream and carry sources hold their transfers
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!live)
                   s_axis_syn_tvalid && !s_axis_syn_tready |=>
                   s_axis_syn_tvalid && $stable(
      s_axis_syn_tdata
  ) && $stable(
      s_axis_syn_tlast
  ));

  // An abort pulse comes a cycle after its write, and the stream stays held
  // in that cycle and the next, whatever the parser's state.
  a_abort_holds_stream :
  assert property (@(posedge clk) disable iff (!live)
                   (|regs_ing_abort) |-> !s_axis_syn_tready ##1 !s_axis_syn_tready);

  a_carry_hold :
  assert property (@(posedge clk) disable iff (!live)
                   cmt_ing_carry_valid && !cmt_ing_carry_ready |=>
                   cmt_ing_carry_valid && $stable(
      cmt_ing_carry
  ));

  // EVENT QUEUE AND STAGING
  a_evt_no_overflow :
  assert property (@(posedge clk) disable iff (!live)
                   (evt_count <= 3'd4) && !(evt_push && !evt_pop && (evt_count == 3'd4)));

  a_evt_no_underflow :
  assert property (@(posedge clk) disable iff (!live) evt_pop |-> (evt_count != '0));

  a_staging_bound :
  assert property (@(posedge clk) disable iff (!live) bufs_used <= 2'd2);

  a_one_ring_op :
  assert property (@(posedge clk) disable iff (!live) $onehot0(
      {commit_sel, carry_sel, trunc_sel, abort_sel, pass_sel}
  ));

  // ROUND COMMIT
  // A commit writes the head's beats and no more, and its last beat pops the head.
  a_commit_beat_in_round :
  assert property (@(posedge clk) disable iff (!live) commit_sel |-> commit_beat < commit_bpr);

  a_commit_last_pops :
  assert property (@(posedge clk) disable iff (!live)
                   commit_sel && (commit_beat == commit_bpr - 1'b1) |-> evt_pop);

  // FORMATION EVENTS
  // A window is numbered at its formation and taken later, in order. The job
  // keeps the bank its formation event reported, which a copy kept here by
  // context and sequence number checks.
  localparam int unsigned BankIdxW = RingAddrW + 2;

  logic [NumCtx-1:0][(1 << BankIdxW)-1:0] bank_seen_q;

  always @(posedge clk) begin
    if (ing_regs_form_valid) begin
      bank_seen_q[form_ctx][formed[form_ctx][BankIdxW-1:0]] <= ing_regs_form_bank;
    end
  end

  a_form_bank_kept :
  assert property (@(posedge clk) disable iff (!live)
                   ing_sch_job_valid |->
                   ing_sch_job.tbl_bank ==
                   bank_seen_q[ing_sch_job.ctx[CtxIdxW-1:0]][ing_sch_job.win_seq[BankIdxW-1:0]]);

  // REGISTERED TAKE
  // The take comes a cycle after the pick, so the picked window must still be
  // ready, and the one-hot copy must match the binary context.
  logic take_any;
  assign take_any = (take_hot != '0);

  a_take_hot :
  assert property (@(posedge clk) disable iff (!live) $onehot0(take_hot));

  a_take_hot_ctx :
  assert property (@(posedge clk) disable iff (!live) take_any |-> take_hot[take_ctx]);

  a_take_ready :
  assert property (@(posedge clk) disable iff (!live) take_any |-> win_ready[take_ctx]);

  a_take_clears_ready :
  assert property (@(posedge clk) disable iff (!live) take_any |=> !win_ready[$past(take_ctx)]);

  // ROUND STAMPS
  // A window's rounds are read in order, and each was stamped at its own tlast, after the
  // round before it and before the read. An entry left from before a reset or from an earlier
  // pass around the ring would most likely break one of the two.
  logic [DeadlineW-1:0] stamp_prev_q;
  logic [DeadlineW-1:0] stamp_age;
  logic [DeadlineW-1:0] stamp_step;

  assign stamp_age  = cycle - info_rd_stamp;
  assign stamp_step = info_rd_stamp - stamp_prev_q;

  always @(posedge clk) begin
    if (info_rd_valid) begin
      stamp_prev_q <= info_rd_stamp;
    end
  end

  a_stamp_past :
  assert property (@(posedge clk) disable iff (!live)
                   info_rd_valid |-> (stamp_age != '0) && !stamp_age[DeadlineW-1]);

  a_stamp_order :
  assert property (@(posedge clk) disable iff (!live)
                   info_rd_valid && (info_rd_index != '0) |->
                   (stamp_step != '0) && !stamp_step[DeadlineW-1]);

  // CARRY WAIT
  // At most one round, truncation or abort is taken ahead of a waiting carry.
  logic ring_pass;
  logic ring_passed_q;

  assign ring_pass = carry_wait &&
      ((commit_sel && (commit_beat == '0)) || trunc_sel || abort_sel || pass_sel);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_passed_q <= 1'b0;
    end else if (!carry_wait || carry_sel) begin
      ring_passed_q <= 1'b0;
    end else if (ring_pass) begin
      ring_passed_q <= 1'b1;
    end
  end

  a_carry_passed_once :
  assert property (@(posedge clk) disable iff (!live) ring_pass |-> !ring_passed_q);

  c_round_passes_carry :
  cover property (@(posedge clk) disable iff (!live)
                  carry_wait && commit_sel && (commit_beat == '0));

  // CARRY LOOKUP
  // A carry uses the lookup registered in the cycle before, which must still
  // be the window's answer in the cycle of the carry.
  a_carry_lookup_fresh :
  assert property (@(posedge clk) disable iff (!live)
                   carry_sel |-> (qry_live == qry_live_now[qry_ctx]) &&
                   (!qry_live || (qry_in_range == qry_in_range_now[qry_ctx])) &&
                   (!qry_live || !qry_in_range ||
                    ((qry_present == qry_present_now[qry_ctx]) &&
                     (qry_beat == qry_beat_now[qry_ctx]))));

  // PER-CONTEXT INVARIANTS
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    a_ring_bound :
    assert property (@(posedge clk) disable iff (!live)
                     (wr_ptr[c] - free_ptr[c]) <= (RingAddrW + 1)'(1 << RingAddrW));

    // the room kept for each round length follows the ring's count
    for (genvar k = 0; k < 8; k++) begin : g_room
      a_room_of_used :
      assert property (@(posedge clk) disable iff (!live)
                       room[c][k] == (used[c] <= (RingAddrW + 1)'((1 << RingAddrW) - k - 1)));
    end

    a_two_experiments :
    assert property (@(posedge clk) disable iff (!live) exps[c] <= 2'd2);

    // Every take has a formed window, and fewer windows are formed and not
    // taken than the bank table holds.
    a_take_formed :
    assert property (@(posedge clk) disable iff (!live) take_hot[c] |-> (formed[c] != taken[c]));

    a_formed_bound :
    assert property (@(posedge clk) disable iff (!live)
                     SeqW'(formed[c] - taken[c]) < SeqW'(1 << BankIdxW));

    // The carry walk never counts down from zero, and a carrier that owes its
    // carry has been taken.
    a_walk_bound :
    assert property (@(posedge clk) disable iff (!live) walk_count[c] < 5'd16);

    a_walk_owed_taken :
    assert property (@(posedge clk) disable iff (!live) walk_owed[c] |-> (walk_count[c] != '0));
  end

endmodule

bind lbv_ingest lbv_ingest_chk #(
    .NumCtx(NumCtx)
) u_ingest_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_syn_tvalid  (s_axis_syn_tvalid),
    .s_axis_syn_tready  (s_axis_syn_tready),
    .s_axis_syn_tdata   (s_axis_syn_tdata),
    .s_axis_syn_tlast   (s_axis_syn_tlast),
    .ing_sch_job_valid  (ing_sch_job_valid),
    .ing_sch_job_ready  (ing_sch_job_ready),
    .ing_sch_job        (ing_sch_job),
    .regs_ing_abort     (regs_ing_abort),
    .eng_ing_rd_valid   (eng_ing_rd_valid),
    .eng_ing_rd_ready   (eng_ing_rd_ready),
    .ing_eng_rd_valid   (ing_eng_rd_valid),
    .cmt_ing_carry_valid(cmt_ing_carry_valid),
    .cmt_ing_carry_ready(cmt_ing_carry_ready),
    .cmt_ing_carry      (cmt_ing_carry),
    .ing_regs_form_valid(ing_regs_form_valid),
    .ing_regs_form_bank (ing_regs_form_bank),
    .evt_count          (u_parse.evt_count_q),
    .evt_push           (u_parse.evt_push),
    .evt_pop            (u_parse.ring_parse_evt_pop),
    .bufs_used          (u_parse.bufs_used_q),
    .exps               (u_parse.exps_q),
    .wr_ptr             (u_ring.wr_ptr_q),
    .free_ptr           (u_ring.free_ptr_q),
    .commit_sel         (u_ring.sel_commit),
    .carry_sel          (u_ring.sel_carry),
    .carry_wait         (u_ring.carry_valid_q),
    .trunc_sel          (u_ring.sel_trunc),
    .abort_sel          (u_ring.sel_abort),
    .pass_sel           (u_ring.sel_pass),
    .cycle              (cycle_q),
    .info_rd_valid      (u_issue.rd_pend_q),
    .info_rd_index      (u_issue.rd_index_q),
    .info_rd_stamp      (u_issue.info_rd_data.stamp),
    .win_ready          (win_issue_ready),
    .form_ctx           (u_window.evt_idx),
    .formed             (u_window.seq_q),
    .taken              (u_window.take_seq_q),
    .walk_count         (u_window.walk_count_q),
    .walk_owed          (u_window.walk_owed_q),
    .take_ctx           (u_issue.take_ctx_q),
    .take_hot           (u_issue.take_hot_q),
    .used               (u_ring.used_q),
    .room               (u_ring.room_q),
    .commit_beat        (u_ring.beat_q),
    .commit_bpr         (u_ring.parse_ring_evt.bpr),
    .qry_ctx            (u_window.qry_idx),
    .qry_live_now       (u_window.qry_live),
    .qry_in_range_now   (u_window.qry_in_range),
    .qry_present_now    (u_window.qry_present),
    .qry_beat_now       (u_window.qry_beat),
    .qry_live           (u_window.qry_live_q),
    .qry_in_range       (u_window.qry_in_range_q),
    .qry_present        (u_window.qry_present_q),
    .qry_beat           (u_window.qry_beat_q)
);
