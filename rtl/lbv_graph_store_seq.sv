// Issue-order sequencer: walks phases, rounds and groups and names one record to fetch per cycle.
module lbv_graph_store_seq
  import lbv_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // leg
    input  logic                           leg_start,
    input  logic                           leg_flush,
    input  logic [          1:0]           leg_phases,
    input  logic [RoundCntW-1:0]           leg_rounds,
    input  logic [    IterW-1:0]           leg_max_iter,
    input  logic [MaxRounds-1:0][RecW-1:0] leg_rec_base,
    input  logic [MaxRounds-1:0][RecW-1:0] leg_rec_end,
    // fetch
    input  logic                           fetch_ready,
    output logic                           fetch_valid,
    output logic [     RecW-1:0]           fetch_record,
    output logic [RoundIdxW-1:0]           fetch_round,
    output logic                           fetch_group_end,
    output logic                           fetch_second,
    output logic                           fetch_incomplete,
    output logic [    IterW-1:0]           fetch_iter,
    output logic                           seq_done,
    // group_last of the record about to be fetched
    output logic [     RecW-1:0]           seq_pool_gl_addr,
    input  logic                           pool_seq_gl
);

  typedef enum logic [2:0] {
    SeqIdle,
    SeqLoad,
    SeqMask,
    SeqStart,
    SeqRun,
    SeqDone
  } seq_state_e;

  seq_state_e state_q;
  logic [1:0] phase_q;
  logic [IterW-1:0] iter_q;
  logic [RoundIdxW-1:0] round_q;
  logic [MaxRounds-1:0] round_onehot_q;  // round_q decoded
  logic second_q;
  logic [MaxRounds-1:0] active_q;
  logic [MaxRounds-1:0] ahead_q;  // active rounds above round_q
  logic [MaxRounds-1:0][RecW-1:0] cursor_q;
  logic [MaxRounds-1:0] last_q;  // the cursor names the round's last record
  logic [1:0] phases;

  // P of 0 or 1 runs every round in one phase
  assign phases = (leg_phases == 2'd0) ? 2'd1 : leg_phases;

  // The bits below each bit are ORed in log steps, so that synthesis keeps a tree and does
  // not share the terms into a chain.
  function automatic logic [MaxRounds-1:0] first_set(input logic [MaxRounds-1:0] mask);
    logic [MaxRounds-1:0] seen;
    seen = mask;
    for (int step = 1; step < MaxRounds; step *= 2) begin
      seen = seen | (seen << step);
    end
    return mask & ~(seen << 1);
  endfunction

  function automatic logic [RoundIdxW-1:0] index_of(input logic [MaxRounds-1:0] onehot);
    logic [RoundIdxW-1:0] index;
    index = '0;
    for (int j = 0; j < MaxRounds; j++) begin
      if (onehot[j]) index |= RoundIdxW'(j);
    end
    return index;
  endfunction

  // LEG SETUP
  // A leg passes SeqLoad, SeqMask and SeqStart before its first fetch. The phase count fans
  // out to the residue of every round, so the masks are built over three registers and the
  // round pick, the cursor select and the state never start at the phase count.
  // Round j belongs to phase j mod P. The residues are constants per round, so no divider.
  logic [MaxRounds-1:0] round_used;
  logic [2:0][MaxRounds-1:0] round_phase;
  logic [MaxRounds-1:0] used_q;  // rounds with records
  logic [2:0][MaxRounds-1:0] phase_of_q;  // rounds of each residue

  always_comb begin
    for (int j = 0; j < MaxRounds; j++) begin
      logic [1:0] residue;
      case (phases)
        2'd2: residue = 2'(j % 2);
        2'd3: residue = 2'(j % 3);
        default: residue = 2'd0;
      endcase
      round_used[j] = (j < int'(leg_rounds)) && (leg_rec_end[j] != leg_rec_base[j]);
      for (int p = 0; p < 3; p++) begin
        round_phase[p][j] = (residue == 2'(p));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SeqLoad) begin
      used_q     <= round_used;
      phase_of_q <= round_phase;
    end
  end

  // PHASE MASKS
  logic [2:0][MaxRounds-1:0] phase_mask_q;
  logic [2:0][MaxRounds-1:0] phase_first_q;
  logic [2:0] phase_any_q;

  always_ff @(posedge clk) begin
    if (state_q == SeqMask) begin
      for (int p = 0; p < 3; p++) begin
        phase_mask_q[p]  <= used_q & phase_of_q[p];
        phase_first_q[p] <= first_set(used_q & phase_of_q[p]);
        phase_any_q[p]   <= |(used_q & phase_of_q[p]);
      end
    end
  end

  // FIRST PHASE
  logic [1:0] start_phase;
  logic [MaxRounds-1:0] start_rounds;
  logic [MaxRounds-1:0] start_first;

  always_comb begin
    if (phase_any_q[0]) start_phase = 2'd0;
    else if (phase_any_q[1]) start_phase = 2'd1;
    else start_phase = 2'd2;
  end

  assign start_rounds = phase_mask_q[start_phase];
  assign start_first  = phase_first_q[start_phase];

  // FOLLOWING PHASES
  // Each phase is followed by the next one with rounds, or by itself when no other has any.
  // A step past the last phase wraps into the next iteration. Registered in SeqStart, so a
  // phase end selects the following phase with phase_q alone and empty phases cost no cycle.
  logic [2:0][1:0] follow;
  logic [2:0] follow_wraps;
  logic [2:0][1:0] follow_q;
  logic [2:0] follow_wraps_q;
  logic [2:0][MaxRounds-1:0] follow_mask_q;
  logic [2:0][MaxRounds-1:0] follow_first_q;
  logic [2:0][RecW-1:0] follow_record_q;  // first record of the following phase
  logic [2:0] follow_ends_q;  // and whether it is its round's last
  logic [2:0][RecW-1:0] follow_record;
  logic [2:0] follow_ends;
  logic [MaxRounds-1:0] single;  // the round has one record

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      follow[c]       = 2'(c);
      follow_wraps[c] = 1'b1;
      for (int step = 2; step >= 1; step--) begin
        logic [2:0] candidate;
        logic       wraps;
        candidate = 3'(c + step);
        wraps     = (candidate >= {1'b0, phases});
        if (wraps) candidate = candidate - {1'b0, phases};
        if ((2'(step) < phases) && phase_any_q[candidate[1:0]]) begin
          follow[c]       = candidate[1:0];
          follow_wraps[c] = wraps;
        end
      end
    end
  end

  // Every round of the following phase is at its first record when the phase ends, the
  // current round included when it follows itself, so its record comes from the layout.
  always_comb begin
    for (int c = 0; c < 3; c++) begin
      follow_record[c] = '0;
      follow_ends[c]   = 1'b0;
      for (int j = 0; j < MaxRounds; j++) begin
        follow_record[c] = follow_record[c] |
            ({RecW{phase_first_q[follow[c]][j]}} & leg_rec_base[j]);
        follow_ends[c] = follow_ends[c] | (phase_first_q[follow[c]][j] & single[j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SeqStart) begin
      for (int c = 0; c < 3; c++) begin
        follow_q[c]        <= follow[c];
        follow_wraps_q[c]  <= follow_wraps[c];
        follow_mask_q[c]   <= phase_mask_q[follow[c]];
        follow_first_q[c]  <= phase_first_q[follow[c]];
        follow_record_q[c] <= follow_record[c];
        follow_ends_q[c]   <= follow_ends[c];
      end
    end
  end

  logic [1:0] phase_next;
  logic next_wraps;
  logic [MaxRounds-1:0] next_rounds;  // rounds of the phase after this one
  logic [MaxRounds-1:0] next_first;

  assign phase_next  = follow_q[phase_q];
  assign next_wraps  = follow_wraps_q[phase_q];
  assign next_rounds = follow_mask_q[phase_q];
  assign next_first  = follow_first_q[phase_q];

  // CURRENT RECORD
  // The current round's cursor and end flag are copied into registers of their own, so the
  // pool's group_last lookup starts at a register and not behind the 32-way round select.
  logic [RecW-1:0] record_q;
  logic round_ends_q;
  logic round_ends;
  logic group_end;
  logic emit;

  assign round_ends = round_ends_q;
  assign seq_pool_gl_addr = record_q;
  assign group_end = second_q || pool_seq_gl || round_ends;
  assign emit = (state_q == SeqRun) && fetch_ready;

  assign fetch_valid = emit;
  assign fetch_record = record_q;
  assign fetch_round = round_q;
  assign fetch_group_end = group_end;
  assign fetch_second = second_q;
  assign fetch_incomplete = !second_q && !pool_seq_gl && round_ends;
  assign fetch_iter = iter_q;
  assign seq_done = (state_q == SeqDone);

  // NEXT ROUND
  // After a group the next round is the first active one above the current round, wrapping
  // to the lowest; the current round comes back only when it is the last one active. The
  // rounds above are kept in ahead_q rather than compared with round_q, so the pick starts
  // at flops.
  logic [MaxRounds-1:0] active_left;
  logic [MaxRounds-1:0] others;
  logic [MaxRounds-1:0] ahead_first;
  logic [MaxRounds-1:0] others_first;
  logic [MaxRounds-1:0] target_after;
  logic [MaxRounds-1:0] ahead_after;

  assign others = active_q & ~round_onehot_q;
  assign active_left = round_ends ? others : active_q;
  assign ahead_first = first_set(ahead_q);
  assign others_first = first_set(others);

  // On a wrap the current round, if it goes on, lies above the new one.
  always_comb begin
    if (|ahead_q) begin
      target_after = ahead_first;
      ahead_after  = ahead_q & ~ahead_first;
    end else if (|others) begin
      target_after = others_first;
      ahead_after  = active_left & ~others_first;
    end else begin
      target_after = round_onehot_q;
      ahead_after  = '0;
    end
  end

  // STATE
  // The following phase starts in the cycle after the last group of this one, so a phase
  // change costs no fetch cycle.
  logic phase_ends;
  logic limit_next;

  assign phase_ends = emit && group_end && !(|active_left);
  assign limit_next = next_wraps && (iter_q + 1'b1 == leg_max_iter);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= SeqIdle;
      phase_q        <= '0;
      iter_q         <= '0;
      round_q        <= '0;
      round_onehot_q <= MaxRounds'(1);
      second_q       <= 1'b0;
      active_q       <= '0;
      ahead_q        <= '0;
    end else if (leg_start) begin
      state_q        <= SeqLoad;
      phase_q        <= '0;
      iter_q         <= '0;
      round_q        <= '0;
      round_onehot_q <= MaxRounds'(1);
      second_q       <= 1'b0;
      active_q       <= '0;
      ahead_q        <= '0;
    end else if (leg_flush) begin
      state_q <= SeqIdle;
    end else begin
      case (state_q)
        SeqLoad: state_q <= SeqMask;
        SeqMask: state_q <= SeqStart;
        SeqStart: begin
          if ((iter_q == leg_max_iter) || !(|phase_any_q)) begin
            state_q <= SeqDone;
          end else begin
            state_q        <= SeqRun;
            phase_q        <= start_phase;
            active_q       <= start_rounds;
            round_q        <= index_of(start_first);
            round_onehot_q <= start_first;
            ahead_q        <= start_rounds & ~start_first;
          end
        end
        SeqRun: begin
          if (emit) begin
            if (!group_end) begin
              second_q <= 1'b1;
            end else begin
              second_q       <= 1'b0;
              active_q       <= active_left;
              round_q        <= index_of(target_after);
              round_onehot_q <= target_after;
              ahead_q        <= ahead_after;
              if (phase_ends) begin
                phase_q <= phase_next;
                if (next_wraps) iter_q <= iter_q + 1'b1;
                if (limit_next) begin
                  state_q <= SeqDone;
                end else begin
                  active_q       <= next_rounds;
                  round_q        <= index_of(next_first);
                  round_onehot_q <= next_first;
                  ahead_q        <= next_rounds & ~next_first;
                end
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  // ROUND CURSORS
  // A round's cursor returns to its first record when its last record is fetched, so it is
  // ready for the round's next phase. Each cursor also keeps whether it names the round's last
  // record, to keep the end compare off the path from round_q.
  logic [MaxRounds-1:0][RecW-1:0] cursor_emit;  // cursors after a fetch
  logic [MaxRounds-1:0] last_emit;

  always_comb begin
    for (int j = 0; j < MaxRounds; j++) begin
      single[j]      = (leg_rec_base[j] + 1'b1 == leg_rec_end[j]);
      cursor_emit[j] = cursor_q[j];
      last_emit[j]   = last_q[j];
      if (round_onehot_q[j] && last_q[j]) begin
        cursor_emit[j] = leg_rec_base[j];
        last_emit[j]   = single[j];
      end else if (round_onehot_q[j]) begin
        cursor_emit[j] = cursor_q[j] + 1'b1;
        last_emit[j]   = (cursor_q[j] + RecW'(2) == leg_rec_end[j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < MaxRounds; j++) begin
      if (state_q == SeqStart) begin
        cursor_q[j] <= leg_rec_base[j];
        last_q[j]   <= single[j];
      end else if (emit && round_onehot_q[j]) begin
        cursor_q[j] <= cursor_emit[j];
        last_q[j]   <= last_emit[j];
      end
    end
  end

  // CURRENT RECORD UPDATE
  // The round that follows a group is found without group_last, and group_last only picks
  // between that round's cursor and the next record of this round. The round is picked one-hot
  // so that the cursors meet an AND-OR instead of a 32-way binary select.
  // Each candidate round meets the cursors on its own, and only the records are selected after
  // the pick, to keep the pick's select off the 32 cursors.
  logic [RecW-1:0] record_ahead;
  logic [RecW-1:0] record_wrap;
  logic [RecW-1:0] record_stay;
  logic ends_ahead;
  logic ends_wrap;
  logic ends_stay;
  logic [RecW-1:0] record_target;
  logic ends_target;
  logic [RecW-1:0] round_end;
  logic [RecW-1:0] start_record;
  logic start_ends;
  logic record_load;

  always_comb begin
    record_ahead = '0;
    record_wrap  = '0;
    record_stay  = '0;
    ends_ahead   = 1'b0;
    ends_wrap    = 1'b0;
    ends_stay    = 1'b0;
    round_end    = '0;
    start_record = '0;
    start_ends   = 1'b0;
    for (int j = 0; j < MaxRounds; j++) begin
      record_ahead = record_ahead | ({RecW{ahead_first[j]}} & cursor_q[j]);
      record_wrap  = record_wrap | ({RecW{others_first[j]}} & cursor_q[j]);
      record_stay  = record_stay | ({RecW{round_onehot_q[j]}} & cursor_emit[j]);
      ends_ahead   = ends_ahead | (ahead_first[j] & last_q[j]);
      ends_wrap    = ends_wrap | (others_first[j] & last_q[j]);
      ends_stay    = ends_stay | (round_onehot_q[j] & last_emit[j]);
      round_end    = round_end | ({RecW{round_onehot_q[j]}} & leg_rec_end[j]);
      start_record = start_record | ({RecW{start_first[j]}} & leg_rec_base[j]);
      start_ends   = start_ends | (start_first[j] & single[j]);
    end

    if (!(|active_left)) begin
      record_target = follow_record_q[phase_q];
      ends_target   = follow_ends_q[phase_q];
    end else if (|ahead_q) begin
      record_target = record_ahead;
      ends_target   = ends_ahead;
    end else if (|others) begin
      record_target = record_wrap;
      ends_target   = ends_wrap;
    end else begin
      record_target = record_stay;
      ends_target   = ends_stay;
    end
  end

  assign record_load = (state_q == SeqStart) || emit;

  always_ff @(posedge clk) begin
    if (record_load) begin
      if (state_q == SeqStart) begin
        record_q     <= start_record;
        round_ends_q <= start_ends;
      end else if (group_end) begin
        record_q     <= record_target;
        round_ends_q <= ends_target;
      end else begin
        record_q     <= record_q + 1'b1;
        round_ends_q <= (record_q + RecW'(2) == round_end);
      end
    end
  end

endmodule
