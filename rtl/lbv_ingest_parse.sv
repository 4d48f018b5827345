// Round packet parser of the syndrome ingest, with the staging buffers and the event queue.
module lbv_ingest_parse
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [DeadlineW-1:0] ing_cycle,

    input  logic        s_axis_syn_tvalid,
    output logic        s_axis_syn_tready,
    input  logic [63:0] s_axis_syn_tdata,
    input  logic        s_axis_syn_tlast,

    input ctx_cfg_t [NumCtx-1:0] regs_ing_cfg,
    input logic     [NumCtx-1:0] regs_ing_abort,
    input logic                  regs_ing_abort_next,
    input logic     [NumCtx-1:0] win_parse_exp_done,

    // event queue head
    output logic     parse_ring_evt_valid,
    input  logic     ring_parse_evt_pop,
    output ing_evt_t parse_ring_evt,

    input  logic        ring_parse_stage_rd_en,
    input  logic [ 3:0] ring_parse_stage_rd_addr,
    output logic [63:0] parse_ring_stage_rd_data,

    output logic [NumCtx-1:0] parse_ring_abort_live,  // an abort of the context is on its way

    output logic [NumCtx-1:0]              parse_ing_open,
    output logic [NumCtx-1:0][ RoundW-1:0] parse_ing_expected,
    output logic [NumCtx-1:0][        2:0] parse_ing_last_error,
    output logic [NumCtx-1:0][ExpTagW-1:0] parse_ing_tag,
    output logic                           parse_ing_bad_packet
);

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned EvtDepth = 4;
  localparam int unsigned EvtPtrW = $clog2(EvtDepth);

  typedef enum logic [1:0] {
    StIdle,
    StPayload,
    StDrop
  } parse_state_e;

  // CONTEXT STATE SEEN BY THE PARSER
  logic         [   NumCtx-1:0]              open_q;
  logic         [   NumCtx-1:0][ RoundW-1:0] expected_q;
  logic         [   NumCtx-1:0][        2:0] last_error_q;
  logic         [   NumCtx-1:0][ExpTagW-1:0] tag_q;
  logic         [   NumCtx-1:0][        1:0] exps_q;  // experiments not yet fully issued
  logic         [   NumCtx-1:0]              abort_pend_q;

  // PACKET IN PROGRESS
  parse_state_e                              state_q;
  logic         [  CtxIdxW-1:0]              pkt_idx_q;
  logic         [     CtxW-1:0]              pkt_ctx_q;
  logic                                      pkt_first_q;
  logic                                      pkt_final_q;
  logic         [   RoundW-1:0]              pkt_round_q;
  logic         [   SchedW-1:0]              pkt_sched_q;
  logic         [     BprW-1:0]              pkt_bpr_q;
  logic         [         63:0]              pkt_mask_q;
  logic         [RoundCntW-1:0]              pkt_rounds_q;
  logic         [RoundCntW-1:0]              pkt_commit_q;
  logic         [     BprW-1:0]              beat_q;

  // STAGING BUFFERS AND EVENT QUEUE
  logic                                      buf_wr_q;
  logic         [          1:0]              bufs_used_q;
  ing_evt_t     [ EvtDepth-1:0]              evt_mem_q;
  logic         [  EvtPtrW-1:0]              evt_wr_ptr_q;
  logic         [  EvtPtrW-1:0]              evt_rd_ptr_q;
  logic         [    EvtPtrW:0]              evt_count_q;
  ing_evt_t                                  evt_head_q;
  logic                                      evt_full;

  // HEADER CHECKS
  syn_hdr_t                                  hdr;
  logic         [  CtxIdxW-1:0]              hdr_idx;
  logic                                      hdr_enabled;
  logic                                      hdr_new;
  ingest_err_e                               hdr_code;
  logic         [     BprW-1:0]              hdr_bpr;
  logic         [         63:0]              hdr_mask;
  logic         [   NumCtx-1:0]              hdr_hit;
  logic         [   NumCtx-1:0]              hdr_ctx_new;
  logic         [   NumCtx-1:0]              hdr_ctx_close;
  ingest_err_e  [   NumCtx-1:0]              hdr_ctx_code;

  assign hdr = syn_hdr_t'(s_axis_syn_tdata);

  logic unused_hdr;
  assign unused_hdr = ^{hdr.reserved, hdr.reserved_flags};
  assign hdr_idx = hdr.ctx[CtxIdxW-1:0];
  assign hdr_enabled = (32'(hdr.ctx) < NumCtx) && regs_ing_cfg[hdr_idx].enable;
  assign hdr_bpr = BprW'(({1'b0, regs_ing_cfg[hdr_idx].dets} + 11'd63) >> 6);
  assign hdr_mask = (regs_ing_cfg[hdr_idx].dets[5:0] == '0) ? '1 :
                    ((64'd1 << regs_ing_cfg[hdr_idx].dets[5:0]) - 64'd1);

  // The checks run against every context at once and the header's context
  // picks one, so the beat does not first select the context state.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      hdr_hit[c] = (32'(hdr.ctx) == c);
      hdr_ctx_code[c] = ErrNone;
      hdr_ctx_new[c] = 1'b0;
      if (!regs_ing_cfg[c].enable) begin
        hdr_ctx_code[c] = ErrCtxDisabled;
      end else if (!open_q[c]) begin
        if (hdr.first_round && (hdr.round == '0)) begin
          hdr_ctx_new[c] = 1'b1;
        end else begin
          hdr_ctx_code[c] = ErrSequence;
        end
      end else if (hdr.first_round) begin
        hdr_ctx_code[c] = ErrFirstMid;
      end else if (hdr.round != expected_q[c]) begin
        hdr_ctx_code[c] = ErrSequence;
      end
      hdr_ctx_close[c] = regs_ing_cfg[c].enable && open_q[c] &&
                         (hdr.first_round || (hdr.round != expected_q[c]) || s_axis_syn_tlast);
    end
  end

  always_comb begin
    hdr_code = hdr_enabled ? ErrNone : ErrCtxDisabled;
    hdr_new  = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      if (hdr_hit[c]) begin
        hdr_code = hdr_ctx_code[c];
        hdr_new  = hdr_ctx_new[c];
      end
    end
  end

  // STREAM HANDSHAKE
  // Payload waits for a free staging buffer, and a new experiment waits while the
  // context still holds two experiments whose windows have not all been issued.
  logic beat_fire;
  logic hdr_fire;
  logic pay_fire;
  logic pay_room;
  logic pay_last;
  logic pay_clean;
  logic pay_short;
  logic pay_long;
  logic abort_any;
  logic abort_hold;

  // The stream is held from the cycle after an abort write is taken until the
  // abort event is queued. A header taken in between would be parsed before
  // the abort reached the context and be dropped with the aborted experiment.
  // A packet being dropped is held as well, so tready stays low through the
  // hold in every state.
  assign abort_any = |abort_pend_q;
  assign abort_hold = abort_any || (|regs_ing_abort) || regs_ing_abort_next;
  assign pay_room = (beat_q != '0) || ((bufs_used_q != 2'd2) &&
                                        (!pkt_first_q || (exps_q[pkt_idx_q] != 2'd2)));

  always_comb begin
    s_axis_syn_tready = 1'b0;
    unique case (state_q)
      StIdle:    s_axis_syn_tready = !evt_full && !abort_hold;
      StPayload: s_axis_syn_tready = !evt_full && !abort_hold && pay_room;
      StDrop:    s_axis_syn_tready = !abort_hold;
      default:   s_axis_syn_tready = 1'b0;
    endcase
    s_axis_syn_tready = s_axis_syn_tready && rst_n;
  end

  assign beat_fire = s_axis_syn_tvalid && s_axis_syn_tready;
  assign hdr_fire  = beat_fire && (state_q == StIdle);
  assign pay_fire  = beat_fire && (state_q == StPayload);
  assign pay_last  = (beat_q == pkt_bpr_q - 1'b1);
  assign pay_clean = pay_fire && pay_last && s_axis_syn_tlast;
  assign pay_short = pay_fire && !pay_last && s_axis_syn_tlast;
  assign pay_long  = pay_fire && pay_last && !s_axis_syn_tlast;

  // An abort of the context of the packet in progress takes effect after the
  // beat of its own cycle. The rest of the packet is still parsed: a clean
  // round is then dropped silently, and a wrong length is counted but closes
  // nothing, because the context is already closed.
  logic pkt_abort;
  logic pkt_aborted_q;

  assign pkt_abort = regs_ing_abort[pkt_idx_q];

  // EVENT PUSH
  logic push_round;
  logic push_trunc;
  logic push_abort;
  logic hdr_bad;
  logic hdr_short;
  logic pay_bad;
  logic [CtxIdxW-1:0] abort_idx;
  ing_evt_t push_evt;

  assign hdr_bad = hdr_fire && (hdr_code != ErrNone);
  assign hdr_short = hdr_fire && (hdr_code == ErrNone) && s_axis_syn_tlast;
  assign pay_bad = pay_short || pay_long;

  assign push_round = pay_clean && !pkt_aborted_q;
  assign push_trunc = (hdr_fire && |(hdr_hit & hdr_ctx_close)) ||
                      (pay_bad && !pkt_first_q && !pkt_aborted_q);
  assign push_abort = abort_any && !evt_full;

  always_comb begin
    abort_idx = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (abort_pend_q[c]) begin
        abort_idx = CtxIdxW'(c);
      end
    end
  end

  always_comb begin
    push_evt             = '0;
    push_evt.buffer      = buf_wr_q;
    push_evt.first       = pkt_first_q;
    push_evt.final_round = pkt_final_q;
    push_evt.round       = pkt_round_q;
    push_evt.sched       = pkt_sched_q;
    push_evt.stamp       = ing_cycle;
    push_evt.tag         = tag_q[pkt_idx_q] + {{(ExpTagW - 1) {1'b0}}, pkt_first_q};
    push_evt.bpr         = pkt_bpr_q;
    push_evt.rounds      = pkt_rounds_q;
    push_evt.commit      = pkt_commit_q;
    push_evt.ctx         = pkt_ctx_q;
    if (push_abort) begin
      push_evt.aborted = 1'b1;
      push_evt.ctx = CtxW'(abort_idx);
    end else if (!push_round) begin
      push_evt.trunc = 1'b1;
      if (state_q == StIdle) begin
        push_evt.ctx = hdr.ctx;
      end
    end

    // These fields are decoded on the way into the queue, because the ring's room
    // check and commit select have no time left to decode them from the head.
    for (int c = 0; c < NumCtx; c++) begin
      push_evt.ctx_hot[c] = (push_evt.ctx[CtxIdxW-1:0] == CtxIdxW'(c));
    end
    for (int k = 0; k < 8; k++) begin
      push_evt.bpr_hot[k] = (pkt_bpr_q == BprW'(k + 1));
    end
    push_evt.beat_last = pkt_bpr_q - 1'b1;
    push_evt.one_beat  = (push_evt.beat_last == '0);
  end

  // PARSER STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= StIdle;
      pkt_idx_q     <= '0;
      pkt_ctx_q     <= '0;
      pkt_first_q   <= 1'b0;
      pkt_final_q   <= 1'b0;
      pkt_round_q   <= '0;
      pkt_sched_q   <= '0;
      pkt_bpr_q     <= '0;
      pkt_mask_q    <= '0;
      pkt_rounds_q  <= '0;
      pkt_commit_q  <= '0;
      pkt_aborted_q <= 1'b0;
      beat_q        <= '0;
    end else begin
      if (hdr_fire) begin
        pkt_aborted_q <= regs_ing_abort[hdr_idx];
      end else if ((state_q == StPayload) && pkt_abort) begin
        pkt_aborted_q <= 1'b1;
      end
      if (hdr_fire) begin
        pkt_idx_q    <= hdr_idx;
        pkt_ctx_q    <= hdr.ctx;
        pkt_first_q  <= hdr_new;
        pkt_final_q  <= hdr.final_round;
        pkt_round_q  <= hdr.round;
        pkt_sched_q  <= hdr.sched;
        pkt_bpr_q    <= hdr_bpr;
        pkt_mask_q   <= hdr_mask;
        pkt_rounds_q <= regs_ing_cfg[hdr_idx].rounds;
        pkt_commit_q <= regs_ing_cfg[hdr_idx].commit;
        beat_q       <= '0;
        if (s_axis_syn_tlast) begin
          state_q <= StIdle;
        end else if (hdr_code != ErrNone) begin
          state_q <= StDrop;
        end else begin
          state_q <= StPayload;
        end
      end else if (state_q == StPayload) begin
        if (pay_fire) begin
          beat_q <= beat_q + 1'b1;
          if (s_axis_syn_tlast) begin
            state_q <= StIdle;
          end else if (pay_last) begin
            state_q <= StDrop;
          end
        end
      end else if (state_q == StDrop) begin
        if (beat_fire && s_axis_syn_tlast) begin
          state_q <= StIdle;
        end
      end
    end
  end

  // CONTEXT UPDATES
  logic round_done;
  assign round_done = push_round;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= '0;
      expected_q   <= '0;
      last_error_q <= '0;
      tag_q        <= '0;
      exps_q       <= '0;
      abort_pend_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        // clean round
        if (round_done && (pkt_idx_q == CtxIdxW'(c))) begin
          open_q[c]     <= !pkt_final_q;
          expected_q[c] <= pkt_final_q ? '0 : pkt_round_q + 1'b1;
          if (pkt_first_q) begin
            tag_q[c] <= tag_q[c] + 1'b1;
          end
        end

        // bad or short header
        if (hdr_fire && hdr_hit[c]) begin
          if (hdr_ctx_code[c] != ErrNone) begin
            last_error_q[c] <= hdr_ctx_code[c];
          end else if (s_axis_syn_tlast) begin
            last_error_q[c] <= ErrLength;
          end
          if (hdr_ctx_close[c]) begin
            open_q[c]     <= 1'b0;
            expected_q[c] <= '0;
          end
        end

        // bad payload
        if (pay_bad && (pkt_idx_q == CtxIdxW'(c))) begin
          last_error_q[c] <= ErrLength;
          if (!pkt_first_q && !pkt_aborted_q) begin
            open_q[c]     <= 1'b0;
            expected_q[c] <= '0;
          end
        end

        // experiments in flight
        if ((round_done && pkt_first_q && (pkt_idx_q == CtxIdxW'(c))) != win_parse_exp_done[c]) begin
          if (win_parse_exp_done[c]) begin
            exps_q[c] <= exps_q[c] - 1'b1;
          end else begin
            exps_q[c] <= exps_q[c] + 1'b1;
          end
        end

        // host abort
        if (regs_ing_abort[c]) begin
          open_q[c]       <= 1'b0;
          expected_q[c]   <= '0;
          abort_pend_q[c] <= 1'b1;
        end else if (push_abort && (abort_idx == CtxIdxW'(c))) begin
          abort_pend_q[c] <= 1'b0;
        end
      end
    end
  end

  // ABORTS ON THEIR WAY
  // From the pulse until the context's last abort event leaves the queue, the
  // ring passes the context's rounds queued ahead of that event without
  // writing them, so the abort never waits for ring room.
  logic [NumCtx-1:0][EvtPtrW:0] abort_queued_q;  // abort events of the context in the queue
  logic [NumCtx-1:0]            abort_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_queued_q <= '0;
      abort_live_q   <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic push_here;
        logic pop_here;
        logic [EvtPtrW:0] queued_next;
        push_here = push_abort && (abort_idx == CtxIdxW'(c));
        pop_here = ring_parse_evt_pop && parse_ring_evt.aborted && parse_ring_evt.ctx_hot[c];
        queued_next = abort_queued_q[c] + (EvtPtrW + 1)'(push_here) - (EvtPtrW + 1)'(pop_here);
        abort_queued_q[c] <= queued_next;
        abort_live_q[c]   <= regs_ing_abort[c] || abort_pend_q[c] || (queued_next != '0);
      end
    end
  end

  assign parse_ring_abort_live = abort_live_q;

  // BAD PACKET PULSE
  logic bad_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= 1'b0;
    end else begin
      bad_q <= hdr_bad || hdr_short || pay_bad;
    end
  end
  assign parse_ing_bad_packet = bad_q;

  // STAGING BUFFERS
  // Bits at or above M in the last beat are cleared here, so the ring holds
  // only real detectors.
  logic [63:0] stage_wr_data;

  assign stage_wr_data = pay_last ? (s_axis_syn_tdata & pkt_mask_q) : s_axis_syn_tdata;

  lbv_ram_1r1w #(
      .Depth(16),
      .Width(64)
  ) u_stage_ram (
      .clk    (clk),
      .wr_en  (pay_fire),
      .wr_addr({buf_wr_q, beat_q[2:0]}),
      .wr_data(stage_wr_data),
      .rd_en  (ring_parse_stage_rd_en),
      .rd_addr(ring_parse_stage_rd_addr),
      .rd_data(parse_ring_stage_rd_data)
  );

  logic evt_pop_round;
  assign evt_pop_round = ring_parse_evt_pop && !parse_ring_evt.trunc && !parse_ring_evt.aborted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_q    <= 1'b0;
      bufs_used_q <= '0;
    end else begin
      if (push_round) begin
        buf_wr_q <= !buf_wr_q;
      end
      if (push_round != evt_pop_round) begin
        if (push_round) begin
          bufs_used_q <= bufs_used_q + 1'b1;
        end else begin
          bufs_used_q <= bufs_used_q - 1'b1;
        end
      end
    end
  end

  // EVENT QUEUE
  logic evt_push;
  assign evt_push = push_round || push_trunc || push_abort;
  assign evt_full = (evt_count_q == (EvtPtrW + 1)'(EvtDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_wr_ptr_q <= '0;
      evt_rd_ptr_q <= '0;
      evt_count_q  <= '0;
    end else begin
      if (evt_push) begin
        evt_wr_ptr_q <= evt_wr_ptr_q + 1'b1;
      end
      if (ring_parse_evt_pop) begin
        evt_rd_ptr_q <= evt_rd_ptr_q + 1'b1;
      end
      if (evt_push != ring_parse_evt_pop) begin
        if (evt_push) begin
          evt_count_q <= evt_count_q + 1'b1;
        end else begin
          evt_count_q <= evt_count_q - 1'b1;
        end
      end
    end
  end

  // The free slot at the write pointer is written in every cycle and counts
  // only when pushed, which keeps the header checks off the write enables. The
  // head is kept in its own register, a copy of the entry at the read pointer,
  // so the ring starts its cycle from a register.
  logic evt_mem_wr;
  logic [EvtPtrW-1:0] evt_rd_ptr_next;
  ing_evt_t evt_head_stay;
  ing_evt_t evt_head_next;

  assign evt_mem_wr = !evt_full;
  assign evt_rd_ptr_next = evt_rd_ptr_q + 1'b1;
  assign evt_head_stay = (evt_count_q == '0) ? push_evt : evt_head_q;
  assign evt_head_next = (evt_mem_wr && (evt_wr_ptr_q == evt_rd_ptr_next)) ? push_evt :
                                                                             evt_mem_q[evt_rd_ptr_next];

  always_ff @(posedge clk) begin
    if (evt_mem_wr) begin
      evt_mem_q[evt_wr_ptr_q] <= push_evt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_head_q <= '0;
    end else if (ring_parse_evt_pop) begin
      evt_head_q <= evt_head_next;
    end else begin
      evt_head_q <= evt_head_stay;
    end
  end

  assign parse_ring_evt_valid = (evt_count_q != '0);
  assign parse_ring_evt = evt_head_q;

  // STATUS
  assign parse_ing_open = open_q;
  assign parse_ing_expected = expected_q;
  assign parse_ing_last_error = last_error_q;
  assign parse_ing_tag = tag_q;

endmodule
