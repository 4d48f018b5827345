// Prior buffer of the prior generator: two halves of merged priors, read by the engine's sweep.
module lbv_prior_gen_buffer
  import lbv_pkg::*;
#(
    parameter int unsigned SlotWords = 160,
    localparam int unsigned Groups = NumBanks / PriorLanes,
    localparam int unsigned GroupW = $clog2(Groups)
) (
    input logic clk,

    // group write from the last merge stage
    input logic                  mech_buffer_valid,
    input logic [     WordW-1:0] mech_buffer_word,
    input logic [    GroupW-1:0] mech_buffer_group,
    input logic                  mech_buffer_half,
    input llr_t [PriorLanes-1:0] lane_buffer_prior,

    // prior reads for the load sweep
    input  logic                eng_pg_rd_en,
    input  logic                eng_pg_rd_half,
    /* verilator lint_off UNUSEDSIGNAL */  // words at or beyond SlotWords are never read
    input  logic [   WordW-1:0] eng_pg_rd_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output llr_t [NumBanks-1:0] pg_eng_rd_prior
);

  localparam int unsigned SlotAddrW = (SlotWords > 1) ? $clog2(SlotWords) : 1;

  // HALVES
  // Two physically separate halves of single-port RAM. The engine reads one half while the next
  // job is generated into the other. Groups 0 to 6 of a word wait in flops and the whole word is
  // written with group 7, so the RAM never takes a part word.
  logic                                                        rd_half_q;
  logic [       1:0][         Groups-1:0][PriorLanes*LlrW-1:0] tile_rd;
  logic [Groups-2:0][PriorLanes*LlrW-1:0]                      staged_group_q;
  logic                                                        word_write;

  assign word_write = mech_buffer_valid && (mech_buffer_group == GroupW'(Groups - 1));

  for (genvar g = 0; g < Groups - 1; g++) begin : g_group_stage
    always_ff @(posedge clk) begin
      if (mech_buffer_valid && (mech_buffer_group == GroupW'(g))) begin
        staged_group_q[g] <= lane_buffer_prior;
      end
    end
  end : g_group_stage

  for (genvar h = 0; h < 2; h++) begin : g_half
    lbv_ram_1rw_ports #(
        .Depth(SlotWords),
        .Width(Groups * PriorLanes * LlrW)
    ) u_half (
        .clk    (clk),
        .wr_en  (word_write && (mech_buffer_half == 1'(h))),
        .wr_addr(SlotAddrW'(mech_buffer_word)),
        .wr_data({lane_buffer_prior, staged_group_q}),
        .rd_en  (eng_pg_rd_en && (eng_pg_rd_half == 1'(h))),
        .rd_addr(SlotAddrW'(eng_pg_rd_word)),
        .rd_data(tile_rd[h])
    );
  end : g_half

  // ENGINE READ
  always_ff @(posedge clk) begin
    if (eng_pg_rd_en) begin
      rd_half_q <= eng_pg_rd_half;
    end
  end

  assign pg_eng_rd_prior = tile_rd[rd_half_q];

endmodule
