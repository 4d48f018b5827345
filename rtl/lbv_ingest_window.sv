// Experiment and window bookkeeping of the syndrome ingest, one entry per context.
module lbv_ingest_window
  import lbv_pkg::*;
#(
    parameter  int unsigned NumCtx  = 8,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NumCtx-1:0] regs_ing_abort,
    input logic [NumCtx-1:0] regs_ing_tbl_bank,
    input logic [NumCtx-1:0] parse_win_abort_live, // an abort event of the context is on its way

    // updates from the ring writer (round, trunc and abort never meet)
    input logic                 ring_win_round_valid,
    input logic                 ring_win_trunc_valid,
    input logic                 ring_win_abort_valid,
    input logic [  CtxIdxW-1:0] ring_win_evt_ctx,
    input logic                 ring_win_round_first,
    input logic                 ring_win_round_final,
    input logic [  ExpTagW-1:0] ring_win_round_tag,
    input logic [RingAddrW-1:0] ring_win_round_base,
    input logic [RingAddrW-1:0] ring_win_round_slot,
    input logic [     BprW-1:0] ring_win_round_bpr,
    input logic [RoundCntW-1:0] ring_win_round_rounds,
    input logic [RoundCntW-1:0] ring_win_round_commit,
    input logic                 ring_win_carry_done_valid,
    input logic [  CtxIdxW-1:0] ring_win_carry_done_ctx,

    // carry lookup
    input logic [CtxIdxW-1:0] ring_win_qry_ctx,
    input logic [ExpTagW-1:0] ring_win_qry_tag,
    input logic [RoundW-1:0] ring_win_qry_round,
    input logic [2:1][RoundW-1:0] ring_win_qry_round_back,  // the carry's round less 1 and 2
    input logic ring_win_qry_hold,  // the carry keeps its context, tag and round into the next cycle
    output logic win_ring_qry_fresh,
    output logic win_ring_qry_live,
    output logic win_ring_qry_in_range,
    output logic win_ring_qry_present,
    output logic win_ring_qry_ended,
    output logic [RingAddrW-1:0] win_ring_qry_beat,  // ring beat of the carry's round
    output logic [BprW-1:0] win_ring_qry_bpr,

    // windows to the job builder
    output logic [NumCtx-1:0] win_issue_ready,
    input logic [CtxIdxW-1:0] issue_win_take_ctx,
    input logic [NumCtx-1:0] issue_win_take_hot,
    output logic [ExpTagW-1:0] win_issue_tag,
    output logic [SeqW-1:0] win_issue_seq,
    output logic [RoundW-1:0] win_issue_start,
    output logic [RoundCntW-1:0] win_issue_rounds,
    output logic [RoundCntW-1:0] win_issue_commit,
    output logic [RingAddrW-1:0] win_issue_base,
    output logic [RingAddrW-1:0] win_issue_slot,
    output logic [BprW-1:0] win_issue_bpr,
    output job_flags_t win_issue_flags,
    output logic win_issue_bank,  // bank of the window taken a cycle before

    output logic                        win_ing_form_valid,
    output logic                        win_ing_form_bank,
    output logic [NumCtx-1:0]           win_parse_exp_done,
    output logic [NumCtx-1:0][SeqW-1:0] win_ing_seq,
    output logic [NumCtx-1:0]           win_ing_carry_wait,
    output logic [NumCtx-1:0][SeqW-1:0] win_ing_carry_seq
);

  // An experiment as far as it has arrived. The window cursor walks the older
  // of the two entries, so a new experiment can arrive while the previous one
  // still waits for carries.
  typedef struct packed {
    logic                 valid;
    logic [ExpTagW-1:0]   tag;
    logic [RoundW-1:0]    arrived;     // rounds in the ring since round 0
    logic                 final_seen;
    logic                 trunc;
    logic                 aborted;
    logic [RingAddrW-1:0] base;        // ring beat of round 0
    logic [RingAddrW-1:0] slot;        // round-info slot of round 0
    logic [BprW-1:0]      bpr;
    logic [RoundCntW-1:0] rounds;      // W
    logic [RoundCntW-1:0] commit;      // C
  } exp_t;

  exp_t [NumCtx-1:0][1:0] exp_q;
  logic [NumCtx-1:0] arr_idx_q;
  logic [NumCtx-1:0] cur_idx_q;
  logic [NumCtx-1:0][RoundW-1:0] cur_start_q;
  logic [NumCtx-1:0][RingAddrW-1:0] cur_base_q;
  logic [NumCtx-1:0][RingAddrW-1:0] cur_slot_q;
  logic [NumCtx-1:0] cur_first_q;
  logic [NumCtx-1:0][SeqW-1:0] seq_q;  // windows formed
  logic [NumCtx-1:0][SeqW-1:0] take_seq_q;  // sequence number of the next window to take
  logic [NumCtx-1:0] abort_q;  // an abort is written and has not yet landed here

  // CARRY WALK STATE
  // The walk holds the taken windows whose carry has not ended, which the
  // scheduler's queue, preparation and solution buffers bound to 12. The take
  // still stops short of the walk's depth, so that a deeper scheduler cannot
  // overrun it. The ready bits lag a cycle and takes are at least two cycles
  // apart, so the count stays below the depth.
  localparam int unsigned WalkDepth = 16;
  localparam int unsigned WalkW = $clog2(WalkDepth);

  logic [NumCtx-1:0][WalkW:0] walk_count_q;  // taken windows from the carrier on
  logic [NumCtx-1:0] walk_owed_q;  // the carrier owes its carry
  logic [NumCtx-1:0][WalkDepth-1:0] walk_none_q;  // per taken window: owes no carry
  logic [NumCtx-1:0][RoundW-1:0] target_start_q;  // window after the carrier
  logic [NumCtx-1:0][RingAddrW-1:0] target_base_q;
  logic [NumCtx-1:0][SeqW-1:0] target_seq_q;
  logic [NumCtx-1:0] walk_room;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      walk_room[c] = (walk_count_q[c] < (WalkW + 1)'(WalkDepth - 2));
    end
  end

  // WINDOW FORMATION
  exp_t [NumCtx-1:0] cur_exp;
  logic [NumCtx-1:0] form_normal;
  logic [NumCtx-1:0] form_last;
  logic [NumCtx-1:0] exp_finished;
  logic [NumCtx-1:0] exp_switch;
  logic [NumCtx-1:0][RoundW-1:0] present;
  logic [NumCtx-1:0][RoundCntW-1:0] win_rounds;
  logic [NumCtx-1:0][RoundCntW-1:0] win_commit;
  logic [NumCtx-1:0] ready_next;
  logic [NumCtx-1:0] ready_q;
  logic [NumCtx-1:0][RoundCntW-1:0] rounds_q;
  logic [NumCtx-1:0][RoundCntW-1:0] commit_q;
  logic [NumCtx-1:0][RingAddrW-1:0] step_q;  // commit in ring beats, full window
  logic [NumCtx-1:0][RingAddrW-1:0] step_last_q;  // commit in ring beats, last window
  logic [NumCtx-1:0] last_q;
  logic [NumCtx-1:0] trunc_q;
  logic [NumCtx-1:0] take_mask;

  // Both entries form their windows in parallel and the cursor selects the
  // results, to keep the cursor and its fanout off the subtract and compares.
  logic [NumCtx-1:0][1:0] entry_normal;
  logic [NumCtx-1:0][1:0] entry_last;
  logic [NumCtx-1:0][1:0] entry_finished;
  logic [NumCtx-1:0][1:0] entry_ready;
  logic [NumCtx-1:0][1:0][RoundW-1:0] entry_present;
  logic [NumCtx-1:0][1:0][RingAddrW-1:0] entry_step;
  logic [NumCtx-1:0][1:0][RingAddrW-1:0] entry_step_last;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      for (int e = 0; e < 2; e++) begin
        logic ended;
        logic [RoundW-1:0] width;
        entry_present[c][e] = exp_q[c][e].arrived - cur_start_q[c];
        width = RoundW'(exp_q[c][e].rounds);
        ended = exp_q[c][e].final_seen || exp_q[c][e].trunc || exp_q[c][e].aborted;

        // a window of W rounds leaves unless its last round is the final round
        entry_normal[c][e] = (entry_present[c][e] > width) ||
                             ((entry_present[c][e] == width) && !exp_q[c][e].final_seen);
        entry_last[c][e] = !entry_normal[c][e] && (exp_q[c][e].final_seen || exp_q[c][e].trunc) &&
                           (entry_present[c][e] != '0);
        entry_finished[c][e] = exp_q[c][e].valid && ended && !entry_normal[c][e] &&
                               !entry_last[c][e];
        entry_ready[c][e] = exp_q[c][e].valid && (entry_normal[c][e] || entry_last[c][e]);
        entry_step[c][e] = RingAddrW'(exp_q[c][e].commit * exp_q[c][e].bpr);
        entry_step_last[c][e] = RingAddrW'(RoundCntW'(entry_present[c][e]) * exp_q[c][e].bpr);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      cur_exp[c] = exp_q[c][cur_idx_q[c]];
      present[c] = entry_present[c][cur_idx_q[c]];
      form_normal[c] = entry_normal[c][cur_idx_q[c]];
      form_last[c] = entry_last[c][cur_idx_q[c]];
      exp_finished[c] = entry_finished[c][cur_idx_q[c]] && (walk_count_q[c] == '0);
      exp_switch[c] = !cur_exp[c].valid && exp_q[c][!cur_idx_q[c]].valid;

      win_rounds[c] = form_normal[c] ? cur_exp[c].rounds : RoundCntW'(present[c]);
      win_commit[c] = form_normal[c] ? cur_exp[c].commit : RoundCntW'(present[c]);
      ready_next[c] = entry_ready[c][cur_idx_q[c]] && walk_room[c];
    end
  end

  // The ready vector is registered to keep the job builder's pick off the
  // formation arithmetic. It lags by a cycle, which the builder covers: after
  // a take it is busy for at least two cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready_next & ~take_mask;
    end
  end

  // The window shape is registered with the ready vector and a take uses the
  // registered copy. A window that is ready keeps its shape into the next
  // cycle, because later arrivals leave a full window full and none arrive
  // after the final round or a truncation.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      rounds_q[c] <= win_rounds[c];
      commit_q[c] <= win_commit[c];
      step_q[c] <= entry_step[c][cur_idx_q[c]];
      step_last_q[c] <= entry_step_last[c][cur_idx_q[c]];
      last_q[c] <= form_last[c];
      trunc_q[c] <= form_last[c] && cur_exp[c].trunc;
    end
  end

  assign win_issue_ready = ready_q;

  // NUMBERING AT FORMATION
  // A window is numbered in the cycle the ring event that completes it lands
  // here, whenever it is taken. The arriving experiment keeps the rounds still
  // needed for its next full window, so the test is a compare of a few bits.
  // The take cursor below forms the same windows from the experiment entries.
  logic [   NumCtx-1:0][RoundCntW-1:0] form_left_q;  // rounds still needed for the next full window
  logic [   NumCtx-1:0]                form_any_q;  // a round is present past the next window start
  logic [   NumCtx-1:0]                form_open_q;  // the arriving experiment can form windows
  logic [  CtxIdxW-1:0]                evt_idx;
  logic [RoundCntW-1:0]                form_rounds;
  logic [RoundCntW-1:0]                form_commit;
  logic [RoundCntW-1:0]                form_need;
  logic                                form_full;
  logic                                form_valid;

  assign evt_idx = ring_win_evt_ctx;

  always_comb begin
    logic arriving;
    arriving = arr_idx_q[evt_idx];
    form_rounds = ring_win_round_first ? ring_win_round_rounds : exp_q[evt_idx][arriving].rounds;
    form_commit = ring_win_round_first ? ring_win_round_commit : exp_q[evt_idx][arriving].commit;
    form_need = ring_win_round_first ? ring_win_round_rounds : form_left_q[evt_idx];
    form_full = (form_need == RoundCntW'(1));
    form_valid  = (ring_win_round_valid && (ring_win_round_first || form_open_q[evt_idx]) &&
                   (ring_win_round_final || form_full)) ||
                  (ring_win_trunc_valid && form_open_q[evt_idx] && form_any_q[evt_idx]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form_left_q <= '0;
      form_any_q  <= '0;
      form_open_q <= '0;
    end else begin
      if (ring_win_round_valid) begin
        if (ring_win_round_final) begin
          form_open_q[evt_idx] <= 1'b0;
        end else if (form_full) begin
          form_open_q[evt_idx] <= 1'b1;
          form_left_q[evt_idx] <= form_commit;
          form_any_q[evt_idx]  <= (form_rounds != form_commit);
        end else begin
          form_open_q[evt_idx] <= 1'b1;
          form_left_q[evt_idx] <= form_need - 1'b1;
          form_any_q[evt_idx]  <= 1'b1;
        end
      end
      if (ring_win_trunc_valid || ring_win_abort_valid) begin
        form_open_q[evt_idx] <= 1'b0;
      end
    end
  end

  // The selection is latched with the number, in the cycle of the formation.
  assign win_ing_form_valid = form_valid;
  assign win_ing_form_bank  = regs_ing_tbl_bank[evt_idx];

  // BANK TABLE
  // One bit per window, addressed by the low bits of its number. The parser
  // holds a third experiment of a context until the take cursor has left one
  // of two, and one experiment has at most 128 ring rounds and two rounds
  // passed at an abort formed and not taken, so fewer than 512 are open.
  localparam int unsigned BankIdxW = RingAddrW + 2;

  logic                        bank_wr_en;
  logic [CtxIdxW+BankIdxW-1:0] bank_wr_addr;
  logic                        bank_rd_en;
  logic [CtxIdxW+BankIdxW-1:0] bank_rd_addr;

  assign bank_wr_en   = form_valid;
  assign bank_wr_addr = {evt_idx, seq_q[evt_idx][BankIdxW-1:0]};
  assign bank_rd_en   = |issue_win_take_hot;
  assign bank_rd_addr = {issue_win_take_ctx, take_seq_q[issue_win_take_ctx][BankIdxW-1:0]};

  lbv_ram_1r1w #(
      .Depth(NumCtx * (1 << BankIdxW)),
      .Width(1)
  ) u_bank_ram (
      .clk    (clk),
      .wr_en  (bank_wr_en),
      .wr_addr(bank_wr_addr),
      .wr_data(regs_ing_tbl_bank[evt_idx]),
      .rd_en  (bank_rd_en),
      .rd_addr(bank_rd_addr),
      .rd_data(win_issue_bank)
  );

  // CARRY WALK
  // The carrier is the oldest taken window whose carry has not ended. Windows
  // are taken ahead of it as the scheduler accepts them, and the carry is
  // aimed at the window after it. The carrier moves on at the end of its carry, or at once when it
  // owes none (it is last or aborted). Each taken window leaves one bit that
  // says whether it owes a carry, read when it becomes the carrier.
  logic [NumCtx-1:0] walk_done;  // the carrier's carry ended
  logic [NumCtx-1:0] walk_step;  // the carrier moves on
  logic [NumCtx-1:0] take_owes;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      // A carry end met after an abort has cleared the walk is dropped.
      walk_done[c] = ring_win_carry_done_valid && (ring_win_carry_done_ctx == CtxIdxW'(c)) &&
                     walk_owed_q[c];
      walk_step[c] = (walk_count_q[c] != '0) && (walk_done[c] || !walk_owed_q[c]);
      take_owes[c] = !last_q[c] && !cur_exp[c].aborted && !abort_q[c] && !regs_ing_abort[c];
    end
  end

  // The abort pulse clears the walk whatever else meets it in its cycle: no
  // window after the abort waits for a carry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_count_q   <= '0;
      walk_owed_q    <= '0;
      walk_none_q    <= '0;
      target_start_q <= '0;
      target_base_q  <= '0;
      target_seq_q   <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic take;
        logic [WalkW:0] count_next;
        logic [WalkW-1:0] next_slot;
        take = issue_win_take_hot[c];
        count_next = walk_count_q[c] + (WalkW + 1)'(take) - (WalkW + 1)'(walk_step[c]);
        next_slot = target_seq_q[c][WalkW-1:0];

        if (take) begin
          walk_none_q[c][take_seq_q[c][WalkW-1:0]] <= !take_owes[c];
        end

        if (regs_ing_abort[c]) begin
          walk_count_q[c] <= '0;
          walk_owed_q[c]  <= 1'b0;
        end else begin
          walk_count_q[c] <= count_next;
          if (walk_step[c]) begin
            // the window after the carrier becomes the carrier, taken now or before
            if (count_next == '0) begin
              walk_owed_q[c] <= 1'b0;
            end else if (take && (walk_count_q[c] == (WalkW + 1)'(1))) begin
              walk_owed_q[c] <= take_owes[c];
            end else begin
              walk_owed_q[c] <= !walk_none_q[c][next_slot];
            end
            target_start_q[c] <= target_start_q[c] + RoundW'(cur_exp[c].commit);
            target_base_q[c]  <= target_base_q[c] + entry_step[c][cur_idx_q[c]];
            target_seq_q[c]   <= target_seq_q[c] + 1'b1;
          end else if (take && (walk_count_q[c] == '0)) begin
            walk_owed_q[c]    <= take_owes[c];
            target_start_q[c] <= cur_start_q[c] + RoundW'(commit_q[c]);
            target_base_q[c]  <= cur_base_q[c] + step_q[c];
            target_seq_q[c]   <= take_seq_q[c] + 1'b1;
          end
        end
      end
    end
  end

  // The wait names the window after the carrier, from the carrier's take on.
  // Every later window of the experiment waits too, and the scheduler orders
  // those from the same report.
  assign win_ing_carry_wait = walk_owed_q;
  assign win_ing_carry_seq  = target_seq_q;

  // SELECTED WINDOW
  logic [CtxIdxW-1:0] take_idx;
  assign take_idx  = issue_win_take_ctx;

  assign take_mask = issue_win_take_hot;

  always_comb begin
    win_issue_tag             = cur_exp[take_idx].tag;
    win_issue_seq             = take_seq_q[take_idx];
    win_issue_start           = cur_start_q[take_idx];
    win_issue_rounds          = rounds_q[take_idx];
    win_issue_commit          = commit_q[take_idx];
    win_issue_base            = cur_base_q[take_idx];
    win_issue_slot            = cur_slot_q[take_idx];
    win_issue_bpr             = cur_exp[take_idx].bpr;
    win_issue_flags.aborted   = cur_exp[take_idx].aborted || abort_q[take_idx];
    win_issue_flags.truncated = trunc_q[take_idx];
    win_issue_flags.exp_first = cur_first_q[take_idx];
    win_issue_flags.exp_last  = last_q[take_idx];
  end

  // CARRY LOOKUP
  // A carry is aimed at the window after the carrier. Its round is in range
  // when that window starts at it or at one of the two rounds before it, so
  // every test is an equality compare of registers. While the walk holds a
  // carrier the take cursor stays in its experiment, so the cursor's entry is
  // the carry's. The compares are made for both entries, and the selects come
  // after them. The ring beats of the three rounds are summed beside the
  // compares.
  logic [CtxIdxW-1:0]                qry_idx;
  logic [ NumCtx-1:0][          2:0] qry_at;  // one-hot, window start k rounds back
  logic [ NumCtx-1:0][RingAddrW-1:0] qry_beat;
  logic [ NumCtx-1:0]                qry_in_range;
  logic [ NumCtx-1:0]                qry_present;
  logic [        2:0][   RoundW-1:0] qry_back;
  assign qry_idx  = ring_win_qry_ctx;
  assign qry_back = {ring_win_qry_round_back, ring_win_qry_round};

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [1:0][2:0] arrived_at;
      logic [2:0] arrived_back;
      logic [RingAddrW-1:0] base;
      logic [RingAddrW-1:0] bpr;
      for (int k = 0; k < 3; k++) begin
        qry_at[c][k] = (target_start_q[c] == qry_back[k]);
        for (int e = 0; e < 2; e++) begin
          arrived_at[e][k] = (exp_q[c][e].arrived == qry_back[k]);
        end
      end
      arrived_back = cur_idx_q[c] ? arrived_at[1] : arrived_at[0];
      qry_in_range[c] = (qry_at[c] != '0);

      base = target_base_q[c];
      bpr = RingAddrW'(cur_exp[c].bpr);
      qry_beat[c] = qry_at[c][2] ? (base + (bpr << 1)) : qry_at[c][1] ? (base + bpr) : base;

      // In range, the carry's round has arrived unless the arrival count lies
      // between the window start and the carry's round.
      qry_present[c] = !arrived_back[0] && !((qry_at[c][1] || qry_at[c][2]) && arrived_back[1]) &&
                       !(qry_at[c][2] && arrived_back[2]);
    end
  end

  // The tag is compared in both entries, so the entry select comes after the compare.
  logic [NumCtx-1:0][1:0] qry_entry_live;
  logic [NumCtx-1:0]      qry_live;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      for (int e = 0; e < 2; e++) begin
        qry_entry_live[c][e] = exp_q[c][e].valid && !exp_q[c][e].aborted &&
                               (exp_q[c][e].tag == ring_win_qry_tag);
      end
      qry_live[c] = walk_owed_q[c] && qry_entry_live[c][cur_idx_q[c]];
    end
  end

  // LOOKUP REGISTER
  // The answer is registered every cycle and the ring writer uses it in the
  // next, to keep the compares off the ring read address. It is fresh only when
  // the carry kept its context, tag and round and none of the fields above
  // changed for its context at the edge, so a stale answer is never used.
  logic [   NumCtx-1:0] ctx_moves;
  logic                 qry_fresh_q;
  logic                 qry_live_q;
  logic                 qry_in_range_q;
  logic                 qry_present_q;
  logic                 qry_ended_q;
  logic [RingAddrW-1:0] qry_beat_q;
  logic [     BprW-1:0] qry_bpr_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_moves[c] = issue_win_take_hot[c] || exp_switch[c] || exp_finished[c] ||
                     walk_step[c] || regs_ing_abort[c] ||
                     ((ring_win_round_valid || ring_win_trunc_valid || ring_win_abort_valid) &&
                      (ring_win_evt_ctx == CtxIdxW'(c))) ||
                     (ring_win_carry_done_valid && (ring_win_carry_done_ctx == CtxIdxW'(c)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qry_fresh_q <= 1'b0;
    end else begin
      qry_fresh_q <= ring_win_qry_hold && !ctx_moves[qry_idx];
    end
  end

  always_ff @(posedge clk) begin
    qry_live_q <= qry_live[qry_idx];
    qry_in_range_q <= qry_in_range[qry_idx];
    qry_present_q <= qry_present[qry_idx];
    qry_ended_q    <= cur_exp[qry_idx].final_seen || cur_exp[qry_idx].trunc ||
                      cur_exp[qry_idx].aborted;
    qry_beat_q <= qry_beat[qry_idx];
    qry_bpr_q <= cur_exp[qry_idx].bpr;
  end

  assign win_ring_qry_fresh = qry_fresh_q;
  assign win_ring_qry_live = qry_live_q;
  assign win_ring_qry_in_range = qry_in_range_q;
  assign win_ring_qry_present = qry_present_q;
  assign win_ring_qry_ended = qry_ended_q;
  assign win_ring_qry_beat = qry_beat_q;
  assign win_ring_qry_bpr = qry_bpr_q;

  // CONTEXT UPDATES

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_q              <= '0;
      arr_idx_q          <= '0;
      cur_idx_q          <= '0;
      cur_start_q        <= '0;
      cur_base_q         <= '0;
      cur_slot_q         <= '0;
      cur_first_q        <= '0;
      seq_q              <= '0;
      take_seq_q         <= '0;
      abort_q            <= '0;
      win_parse_exp_done <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic take;
        logic evt_here;
        take = issue_win_take_hot[c];
        evt_here = (evt_idx == CtxIdxW'(c));
        win_parse_exp_done[c] <= 1'b0;

        if (form_valid && evt_here) begin
          seq_q[c] <= seq_q[c] + 1'b1;
        end

        // cursor
        // A take is tested first. Its window was ready before the pick, so the
        // experiment can neither switch nor finish in the cycle of the take.
        if (take) begin
          cur_start_q[c] <= cur_start_q[c] + RoundW'(commit_q[c]);
          cur_base_q[c]  <= cur_base_q[c] + (last_q[c] ? step_last_q[c] : step_q[c]);
          cur_slot_q[c]  <= cur_slot_q[c] + RingAddrW'(commit_q[c]);
          cur_first_q[c] <= 1'b0;
          take_seq_q[c]  <= take_seq_q[c] + 1'b1;
        end else if (exp_switch[c]) begin
          cur_idx_q[c]   <= !cur_idx_q[c];
          cur_start_q[c] <= '0;
          cur_base_q[c]  <= exp_q[c][!cur_idx_q[c]].base;
          cur_slot_q[c]  <= exp_q[c][!cur_idx_q[c]].slot;
          cur_first_q[c] <= 1'b1;
        end else if (exp_finished[c]) begin
          exp_q[c][cur_idx_q[c]].valid <= 1'b0;
          win_parse_exp_done[c] <= 1'b1;
        end

        // Every window taken from the pulse until the abort lands leaves
        // aborted. A further abort still on its way keeps the flag.
        if (regs_ing_abort[c]) begin
          abort_q[c] <= 1'b1;
        end else if (ring_win_abort_valid && evt_here && !parse_win_abort_live[c]) begin
          abort_q[c] <= 1'b0;
        end

        // arrivals
        if (ring_win_round_valid && evt_here) begin
          if (ring_win_round_first) begin
            arr_idx_q[c] <= !arr_idx_q[c];
            exp_q[c][!arr_idx_q[c]] <= '{
                valid: 1'b1,
                tag: ring_win_round_tag,
                arrived: RoundW'(1),
                final_seen: ring_win_round_final,
                trunc: 1'b0,
                aborted: 1'b0,
                base: ring_win_round_base,
                slot: ring_win_round_slot,
                bpr: ring_win_round_bpr,
                rounds: ring_win_round_rounds,
                commit: ring_win_round_commit
            };
          end else begin
            exp_q[c][arr_idx_q[c]].arrived <= exp_q[c][arr_idx_q[c]].arrived + 1'b1;
            exp_q[c][arr_idx_q[c]].final_seen <= ring_win_round_final;
          end
        end
        if (ring_win_trunc_valid && evt_here) begin
          exp_q[c][arr_idx_q[c]].trunc <= 1'b1;
        end

        // An abort marks both entries, so every window already formed leaves
        // flagged aborted.
        if (ring_win_abort_valid && evt_here) begin
          exp_q[c][0].aborted <= 1'b1;
          exp_q[c][1].aborted <= 1'b1;
        end
      end
    end
  end

  assign win_ing_seq = seq_q;

endmodule
