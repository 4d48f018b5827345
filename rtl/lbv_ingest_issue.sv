// Job builder of the syndrome ingest: takes a formed window, gathers its schedule IDs and offers the job.
module lbv_ingest_issue
  import lbv_pkg::*;
#(
    parameter  int unsigned NumCtx  = 8,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic     [DeadlineW-1:0] ing_cycle,
    input ctx_cfg_t [   NumCtx-1:0] regs_ing_cfg,
    input logic     [   NumCtx-1:0] regs_ing_abort,

    // formed windows
    input  logic       [   NumCtx-1:0] win_issue_ready,
    output logic       [  CtxIdxW-1:0] issue_win_take_ctx,
    output logic       [   NumCtx-1:0] issue_win_take_hot,
    input  logic       [  ExpTagW-1:0] win_issue_tag,
    input  logic       [     SeqW-1:0] win_issue_seq,
    input  logic       [   RoundW-1:0] win_issue_start,
    input  logic       [RoundCntW-1:0] win_issue_rounds,
    input  logic       [RoundCntW-1:0] win_issue_commit,
    input  logic       [RingAddrW-1:0] win_issue_base,
    input  logic       [RingAddrW-1:0] win_issue_slot,
    input  logic       [     BprW-1:0] win_issue_bpr,
    input  job_flags_t                 win_issue_flags,
    input  logic                       win_issue_bank,      // a cycle after the take

    // round info written at each round commit
    input logic                         ring_issue_info_wr_en,
    input logic [CtxIdxW+RingAddrW-1:0] ring_issue_info_wr_addr,
    input logic [           SchedW-1:0] ring_issue_info_wr_sched,
    input logic [        DeadlineW-1:0] ring_issue_info_wr_stamp,

    output logic ing_sch_job_valid,
    input  logic ing_sch_job_ready,
    output job_t ing_sch_job
);

  localparam int unsigned InfoAw = CtxIdxW + RingAddrW;

  typedef enum logic [2:0] {
    StIdle,
    StTake,
    StRead,
    StSumLow,
    StSumHigh,
    StOffer
  } build_state_e;

  localparam int unsigned HalfW = DeadlineW / 2;

  typedef struct packed {
    logic [DeadlineW-1:0] stamp;  // cycle of the round's tlast
    logic [SchedW-1:0]    sched;
  } info_t;

  build_state_e                 state_q;
  job_t                         job_q;
  logic         [RingAddrW-1:0] slot_q;
  logic         [RoundCntW-1:0] rd_count_q;  // reads issued
  logic                         rd_pend_q;  // a read returns this cycle
  logic         [RoundIdxW-1:0] rd_index_q;  // round of the returning read
  logic         [DeadlineW-1:0] stamp_q;  // the deadline's origin
  logic         [DeadlineW-1:0] budget_q;  // context budget, taken with the window
  logic         [      HalfW:0] sum_low_q;  // low half of the deadline and its carry
  logic         [  CtxIdxW-1:0] rr_q;
  logic         [  CtxIdxW-1:0] take_ctx_q;
  logic         [   NumCtx-1:0] take_hot_q;  // one-hot copy of take_ctx_q, zero outside the take
  logic                         take_abort_q;  // abort met in the cycle of the pick
  logic                         take_bank_q;  // the window's bank arrives in this cycle

  // ROUND-ROBIN PICK
  logic         [  CtxIdxW-1:0] pick_idx;
  logic                         pick_any;

  always_comb begin
    pick_idx = '0;
    pick_any = 1'b0;
    for (int k = 0; k < NumCtx; k++) begin
      logic [  CtxIdxW:0] wrapped;
      logic [CtxIdxW-1:0] cand;
      wrapped = {1'b0, rr_q} + (CtxIdxW + 1)'(k);
      cand = (wrapped >= (CtxIdxW + 1)'(NumCtx)) ? CtxIdxW'(wrapped - (CtxIdxW + 1)'(NumCtx)) :
                                                     CtxIdxW'(wrapped);
      if (!pick_any && win_issue_ready[cand]) begin
        pick_any = 1'b1;
        pick_idx = cand;
      end
    end
  end

  // REGISTERED TAKE
  // The pick is registered and the window is taken in the next cycle, to keep
  // the round-robin search off the window's per-context updates. A ready
  // window stays ready and keeps its shape until it is taken, and the builder
  // picks again only after the take has cleared its ready bit.
  assign issue_win_take_ctx = take_ctx_q;
  assign issue_win_take_hot = take_hot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_ctx_q   <= '0;
      take_hot_q   <= '0;
      take_abort_q <= 1'b0;
    end else begin
      take_hot_q <= '0;
      if ((state_q == StIdle) && pick_any) begin
        take_ctx_q           <= pick_idx;
        take_hot_q[pick_idx] <= 1'b1;
        take_abort_q         <= regs_ing_abort[pick_idx];
      end
    end
  end

  // ROUND INFO
  info_t              info_wr_data;
  logic               info_rd_en;
  logic  [InfoAw-1:0] info_rd_addr;
  info_t              info_rd_data;

  assign info_wr_data.stamp = ring_issue_info_wr_stamp;
  assign info_wr_data.sched = ring_issue_info_wr_sched;
  assign info_rd_en = (state_q == StRead) && (rd_count_q != job_q.rounds);
  assign info_rd_addr = {job_q.ctx[CtxIdxW-1:0], slot_q + RingAddrW'(rd_count_q)};

  lbv_ram_1r1w #(
      .Depth(NumCtx * (1 << RingAddrW)),
      .Width($bits(info_t))
  ) u_info_ram (
      .clk    (clk),
      .wr_en  (ring_issue_info_wr_en),
      .wr_addr(ring_issue_info_wr_addr),
      .wr_data(info_wr_data),
      .rd_en  (info_rd_en),
      .rd_addr(info_rd_addr),
      .rd_data(info_rd_data)
  );

  // DEADLINE HIGH HALF
  logic [DeadlineW-HalfW-1:0] sum_high;

  assign sum_high = stamp_q[DeadlineW-1:HalfW] + budget_q[DeadlineW-1:HalfW] +
      (DeadlineW - HalfW)'(sum_low_q[HalfW]);

  // BUILD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= StIdle;
      job_q       <= '0;
      slot_q      <= '0;
      rd_count_q  <= '0;
      rd_pend_q   <= 1'b0;
      rd_index_q  <= '0;
      take_bank_q <= 1'b0;
      stamp_q     <= '0;
      budget_q    <= '0;
      sum_low_q   <= '0;
      rr_q        <= '0;
    end else begin
      rd_pend_q   <= info_rd_en;
      take_bank_q <= (state_q == StTake);
      if (take_bank_q) begin
        job_q.tbl_bank <= win_issue_bank;
      end
      if (info_rd_en) begin
        rd_count_q <= rd_count_q + 1'b1;
        rd_index_q <= RoundIdxW'(rd_count_q);
      end
      if (rd_pend_q) begin
        job_q.sched[rd_index_q] <= info_rd_data.sched;
      end

      unique case (state_q)
        StIdle: begin
          if (pick_any) begin
            rr_q    <= (pick_idx == CtxIdxW'(NumCtx - 1)) ? '0 : pick_idx + 1'b1;
            state_q <= StTake;
          end
        end
        StTake: begin
          job_q.ctx         <= CtxW'(take_ctx_q);
          job_q.exp_tag     <= win_issue_tag;
          job_q.win_seq     <= win_issue_seq;
          job_q.first_round <= win_issue_start;
          job_q.rounds      <= win_issue_rounds;
          job_q.commit      <= win_issue_commit;
          job_q.ring_base   <= win_issue_base;
          job_q.bpr         <= win_issue_bpr;
          job_q.flags       <= win_issue_flags;
          job_q.deadline    <= '0;
          job_q.sched       <= '0;
          slot_q            <= win_issue_slot;
          rd_count_q        <= '0;
          // The budget is registered here, so that the sum starts from two registers and not
          // from the context select behind job_q.ctx.
          stamp_q           <= ing_cycle;
          budget_q          <= regs_ing_cfg[take_ctx_q].budget;
          // An aborted window reads no round info and keeps the take as its stamp. The abort
          // emptied its ring, so the next experiment's rounds may have reused its entries.
          state_q           <= win_issue_flags.aborted ? StSumLow : StRead;
        end
        StRead: begin
          // stamp of the last round
          if (rd_pend_q && !info_rd_en) begin
            stamp_q <= info_rd_data.stamp;
            state_q <= StSumLow;
          end
        end
        // The deadline is added in two halves, one per cycle.
        StSumLow: begin
          sum_low_q <= {1'b0, stamp_q[HalfW-1:0]} + {1'b0, budget_q[HalfW-1:0]};
          state_q   <= StSumHigh;
        end
        StSumHigh: begin
          job_q.deadline <= {sum_high, sum_low_q[HalfW-1:0]};
          state_q        <= StOffer;
        end
        StOffer: begin
          if (ing_sch_job_ready) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase

      // A window can be taken ahead of its carry, which an aborted window
      // never sends, so an abort also marks the job being built. An abort in
      // the cycle of the pick is held to the take.
      if ((state_q == StTake) && (take_abort_q || regs_ing_abort[take_ctx_q])) begin
        job_q.flags.aborted <= 1'b1;
      end else if ((state_q != StIdle) && (state_q != StTake) &&
                   regs_ing_abort[job_q.ctx[CtxIdxW-1:0]]) begin
        job_q.flags.aborted <= 1'b1;
      end
    end
  end

  assign ing_sch_job_valid = (state_q == StOffer);
  assign ing_sch_job = job_q;

endmodule
