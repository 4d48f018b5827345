// Solution store: four buffers of hard decisions, 128 column slots per word.
module lbv_sol_store
  import lbv_pkg::*;
#(
    parameter int unsigned SlotWords = 160
) (
    input logic clk,
    input logic rst_n,

    input logic                eng_sol_wr_en,
    input logic [         1:0] eng_sol_wr_buf,
    input logic [   WordW-1:0] eng_sol_wr_word,
    input logic [NumBanks-1:0] eng_sol_wr_bits,

    input  logic                cmt_sol_rd_en,
    input  logic [         1:0] cmt_sol_rd_buf,
    input  logic [   WordW-1:0] cmt_sol_rd_word,
    output logic [NumBanks-1:0] sol_cmt_rd_bits
);

  localparam int unsigned NumBufs = 4;
  localparam int unsigned AddrW = (SlotWords > 1) ? $clog2(SlotWords) : 1;

  logic wr_in_range;
  logic rd_in_range;

  assign wr_in_range = (32'(eng_sol_wr_word) < SlotWords);
  assign rd_in_range = (32'(cmt_sol_rd_word) < SlotWords);

  // BUFFERS
  logic [NumBufs-1:0][NumBanks-1:0] buf_rd_bits;

  for (genvar b = 0; b < NumBufs; b++) begin : g_buf
    lbv_ram_1r1w #(
        .Depth(SlotWords),
        .Width(NumBanks)
    ) u_buf_ram (
        .clk    (clk),
        .wr_en  (eng_sol_wr_en && wr_in_range && (eng_sol_wr_buf == 2'(b))),
        .wr_addr(AddrW'(eng_sol_wr_word)),
        .wr_data(eng_sol_wr_bits),
        .rd_en  (cmt_sol_rd_en && rd_in_range && (cmt_sol_rd_buf == 2'(b))),
        .rd_addr(AddrW'(cmt_sol_rd_word)),
        .rd_data(buf_rd_bits[b])
    );
  end

  // READ SELECT
  // A word beyond the build reads as zero.
  logic [1:0] rd_buf_q;
  logic       rd_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_buf_q  <= '0;
      rd_zero_q <= 1'b1;
    end else if (cmt_sol_rd_en) begin
      rd_buf_q  <= cmt_sol_rd_buf;
      rd_zero_q <= !rd_in_range;
    end
  end

  assign sol_cmt_rd_bits = rd_zero_q ? '0 : buf_rd_bits[rd_buf_q];

endmodule
