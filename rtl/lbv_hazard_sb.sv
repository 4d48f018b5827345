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
    // group waiting at the head of issue
    input  logic                              gs_sb_check_valid,
    input  bank_addr_t [      1:0][Banks-1:0] gs_sb_check_addr,
    output logic                              sb_gs_clear,
    // record on the issue register (cycle t)
    input  logic                              gs_sb_issue_valid,
    input  bank_addr_t [Banks-1:0]            gs_sb_issue_addr,
    // write stage (cycle t + Latency)
    input  logic                              eng_sb_wr_valid,
    input  bank_addr_t [Banks-1:0]            eng_sb_wr_addr
);

  localparam int unsigned Depth = 1 << $clog2(Latency);
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned AheadLag = Latency - 2;
  localparam int unsigned LineW = Banks * $bits(bank_addr_t);
  localparam int unsigned IndexW = (SlotWords > 1) ? $clog2(SlotWords) : 1;

  if (Latency < 3) begin : g_latency_check
    $error("lbv_hazard_sb needs Latency >= 3");
  end

  // WRITE LOOK-AHEAD
  // A released group must leave issue in the cycle of the last write it waits for, so the
  // decision one cycle earlier needs the slots written in the next cycle. The write stage
  // arrives one cycle too late for that, so the issued addresses are kept for Latency - 1
  // cycles here. The fixed pipeline makes them equal to the next write-stage addresses.
  logic [AddrW-1:0] line_ptr_q;
  logic [Latency-2:0] line_valid_q;
  logic [LineW-1:0] line_rd_data;
  bank_addr_t [Banks-1:0] ahead_addr;
  logic ahead_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_ptr_q   <= '0;
      line_valid_q <= '0;
    end else begin
      line_ptr_q   <= line_ptr_q + 1'b1;
      line_valid_q <= {line_valid_q[Latency-3:0], gs_sb_issue_valid};
    end
  end

  lbv_ram_1r1w #(
      .Depth(Depth),
      .Width(LineW)
  ) u_line (
      .clk    (clk),
      .wr_en  (gs_sb_issue_valid),
      .wr_addr(line_ptr_q),
      .wr_data(gs_sb_issue_addr),
      .rd_en  (1'b1),
      .rd_addr(line_ptr_q - AddrW'(AheadLag)),
      .rd_data(line_rd_data)
  );

  assign ahead_addr  = line_rd_data;
  assign ahead_valid = line_valid_q[Latency-2];

  // SLOT DECODE
  logic [Banks-1:0][SlotWords-1:0] set_hit;
  logic [Banks-1:0][SlotWords-1:0] wr_hit;
  logic [Banks-1:0][SlotWords-1:0] ahead_hit;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int w = 0; w < SlotWords; w++) begin
        set_hit[b][w] = gs_sb_issue_valid && gs_sb_issue_addr[b].valid
                        && (gs_sb_issue_addr[b].word == WordW'(w));
        wr_hit[b][w] = eng_sb_wr_valid && eng_sb_wr_addr[b].valid
                       && (eng_sb_wr_addr[b].word == WordW'(w));
        ahead_hit[b][w] = ahead_valid && ahead_addr[b].valid && (ahead_addr[b].word == WordW'(w));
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

  // GROUP CHECK
  // A slot blocks the next cycle's issue unless its write is in this cycle or the next one.
  // The record on the issue register is not in pending_q yet and blocks on its own.
  logic [Banks-1:0][SlotWords-1:0] blocked;
  logic [1:0][Banks-1:0] record_hit;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int w = 0; w < SlotWords; w++) begin
        blocked[b][w] = (pending_q[b][w] && !wr_hit[b][w] && !ahead_hit[b][w]) || set_hit[b][w];
      end
    end
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < Banks; b++) begin
        record_hit[r][b] = gs_sb_check_addr[r][b].valid
                           && (int'(gs_sb_check_addr[r][b].word) < SlotWords)
                           && blocked[b][gs_sb_check_addr[r][b].word[IndexW-1:0]];
      end
    end
  end

  assign sb_gs_clear = gs_sb_check_valid && !(|record_hit);

endmodule
