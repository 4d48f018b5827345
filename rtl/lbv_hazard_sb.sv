// Pending-bit scoreboard that holds a group while a slot it reads still has a write in flight.
module lbv_hazard_sb
  import lbv_pkg::*;
#(
    parameter int unsigned SlotWords = 160,
    parameter int unsigned Banks = NumBanks,
    parameter int unsigned Latency = LatPipe
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // group to be checked in the next cycle (cycle t - 1)
    input  logic                              gs_sb_ahead_valid,
    input  bank_addr_t [      1:0][Banks-1:0] gs_sb_ahead_addr,
    // record entering the issue register at the end of this cycle
    input  logic                              gs_sb_next_valid,
    input  bank_addr_t [Banks-1:0]            gs_sb_next_addr,
    // group waiting at the head of issue
    input  logic                              gs_sb_check_valid,
    output logic                              sb_gs_clear,
    // record on the issue register (cycle t)
    input  logic                              gs_sb_issue_valid,
    input  bank_addr_t [Banks-1:0]            gs_sb_issue_addr,
    // write stage (cycle t + Latency) and the writes of the two cycles after it
    input  logic                              eng_sb_wr_valid,
    input  bank_addr_t [Banks-1:0]            eng_sb_wr_addr,
    input  logic       [      1:0]            eng_sb_ahead_valid,
    input  bank_addr_t [      1:0][Banks-1:0] eng_sb_ahead_addr
);

  localparam int unsigned IndexW = (SlotWords > 1) ? $clog2(SlotWords) : 1;

  if (Latency < 3) begin : g_latency_check
    $error("lbv_hazard_sb needs Latency >= 3");
  end

  // SLOT DECODE
  logic [Banks-1:0][SlotWords-1:0] set_hit;
  logic [Banks-1:0][SlotWords-1:0] wr_hit;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int w = 0; w < SlotWords; w++) begin
        set_hit[b][w] = gs_sb_issue_valid && gs_sb_issue_addr[b].valid
                        && (gs_sb_issue_addr[b].word == WordW'(w));
        wr_hit[b][w] = eng_sb_wr_valid && eng_sb_wr_addr[b].valid
                       && (eng_sb_wr_addr[b].word == WordW'(w));
      end
    end
  end

  // PENDING BITS
  // Set by the record on the issue register at the end of its cycle t and cleared by the
  // write stage at t + Latency. A slot released against its write may be set again in the
  // same edge as that write clears it, and the set wins.
  logic [Banks-1:0][SlotWords-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        pending_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        for (int w = 0; w < SlotWords; w++) begin
          if (set_hit[b][w] || wr_hit[b][w]) begin
            pending_q[b][w] <= set_hit[b][w];
          end
        end
      end
    end
  end

  // LOOK-AHEAD CHECK
  // The group checked in cycle c is looked up in c - 1, so that the slot selection and the
  // wide OR end in a register. It may enter the issue register in c + 1, so a pending slot
  // whose write falls in c - 1, c or c + 1 does not block it. Those writes are the write
  // stage and the two taps before it. Records issued in c - 1 and c are not pending yet and
  // are compared directly. The record entering the issue register is known late in the
  // cycle, so its valid is applied after the OR.
  logic [1:0][Banks-1:0] ahead_hit;
  logic [1:0][Banks-1:0] next_hit;

  function automatic logic names_word(input logic valid, input bank_addr_t entry,
                                      input logic [WordW-1:0] word);
    return valid && entry.valid && (entry.word == word);
  endfunction

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < Banks; b++) begin
        bank_addr_t entry;
        logic pending;
        logic written;
        logic issued;
        entry = gs_sb_ahead_addr[r][b];
        pending = (int'(entry.word) < SlotWords) && pending_q[b][entry.word[IndexW-1:0]];
        written = names_word(eng_sb_wr_valid, eng_sb_wr_addr[b], entry.word) ||
            names_word(eng_sb_ahead_valid[0], eng_sb_ahead_addr[0][b], entry.word) ||
            names_word(eng_sb_ahead_valid[1], eng_sb_ahead_addr[1][b], entry.word);
        issued = names_word(gs_sb_issue_valid, gs_sb_issue_addr[b], entry.word);
        ahead_hit[r][b] = entry.valid && ((pending && !written) || issued);
        next_hit[r][b] = entry.valid && names_word(1'b1, gs_sb_next_addr[b], entry.word);
      end
    end
  end

  logic ahead_valid_q;
  logic ahead_blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_valid_q <= 1'b0;
    end else begin
      ahead_valid_q <= gs_sb_ahead_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_blocked_q <= 1'b0;
    end else if (gs_sb_ahead_valid) begin
      ahead_blocked_q <= (|ahead_hit) || (gs_sb_next_valid && (|next_hit));
    end
  end

  // A group that was not looked up in the cycle before waits one cycle for its lookup.
  assign sb_gs_clear = gs_sb_check_valid && ahead_valid_q && !ahead_blocked_q;

endmodule
