// Detector ring writer of the syndrome ingest: round commits, carries, frees and loader reads.
module lbv_ingest_ring
  import lbv_pkg::*;
#(
    parameter  int unsigned NumCtx  = 8,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic clk,
    input logic rst_n,


    // events from the parser
    input  logic                  parse_ring_evt_valid,
    output logic                  ring_parse_evt_pop,
    input  ing_evt_t              parse_ring_evt,
    input  logic     [NumCtx-1:0] parse_ring_abort_live,

    output logic        ring_parse_stage_rd_en,
    output logic [ 3:0] ring_parse_stage_rd_addr,
    input  logic [63:0] parse_ring_stage_rd_data,

    // carries from the commit unit
    input  logic   cmt_ing_carry_valid,
    output logic   cmt_ing_carry_ready,
    input  carry_t cmt_ing_carry,

    // ring frees from the scheduler
    input logic       sch_ing_free_valid,
    input ring_free_t sch_ing_free,

    // detector loader
    input  logic                 eng_ing_rd_valid,
    output logic                 eng_ing_rd_ready,
    input  logic [     CtxW-1:0] eng_ing_rd_ctx,
    input  logic [RingAddrW-1:0] eng_ing_rd_addr,
    output logic                 ing_eng_rd_valid,
    output logic [         63:0] ing_eng_rd_data,

    // window bookkeeping
    output logic                 ring_win_round_valid,
    output logic                 ring_win_trunc_valid,
    output logic                 ring_win_abort_valid,
    output logic [  CtxIdxW-1:0] ring_win_evt_ctx,
    output logic                 ring_win_round_first,
    output logic                 ring_win_round_final,
    output logic [  ExpTagW-1:0] ring_win_round_tag,
    output logic [RingAddrW-1:0] ring_win_round_base,
    output logic [RingAddrW-1:0] ring_win_round_slot,
    output logic [     BprW-1:0] ring_win_round_bpr,
    output logic [RoundCntW-1:0] ring_win_round_rounds,
    output logic [RoundCntW-1:0] ring_win_round_commit,
    output logic                 ring_win_carry_done_valid,
    output logic [  CtxIdxW-1:0] ring_win_carry_done_ctx,

    output logic [CtxIdxW-1:0] ring_win_qry_ctx,
    output logic [ExpTagW-1:0] ring_win_qry_tag,
    output logic [RoundW-1:0] ring_win_qry_round,
    output logic [2:1][RoundW-1:0] ring_win_qry_round_back,  // the carry's round less 1 and 2
    output logic ring_win_qry_hold,  // the carry keeps its context, tag and round into the next cycle
    input logic win_ring_qry_fresh,
    input logic win_ring_qry_live,
    input logic win_ring_qry_in_range,
    input logic win_ring_qry_present,
    input logic win_ring_qry_ended,
    input logic [RingAddrW-1:0] win_ring_qry_beat,  // ring beat of the carry's round
    input logic [BprW-1:0] win_ring_qry_bpr,

    // round info (schedule ID and arrival cycle) for the job builder
    output logic                         ring_issue_info_wr_en,
    output logic [CtxIdxW+RingAddrW-1:0] ring_issue_info_wr_addr,
    output logic [           SchedW-1:0] ring_issue_info_wr_sched,
    output logic [        DeadlineW-1:0] ring_issue_info_wr_stamp
);

  localparam int unsigned RingAw = CtxIdxW + RingAddrW;
  localparam int unsigned PrevAw = CtxIdxW + 3;
  localparam int unsigned CarryAw = CtxIdxW + 5;
  localparam int unsigned RingCap = 1 << RingAddrW;

  // PER-CONTEXT RING STATE
  // Pointers carry one wrap bit so that a full ring differs from an empty one.
  logic   [NumCtx-1:0][  RingAddrW:0]      wr_ptr_q;
  logic   [NumCtx-1:0][  RingAddrW:0]      free_ptr_q;
  logic   [NumCtx-1:0][  RingAddrW:0]      used_q;  // write minus free pointer
  logic   [NumCtx-1:0][          7:0]      room_q;  // bit k: room for a round of k + 1 beats
  logic   [NumCtx-1:0][RingAddrW-1:0]      slot_q;
  logic   [NumCtx-1:0][          3:0][7:0] cbuf_valid_q;  // early carries per round mod 4 and beat
  logic   [NumCtx-1:0][         15:0]      tag_live_q;  // experiments whose frees still count

  // CARRY INPUT REGISTER
  logic                                    carry_valid_q;
  carry_t                                  carry_q;
  logic   [       2:1][   RoundW-1:0]      carry_round_back_q;
  logic                                    carry_seen_q;  // carry_q has held a carry since reset
  logic                                    carry_take;
  logic                                    carry_same;

  assign cmt_ing_carry_ready = rst_n && !carry_valid_q;
  assign carry_take = cmt_ing_carry_valid && cmt_ing_carry_ready;

  // OPERATION SELECT
  logic [CtxIdxW-1:0] evt_idx;
  logic [NumCtx-1:0] ctx_room;
  logic evt_room;
  logic [BprW-1:0] beat_q;  // next beat of the round being committed
  logic busy_q;  // beat_q is not zero
  logic last_q;  // beat_q is the round's last beat
  logic commit_busy;
  logic sel_commit;
  logic sel_carry;
  logic sel_trunc;
  logic sel_abort;
  logic sel_pass;
  logic evt_pass;
  logic commit_last;

  assign evt_idx = parse_ring_evt.ctx[CtxIdxW-1:0];

  // The room of each context is kept for every round length beside its count,
  // so the head's one-hot length and context pick a register bit and no
  // compare of the count lies ahead of the commit select.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_room[c] = |(room_q[c] & parse_ring_evt.bpr_hot);
    end
  end

  assign evt_room = |(ctx_room & parse_ring_evt.ctx_hot[NumCtx-1:0]);

  // A round of a context whose abort is on its way is passed to the window
  // bookkeeping without a write, because its window, if it forms one, is
  // aborted. This keeps the abort event behind it from waiting for room.
  assign evt_pass = |(parse_ring_abort_live & parse_ring_evt.ctx_hot[NumCtx-1:0]);
  assign commit_busy = busy_q;

  // The loader owns the ring read port, so a carry waits while it reads. A
  // carry also waits while the window is a cycle behind the ring, because its
  // lookup must see the rounds, truncations and aborts already taken, and
  // while the registered lookup is not fresh. No round starts in those
  // cycles, so the carry keeps its priority.
  // The loader's read valid arrives too late for the used counts and room
  // bits, so the select looks only at the read of the cycle before. On that
  // read one round, truncation or abort may pass a waiting carry. The carry
  // then holds back every later one and starts in the first cycle with no
  // loader read.
  logic win_evt_q;
  logic loader_s1;
  logic carry_passed_q;  // an event has passed the waiting carry

  always_comb begin
    sel_commit = 1'b0;
    sel_carry  = 1'b0;
    sel_trunc  = 1'b0;
    sel_abort  = 1'b0;
    sel_pass   = 1'b0;
    if (commit_busy) begin
      sel_commit = 1'b1;
    end else if (carry_valid_q && (!loader_s1 || carry_passed_q)) begin
      sel_carry = !win_evt_q && win_ring_qry_fresh && !eng_ing_rd_valid;
    end else if (parse_ring_evt_valid) begin
      if (parse_ring_evt.aborted) begin
        sel_abort = 1'b1;
      end else if (parse_ring_evt.trunc) begin
        sel_trunc = 1'b1;
      end else if (evt_pass) begin
        sel_pass = 1'b1;
      end else if (evt_room) begin
        sel_commit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_passed_q <= 1'b0;
    end else if (sel_carry) begin
      carry_passed_q <= 1'b0;
    end else if (carry_valid_q && !commit_busy &&
                 (sel_commit || sel_trunc || sel_abort || sel_pass)) begin
      carry_passed_q <= 1'b1;
    end
  end

  // A commit starts at beat 0, where the first beat is also the last only for a
  // one-beat round. This keeps the beat compare off the select. The head event
  // stays until its last beat, so whether the next beat is the last is compared
  // a cycle ahead and registered, to keep the compare off the used counts.
  assign commit_last = sel_commit && (commit_busy ? last_q : parse_ring_evt.one_beat);
  assign ring_parse_evt_pop = commit_last || sel_trunc || sel_abort || sel_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      busy_q <= 1'b0;
      last_q <= 1'b0;
    end else if (sel_commit) begin
      beat_q <= commit_last ? '0 : beat_q + 1'b1;
      busy_q <= !commit_last;
      last_q <= (beat_q + 1'b1 == parse_ring_evt.beat_last);
    end
  end

  // ROUND COMMIT, STAGE 0
  logic [       1:0] commit_slot;
  logic [       2:0] commit_beat;
  logic              commit_use_cbuf;
  logic [RingAw-1:0] commit_ring_addr;

  assign commit_slot = parse_ring_evt.round[1:0];

  logic unused_round;
  assign unused_round = ^parse_ring_evt.round[RoundW-1:2];
  assign commit_beat = beat_q[2:0];
  assign commit_use_cbuf = !parse_ring_evt.first && cbuf_valid_q[evt_idx][commit_slot][commit_beat];
  assign commit_ring_addr = {evt_idx, wr_ptr_q[evt_idx][RingAddrW-1:0] + RingAddrW'(beat_q)};

  assign ring_parse_stage_rd_en = sel_commit;
  assign ring_parse_stage_rd_addr = {parse_ring_evt.buffer, commit_beat};

  // CARRY, STAGE 0
  logic [CtxIdxW-1:0] carry_idx;
  logic carry_data;
  logic carry_to_ring;
  logic carry_to_cbuf;
  logic carry_cbuf_rmw;
  logic carry_done;
  logic [RingAddrW-1:0] carry_ring_beat;
  logic [1:0] carry_slot;

  assign carry_idx = carry_q.ctx[CtxIdxW-1:0];
  assign ring_win_qry_ctx = carry_idx;
  assign ring_win_qry_tag = carry_q.exp_tag;
  assign ring_win_qry_round = carry_q.round;
  assign ring_win_qry_round_back = carry_round_back_q;

  assign carry_data = sel_carry && win_ring_qry_live && !carry_q.only_done &&
                      win_ring_qry_in_range && (BprW'(carry_q.beat) < win_ring_qry_bpr);
  assign carry_to_ring = carry_data && win_ring_qry_present;
  assign carry_to_cbuf = carry_data && !win_ring_qry_present && !win_ring_qry_ended;
  assign carry_slot = carry_q.round[1:0];
  assign carry_cbuf_rmw = carry_to_cbuf && cbuf_valid_q[carry_idx][carry_slot][carry_q.beat];
  assign carry_done = sel_carry && win_ring_qry_live && carry_q.done;
  assign carry_ring_beat = win_ring_qry_beat + RingAddrW'(carry_q.beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_valid_q <= 1'b0;
    end else if (carry_take) begin
      carry_valid_q <= 1'b1;
    end else if (sel_carry) begin
      carry_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_seen_q <= 1'b0;
    end else if (carry_take) begin
      carry_seen_q <= 1'b1;
    end
  end

  // The beats of one round share a lookup, so a carry that follows one of the
  // same context, tag and round finds the registered answer fresh.
  assign carry_same = carry_seen_q && (cmt_ing_carry.ctx == carry_q.ctx) &&
                      (cmt_ing_carry.exp_tag == carry_q.exp_tag) &&
                      (cmt_ing_carry.round == carry_q.round);
  assign ring_win_qry_hold = !carry_take || carry_same;

  // The two rounds before the carry's are formed on arrival, so the window's range check is
  // made of equality compares.
  always_ff @(posedge clk) begin
    if (carry_take) begin
      carry_q               <= cmt_ing_carry;
      carry_round_back_q[1] <= cmt_ing_carry.round - RoundW'(1);
      carry_round_back_q[2] <= cmt_ing_carry.round - RoundW'(2);
    end
  end

  // RAM READS, STAGE 0
  logic              ring_rd_en;
  logic [RingAw-1:0] ring_rd_addr;
  logic              loader_fire;

  assign eng_ing_rd_ready = rst_n;

  logic unused_ctx;
  assign unused_ctx = ^{eng_ing_rd_ctx, parse_ring_evt.ctx, carry_q.ctx, sch_ing_free.ctx};
  assign loader_fire = eng_ing_rd_valid && eng_ing_rd_ready;
  assign ring_rd_en = loader_fire || carry_to_ring;
  assign ring_rd_addr = loader_fire ? {eng_ing_rd_ctx[CtxIdxW-1:0], eng_ing_rd_addr} :
                                      {carry_idx, carry_ring_beat};

  logic               prev_rd_en;
  logic [ PrevAw-1:0] prev_addr_s0;
  logic               cbuf_rd_en;
  logic [CarryAw-1:0] cbuf_addr_s0;

  assign prev_rd_en = sel_commit && !parse_ring_evt.first;
  assign prev_addr_s0 = {evt_idx, commit_beat};
  // A carry reads its early-carry word whether or not it is added there, which
  // keeps the window lookup off the read enable. Stage 1 uses the word only
  // for an accumulation.
  assign cbuf_rd_en = (sel_commit && commit_use_cbuf) || sel_carry;
  assign cbuf_addr_s0 = sel_commit ? {evt_idx, commit_slot, commit_beat} :
                                     {carry_idx, carry_slot, carry_q.beat};

  // STAGE 1 REGISTERS
  logic               commit_s1;
  logic               first_s1;
  logic               use_cbuf_s1;
  logic               carry_ring_s1;
  logic               carry_rmw_s1;
  logic               carry_wr_s1;
  logic               carry_done_s1;
  logic [CtxIdxW-1:0] ctx_s1;
  logic [ RingAw-1:0] ring_addr_s1;
  logic [ PrevAw-1:0] prev_addr_s1;
  logic [CarryAw-1:0] cbuf_addr_s1;
  logic [       63:0] bits_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_s1     <= 1'b0;
      carry_ring_s1 <= 1'b0;
      carry_rmw_s1  <= 1'b0;
      carry_wr_s1   <= 1'b0;
      carry_done_s1 <= 1'b0;
      loader_s1     <= 1'b0;
    end else begin
      commit_s1     <= sel_commit;
      carry_ring_s1 <= carry_to_ring;
      carry_rmw_s1  <= carry_cbuf_rmw;
      carry_wr_s1   <= carry_to_cbuf && !carry_cbuf_rmw;
      carry_done_s1 <= carry_done;
      loader_s1     <= loader_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_commit || sel_carry) begin
      first_s1     <= parse_ring_evt.first;
      use_cbuf_s1  <= commit_use_cbuf;
      ctx_s1       <= sel_commit ? evt_idx : carry_idx;
      ring_addr_s1 <= sel_commit ? commit_ring_addr : {carry_idx, carry_ring_beat};
      prev_addr_s1 <= prev_addr_s0;
      cbuf_addr_s1 <= cbuf_addr_s0;
      bits_s1      <= carry_q.bits;
    end
  end

  // RAMS AND SAME-CYCLE FORWARDING
  // Each wrapper returns old data when a read meets a write of the same word,
  // so the write of the previous cycle is kept and forwarded at stage 1.
  logic               ring_wr_en;
  logic [ RingAw-1:0] ring_wr_addr;
  logic [       63:0] ring_wr_data;
  logic [       63:0] ring_rd_data;
  logic               ring_last_en_q;
  logic [ RingAw-1:0] ring_last_addr_q;
  logic [       63:0] ring_last_data_q;

  logic               prev_wr_en;
  logic [       63:0] prev_rd_data;
  logic               prev_last_en_q;
  logic [ PrevAw-1:0] prev_last_addr_q;
  logic [       63:0] prev_last_data_q;

  logic               cbuf_wr_en;
  logic [       63:0] cbuf_wr_data;
  logic [       63:0] cbuf_rd_data;
  logic               cbuf_last_en_q;
  logic [CarryAw-1:0] cbuf_last_addr_q;
  logic [       63:0] cbuf_last_data_q;

  logic [       63:0] ring_old;
  logic [       63:0] prev_old;
  logic [       63:0] cbuf_old;

  assign ring_old = (ring_last_en_q && (ring_last_addr_q == ring_addr_s1)) ? ring_last_data_q :
                                                                            ring_rd_data;
  assign prev_old = (prev_last_en_q && (prev_last_addr_q == prev_addr_s1)) ? prev_last_data_q :
                                                                            prev_rd_data;
  assign cbuf_old = (cbuf_last_en_q && (cbuf_last_addr_q == cbuf_addr_s1)) ? cbuf_last_data_q :
                                                                            cbuf_rd_data;

  // STAGE 1 WRITES
  logic [63:0] measured_s1;
  logic [63:0] detectors_s1;

  assign measured_s1  = parse_ring_stage_rd_data;
  assign detectors_s1 = measured_s1 ^ (first_s1 ? '0 : prev_old) ^ (use_cbuf_s1 ? cbuf_old : '0);

  assign ring_wr_en   = commit_s1 || carry_ring_s1;
  assign ring_wr_addr = ring_addr_s1;
  assign ring_wr_data = commit_s1 ? detectors_s1 : (ring_old ^ bits_s1);
  assign prev_wr_en   = commit_s1;
  assign cbuf_wr_en   = carry_rmw_s1 || carry_wr_s1;
  assign cbuf_wr_data = carry_rmw_s1 ? (cbuf_old ^ bits_s1) : bits_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_last_en_q <= 1'b0;
      prev_last_en_q <= 1'b0;
      cbuf_last_en_q <= 1'b0;
    end else begin
      ring_last_en_q <= ring_wr_en;
      prev_last_en_q <= prev_wr_en;
      cbuf_last_en_q <= cbuf_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_wr_en) begin
      ring_last_addr_q <= ring_wr_addr;
      ring_last_data_q <= ring_wr_data;
    end
    if (prev_wr_en) begin
      prev_last_addr_q <= prev_addr_s1;
      prev_last_data_q <= measured_s1;
    end
    if (cbuf_wr_en) begin
      cbuf_last_addr_q <= cbuf_addr_s1;
      cbuf_last_data_q <= cbuf_wr_data;
    end
  end

  lbv_ram_1r1w #(
      .Depth(NumCtx * RingCap),
      .Width(64)
  ) u_ring_ram (
      .clk    (clk),
      .wr_en  (ring_wr_en),
      .wr_addr(ring_wr_addr),
      .wr_data(ring_wr_data),
      .rd_en  (ring_rd_en),
      .rd_addr(ring_rd_addr),
      .rd_data(ring_rd_data)
  );

  lbv_ram_1r1w #(
      .Depth(NumCtx * 8),
      .Width(64)
  ) u_prev_ram (
      .clk    (clk),
      .wr_en  (prev_wr_en),
      .wr_addr(prev_addr_s1),
      .wr_data(measured_s1),
      .rd_en  (prev_rd_en),
      .rd_addr(prev_addr_s0),
      .rd_data(prev_rd_data)
  );

  lbv_ram_1r1w #(
      .Depth(NumCtx * 32),
      .Width(64)
  ) u_carry_ram (
      .clk    (clk),
      .wr_en  (cbuf_wr_en),
      .wr_addr(cbuf_addr_s1),
      .wr_data(cbuf_wr_data),
      .rd_en  (cbuf_rd_en),
      .rd_addr(cbuf_addr_s0),
      .rd_data(cbuf_rd_data)
  );

  // LOADER RESPONSE
  assign ing_eng_rd_valid = loader_s1;
  assign ing_eng_rd_data  = ring_rd_data;

  // RING FREE, STAGE 0
  // A free is applied in the cycle after it arrives, to keep the scheduler's
  // register off the used-count adders. Its distance is formed on arrival, from
  // the upto of a free of the same context still in stage 1 when there is one,
  // and an abort of its context in the arrival cycle drops it.
  logic [CtxIdxW-1:0] free_idx;
  logic [RingAddrW-1:0] free_delta;
  logic [RingAddrW-1:0] free_delta_fwd;
  logic free_live;
  logic free_forward;
  logic free_valid_q;
  logic [CtxIdxW-1:0] free_idx_q;
  logic [RingAddrW-1:0] free_upto_q;
  logic [RingAddrW-1:0] free_delta_q;

  // RING FREE, STAGE 1
  logic [RingAddrW:0] free_used;
  logic free_ok;

  assign free_idx = sch_ing_free.ctx[CtxIdxW-1:0];
  assign free_delta = sch_ing_free.upto - free_ptr_q[free_idx][RingAddrW-1:0];
  assign free_delta_fwd = sch_ing_free.upto - free_upto_q;
  assign free_live = sch_ing_free_valid && tag_live_q[free_idx][sch_ing_free.exp_tag] &&
                     !(sel_abort && (evt_idx == free_idx));
  assign free_forward = free_ok && (free_idx_q == free_idx);

  assign free_used = used_q[free_idx_q];
  assign free_ok = free_valid_q && ({1'b0, free_delta_q} <= free_used);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else if (free_live || free_valid_q) begin
      free_valid_q <= free_live;
    end
  end

  always_ff @(posedge clk) begin
    if (free_live) begin
      free_idx_q   <= free_idx;
      free_upto_q  <= sch_ing_free.upto;
      free_delta_q <= free_forward ? free_delta_fwd : free_delta;
    end
  end

  // CONTEXT STATE UPDATES
  function automatic logic [7:0] room_for(input logic [RingAddrW:0] used);
    for (int k = 0; k < 8; k++) begin
      room_for[k] = (used <= (RingAddrW + 1)'(RingCap - k - 1));
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      free_ptr_q   <= '0;
      used_q       <= '0;
      room_q       <= '1;
      slot_q       <= '0;
      cbuf_valid_q <= '0;
      tag_live_q   <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic evt_here;
        logic free_here;
        logic commit_here;
        logic [RingAddrW:0] used_plus;
        logic [RingAddrW:0] used_minus;
        logic [RingAddrW:0] used_both;
        evt_here    = parse_ring_evt.ctx_hot[c];
        free_here   = free_ok && (free_idx_q == CtxIdxW'(c));
        commit_here = commit_last && evt_here;

        // The three sums form beside the commit select, which only picks one, because
        // the select and a sum behind it do not fit one cycle.
        used_plus  = used_q[c] + (RingAddrW + 1)'(parse_ring_evt.bpr);
        used_minus = used_q[c] - (RingAddrW + 1)'(free_delta_q);
        used_both  = used_plus - (RingAddrW + 1)'(free_delta_q);

        if (free_here) begin
          free_ptr_q[c] <= free_ptr_q[c] + (RingAddrW + 1)'(free_delta_q);
        end
        if (free_here && commit_here) begin
          used_q[c] <= used_both;
          room_q[c] <= room_for(used_both);
        end else if (free_here) begin
          used_q[c] <= used_minus;
          room_q[c] <= room_for(used_minus);
        end else if (commit_here) begin
          used_q[c] <= used_plus;
          room_q[c] <= room_for(used_plus);
        end

        if (sel_commit && evt_here && commit_use_cbuf) begin
          cbuf_valid_q[c][commit_slot][commit_beat] <= 1'b0;
        end
        if (carry_to_cbuf && (carry_idx == CtxIdxW'(c))) begin
          cbuf_valid_q[c][carry_slot][carry_q.beat] <= 1'b1;
        end

        if (commit_last && evt_here) begin
          wr_ptr_q[c] <= wr_ptr_q[c] + (RingAddrW + 1)'(parse_ring_evt.bpr);
          slot_q[c]   <= slot_q[c] + 1'b1;
          if (parse_ring_evt.first) begin
            tag_live_q[c][parse_ring_evt.tag] <= 1'b1;
          end
          if (parse_ring_evt.final_round || parse_ring_evt.first) begin
            cbuf_valid_q[c] <= '0;
          end
        end

        if (sel_trunc && evt_here) begin
          cbuf_valid_q[c] <= '0;
        end

        // An abort empties the ring at once. Frees still on their way for the
        // aborted experiments are then ignored through their tags.
        if (sel_abort && evt_here) begin
          cbuf_valid_q[c] <= '0;
          free_ptr_q[c]   <= wr_ptr_q[c];
          used_q[c]       <= '0;
          room_q[c]       <= '1;
          tag_live_q[c]   <= '0;
        end
      end
    end
  end

  // WINDOW BOOKKEEPING
  // The window takes each ring event a cycle later, to keep the head's room
  // check and the commit select off the window's update enables.
  logic                 win_round_q;
  logic                 win_trunc_q;
  logic                 win_abort_q;
  logic [  CtxIdxW-1:0] win_ctx_q;
  logic                 win_first_q;
  logic                 win_final_q;
  logic [  ExpTagW-1:0] win_tag_q;
  logic [RingAddrW-1:0] win_base_q;
  logic [RingAddrW-1:0] win_slot_q;
  logic [     BprW-1:0] win_bpr_q;
  logic [RoundCntW-1:0] win_rounds_q;
  logic [RoundCntW-1:0] win_commit_q;

  assign win_evt_q = win_round_q || win_trunc_q || win_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_round_q <= 1'b0;
      win_trunc_q <= 1'b0;
      win_abort_q <= 1'b0;
    end else begin
      win_round_q <= commit_last || sel_pass;
      win_trunc_q <= sel_trunc;
      win_abort_q <= sel_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_last || sel_trunc || sel_abort || sel_pass) begin
      win_ctx_q    <= evt_idx;
      win_first_q  <= parse_ring_evt.first;
      win_final_q  <= parse_ring_evt.final_round;
      win_tag_q    <= parse_ring_evt.tag;
      win_base_q   <= wr_ptr_q[evt_idx][RingAddrW-1:0];
      win_slot_q   <= slot_q[evt_idx];
      win_bpr_q    <= parse_ring_evt.bpr;
      win_rounds_q <= parse_ring_evt.rounds;
      win_commit_q <= parse_ring_evt.commit;
    end
  end

  assign ring_win_round_valid = win_round_q;
  assign ring_win_trunc_valid = win_trunc_q;
  assign ring_win_abort_valid = win_abort_q;
  assign ring_win_evt_ctx = win_ctx_q;
  assign ring_win_round_first = win_first_q;
  assign ring_win_round_final = win_final_q;
  assign ring_win_round_tag = win_tag_q;
  assign ring_win_round_base = win_base_q;
  assign ring_win_round_slot = win_slot_q;
  assign ring_win_round_bpr = win_bpr_q;
  assign ring_win_round_rounds = win_rounds_q;
  assign ring_win_round_commit = win_commit_q;
  assign ring_win_carry_done_valid = carry_done_s1;
  assign ring_win_carry_done_ctx = ctx_s1;

  assign ring_issue_info_wr_en = commit_last;
  assign ring_issue_info_wr_addr = {evt_idx, slot_q[evt_idx]};
  assign ring_issue_info_wr_sched = parse_ring_evt.sched;
  assign ring_issue_info_wr_stamp = parse_ring_evt.stamp;

endmodule
