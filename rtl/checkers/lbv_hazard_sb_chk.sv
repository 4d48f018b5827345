// Assertions on the hazard scoreboard, bound into every instance.
/* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as their disable
module lbv_hazard_sb_chk
  import lbv_pkg::*;
#(
    parameter int unsigned SlotWords = 160,
    parameter int unsigned Banks = NumBanks,
    parameter int unsigned Latency = LatPipe
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  gs_sb_ahead_valid,
    input bank_addr_t [      1:0][    Banks-1:0] gs_sb_ahead_addr,
    input logic                                  gs_sb_next_valid,
    input bank_addr_t [Banks-1:0]                gs_sb_next_addr,
    input logic                                  gs_sb_check_valid,
    input logic                                  sb_gs_clear,
    input logic                                  gs_sb_issue_valid,
    input bank_addr_t [Banks-1:0]                gs_sb_issue_addr,
    input logic                                  eng_sb_wr_valid,
    input bank_addr_t [Banks-1:0]                eng_sb_wr_addr,
    input logic       [      1:0]                eng_sb_ahead_valid,
    input bank_addr_t [      1:0][    Banks-1:0] eng_sb_ahead_addr,
    input logic       [Banks-1:0][SlotWords-1:0] pending_q,
    input logic       [Banks-1:0][SlotWords-1:0] set_hit,
    input logic       [Banks-1:0][SlotWords-1:0] wr_hit
);

  localparam int unsigned AgeW = $clog2(Latency + 2);

  function automatic logic records_overlap(input bank_addr_t [Banks-1:0] first,
                                           input bank_addr_t [Banks-1:0] second);
    logic overlap;
    overlap = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      overlap |= first[b].valid && second[b].valid && (first[b].word == second[b].word);
    end
    return overlap;
  endfunction

  function automatic logic records_equal(input bank_addr_t [Banks-1:0] first,
                                         input bank_addr_t [Banks-1:0] second);
    logic equal;
    equal = 1'b1;
    for (int b = 0; b < Banks; b++) begin
      equal &= (first[b].valid == second[b].valid)
               && (!first[b].valid || (first[b].word == second[b].word));
    end
    return equal;
  endfunction

  // SET AND CLEAR
  // A slot is set only when it is free or its write clears it in the same edge.
  assert property (@(posedge clk) disable iff (!rst_n) !(|(set_hit & pending_q & ~wr_hit)))
  else $error("hazard_sb: slot set while a write is still in flight");

  // A write stage clears only slots that are pending.
  assert property (@(posedge clk) disable iff (!rst_n) !(|(wr_hit & ~pending_q)))
  else $error("hazard_sb: write stage names a slot that is not pending");

  // Every pending slot is cleared within Latency cycles of its set.
  logic [Banks-1:0][SlotWords-1:0][AgeW-1:0] age_q;
  logic age_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        age_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        for (int w = 0; w < SlotWords; w++) begin
          if (set_hit[b][w]) begin
            age_q[b][w] <= '0;
          end else if (pending_q[b][w] && (age_q[b][w] <= AgeW'(Latency))) begin
            age_q[b][w] <= age_q[b][w] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    age_over = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      for (int w = 0; w < SlotWords; w++) begin
        age_over |= pending_q[b][w] && (age_q[b][w] >= AgeW'(Latency));
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !age_over)
  else $error("hazard_sb: slot pending for more than %0d cycles", Latency);

  // NO READ BEFORE WRITE
  // A record issued in cycle t reads in t and writes in t + Latency, so it must share no slot
  // with the records issued in the Latency - 1 cycles before it.
  logic [Latency-1:0] history_valid_q;
  bank_addr_t [Latency-1:0][Banks-1:0] history_addr_q;
  logic stale_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[Latency-2:0], gs_sb_issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    history_addr_q <= {history_addr_q[Latency-2:0], gs_sb_issue_addr};
  end

  always_comb begin
    stale_read = 1'b0;
    for (int k = 0; k < Latency - 1; k++) begin
      stale_read |= gs_sb_issue_valid && history_valid_q[k] &&
          records_overlap(gs_sb_issue_addr, history_addr_q[k]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !stale_read)
  else $error("hazard_sb: record reads a slot whose write is still in flight");

  // WRITE STAGE AND ITS TAPS AGAINST THE ISSUED RECORDS
  // The look-ahead trusts the engine's delay line, so every tap must carry the record issued
  // that many cycles earlier.
  assert property (@(posedge clk) disable iff (!rst_n)
      (eng_sb_wr_valid == history_valid_q[Latency-1])
      && (!eng_sb_wr_valid || records_equal(
      eng_sb_wr_addr, history_addr_q[Latency-1]
  )))
  else $error("hazard_sb: write stage differs from the record issued %0d cycles earlier", Latency);

  assert property (@(posedge clk) disable iff (!rst_n)
      (eng_sb_ahead_valid[0] == history_valid_q[Latency-2])
      && (!eng_sb_ahead_valid[0]
          || records_equal(
      eng_sb_ahead_addr[0], history_addr_q[Latency-2]
  )))
  else $error("hazard_sb: first write tap differs from the issued record");

  assert property (@(posedge clk) disable iff (!rst_n)
      (eng_sb_ahead_valid[1] == history_valid_q[Latency-3])
      && (!eng_sb_ahead_valid[1]
          || records_equal(
      eng_sb_ahead_addr[1], history_addr_q[Latency-3]
  )))
  else $error("hazard_sb: second write tap differs from the issued record");

  // The record announced for the issue register arrives there in the next cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
      gs_sb_next_valid |=> gs_sb_issue_valid && records_equal(
      gs_sb_issue_addr, $past(gs_sb_next_addr)
  ))
  else $error("hazard_sb: issued record differs from the one announced");

  assert property (@(posedge clk) disable iff (!rst_n) !gs_sb_next_valid |=> !gs_sb_issue_valid)
  else $error("hazard_sb: record issued without being announced");

  // PROGRESS
  // Nothing issues while a group waits, so its last blocking write is at most Latency - 1
  // cycles away.
  assert property (@(posedge clk) disable iff (!rst_n)
      not ((gs_sb_check_valid && !sb_gs_clear) [* Latency]))
  else $error("hazard_sb: group held for %0d cycles", Latency);

  assert property (@(posedge clk) disable iff (!rst_n) sb_gs_clear |-> gs_sb_check_valid)
  else $error("hazard_sb: clear without a group");

  // The two records of a group never name one slot.
  assert property (@(posedge clk) disable iff (!rst_n) gs_sb_ahead_valid |-> !records_overlap(
      gs_sb_ahead_addr[0], gs_sb_ahead_addr[1]
  ))
  else $error("hazard_sb: both records of a group name one slot");

endmodule

bind lbv_hazard_sb lbv_hazard_sb_chk #(
    .SlotWords(SlotWords),
    .Banks    (Banks),
    .Latency  (Latency)
) u_hazard_sb_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .gs_sb_ahead_valid (gs_sb_ahead_valid),
    .gs_sb_ahead_addr  (gs_sb_ahead_addr),
    .gs_sb_next_valid  (gs_sb_next_valid),
    .gs_sb_next_addr   (gs_sb_next_addr),
    .gs_sb_check_valid (gs_sb_check_valid),
    .sb_gs_clear       (sb_gs_clear),
    .gs_sb_issue_valid (gs_sb_issue_valid),
    .gs_sb_issue_addr  (gs_sb_issue_addr),
    .eng_sb_wr_valid   (eng_sb_wr_valid),
    .eng_sb_wr_addr    (eng_sb_wr_addr),
    .eng_sb_ahead_valid(eng_sb_ahead_valid),
    .eng_sb_ahead_addr (eng_sb_ahead_addr),
    .pending_q         (pending_q),
    .set_hit           (set_hit),
    .wr_hit            (wr_hit)
);
/* verilator lint_on SYNCASYNCNET */
