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

  typedef enum logic [1:0] {
    SeqIdle,
    SeqPhase,
    SeqRun,
    SeqDone
  } seq_state_e;

  seq_state_e state_q;
  logic [1:0] phase_q;
  logic [IterW-1:0] iter_q;
  logic [RoundIdxW-1:0] round_q;
  logic second_q;
  logic [MaxRounds-1:0] active_q;
  logic [MaxRounds-1:0][RecW-1:0] cursor_q;
  logic [MaxRounds-1:0] last_q;  // the cursor names the round's last record
  logic [1:0] phases;

  // P of 0 or 1 runs every round in one phase
  assign phases = (leg_phases == 2'd0) ? 2'd1 : leg_phases;

  // ROUNDS OF A PHASE
  // Round j belongs to phase j mod P. The residues are constants per round, so no divider.
  logic [MaxRounds-1:0] round_used;
  logic [MaxRounds-1:0] phase_rounds;
  logic [MaxRounds-1:0] next_rounds;  // rounds of the phase after this one
  logic [1:0] phase_next;
  logic last_phase;

  assign last_phase = ({1'b0, phase_q} + 3'd1 >= {1'b0, phases});
  assign phase_next = last_phase ? 2'd0 : phase_q + 1'b1;

  always_comb begin
    for (int j = 0; j < MaxRounds; j++) begin
      logic [1:0] residue;
      case (phases)
        2'd2: residue = 2'(j % 2);
        2'd3: residue = 2'(j % 3);
        default: residue = 2'd0;
      endcase
      round_used[j]   = (j < int'(leg_rounds)) && (leg_rec_end[j] != leg_rec_base[j]);
      phase_rounds[j] = round_used[j] && (residue == phase_q);
      next_rounds[j]  = round_used[j] && (residue == phase_next);
    end
  end

  function automatic logic [RoundIdxW-1:0] lowest(input logic [MaxRounds-1:0] mask);
    logic [RoundIdxW-1:0] index;
    index = '0;
    for (int j = MaxRounds - 1; j >= 0; j--) begin
      if (mask[j]) index = RoundIdxW'(j);
    end
    return index;
  endfunction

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
  // to the lowest; the current round comes back only when it is the last one active.
  logic [MaxRounds-1:0] active_left;
  logic [MaxRounds-1:0] above;
  logic [MaxRounds-1:0] others;
  logic [RoundIdxW-1:0] round_after;

  always_comb begin
    active_left = active_q;
    active_left[round_q] = !round_ends;
    for (int j = 0; j < MaxRounds; j++) begin
      above[j] = (j > int'(round_q));
    end
    others = active_left;
    others[round_q] = 1'b0;
    if (|(others & above)) begin
      round_after = lowest(others & above);
    end else if (|others) begin
      round_after = lowest(others);
    end else begin
      round_after = round_q;
    end
  end

  // STATE
  // The next phase starts in the cycle after the last group of this one, so a phase change
  // costs no fetch cycle. An empty phase is skipped through SeqPhase.
  logic phase_ends;
  logic limit_next;

  assign phase_ends = emit && group_end && !(|active_left);
  assign limit_next = last_phase && (iter_q + 1'b1 == leg_max_iter);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= SeqIdle;
      phase_q  <= '0;
      iter_q   <= '0;
      round_q  <= '0;
      second_q <= 1'b0;
      active_q <= '0;
    end else if (leg_start) begin
      state_q  <= SeqPhase;
      phase_q  <= '0;
      iter_q   <= '0;
      round_q  <= '0;
      second_q <= 1'b0;
      active_q <= '0;
    end else if (leg_flush) begin
      state_q <= SeqIdle;
    end else begin
      case (state_q)
        SeqPhase: begin
          second_q <= 1'b0;
          if ((iter_q == leg_max_iter) || !(|round_used)) begin
            state_q <= SeqDone;
          end else if (|phase_rounds) begin
            state_q  <= SeqRun;
            active_q <= phase_rounds;
            round_q  <= lowest(phase_rounds);
          end else if (last_phase) begin
            phase_q <= '0;
            iter_q  <= iter_q + 1'b1;
          end else begin
            phase_q <= phase_q + 1'b1;
          end
        end
        SeqRun: begin
          if (emit) begin
            if (!group_end) begin
              second_q <= 1'b1;
            end else begin
              second_q <= 1'b0;
              active_q <= active_left;
              round_q  <= round_after;
              if (phase_ends) begin
                phase_q <= phase_next;
                if (last_phase) iter_q <= iter_q + 1'b1;
                if (limit_next) begin
                  state_q <= SeqDone;
                end else if (|next_rounds) begin
                  active_q <= next_rounds;
                  round_q  <= lowest(next_rounds);
                end else begin
                  state_q <= SeqPhase;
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
      cursor_emit[j] = cursor_q[j];
      last_emit[j]   = last_q[j];
      if ((round_q == RoundIdxW'(j)) && last_q[j]) begin
        cursor_emit[j] = leg_rec_base[j];
        last_emit[j]   = (leg_rec_base[j] + 1'b1 == leg_rec_end[j]);
      end else if (round_q == RoundIdxW'(j)) begin
        cursor_emit[j] = cursor_q[j] + 1'b1;
        last_emit[j]   = (cursor_q[j] + RecW'(2) == leg_rec_end[j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < MaxRounds; j++) begin
      if (state_q == SeqPhase) begin
        cursor_q[j] <= leg_rec_base[j];
        last_q[j]   <= (leg_rec_base[j] + 1'b1 == leg_rec_end[j]);
      end else if (emit && (round_q == RoundIdxW'(j))) begin
        cursor_q[j] <= cursor_emit[j];
        last_q[j]   <= last_emit[j];
      end
    end
  end

  // CURRENT RECORD UPDATE
  // The round that follows a group is found without group_last, and group_last only picks
  // between that round's cursor and the next record of this round. The round is picked one-hot
  // so that the cursors meet an AND-OR instead of a 32-way binary select.
  function automatic logic [MaxRounds-1:0] first_set(input logic [MaxRounds-1:0] mask);
    logic [MaxRounds-1:0] first;
    logic seen;
    seen = 1'b0;
    for (int j = 0; j < MaxRounds; j++) begin
      first[j] = mask[j] && !seen;
      seen = seen || mask[j];
    end
    return first;
  endfunction

  logic [MaxRounds-1:0] round_onehot;
  logic [MaxRounds-1:0] target_after;
  logic [MaxRounds-1:0] target_onehot;
  logic [RecW-1:0] record_target;
  logic ends_target;
  logic [RoundIdxW-1:0] round_start;
  logic record_load;

  always_comb begin
    round_onehot = '0;
    round_onehot[round_q] = 1'b1;
    if (|(others & above)) begin
      target_after = first_set(others & above);
    end else if (|others) begin
      target_after = first_set(others);
    end else begin
      target_after = round_onehot;
    end
    target_onehot = !(|active_left) ? first_set(next_rounds) : target_after;

    record_target = '0;
    ends_target   = 1'b0;
    for (int j = 0; j < MaxRounds; j++) begin
      record_target = record_target | ({RecW{target_onehot[j]}} & cursor_emit[j]);
      ends_target   = ends_target | (target_onehot[j] & last_emit[j]);
    end
  end

  assign round_start = lowest(phase_rounds);
  assign record_load = (state_q == SeqPhase) || emit;

  always_ff @(posedge clk) begin
    if (record_load) begin
      if (state_q == SeqPhase) begin
        record_q     <= leg_rec_base[round_start];
        round_ends_q <= (leg_rec_base[round_start] + 1'b1 == leg_rec_end[round_start]);
      end else if (group_end) begin
        record_q     <= record_target;
        round_ends_q <= ends_target;
      end else begin
        record_q     <= record_q + 1'b1;
        round_ends_q <= (record_q + RecW'(2) == leg_rec_end[round_q]);
      end
    end
  end

endmodule
