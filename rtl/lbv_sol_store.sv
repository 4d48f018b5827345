// Solution store: four buffers of hard decisions, 128 column slots per word, and the relay's spare.
module lbv_sol_store
  import lbv_pkg::*;
#(
    parameter int unsigned SlotWords = 160,
    parameter bit          HasRelay  = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic                eng_sol_wr_en,
    input logic                eng_sol_wr_spare,
    input logic [         1:0] eng_sol_wr_buf,
    input logic [   WordW-1:0] eng_sol_wr_word,
    input logic [NumBanks-1:0] eng_sol_wr_bits,
    input logic                eng_sol_swap_valid,
    input logic [         1:0] eng_sol_swap_buf,

    input  logic                cmt_sol_rd_en,
    input  logic [         1:0] cmt_sol_rd_buf,
    input  logic [   WordW-1:0] cmt_sol_rd_word,
    output logic [NumBanks-1:0] sol_cmt_rd_bits
);

  localparam int unsigned NumBufs = 4;
  localparam int unsigned NumPhys = NumBufs + (HasRelay ? 1 : 0);
  localparam int unsigned PhysW = $clog2(NumPhys);
  localparam int unsigned AddrW = (SlotWords > 1) ? $clog2(SlotWords) : 1;

  logic wr_in_range;
  logic rd_in_range;

  assign wr_in_range = (32'(eng_sol_wr_word) < SlotWords);
  assign rd_in_range = (32'(cmt_sol_rd_word) < SlotWords);

  // BUFFER ROLES
  // With the relay built in, the spare buffer takes a leg's candidate solution.
  // Keeping it exchanges the spare with the window's buffer, so nothing is copied.
  logic [NumBufs-1:0][PhysW-1:0] phys_of;
  logic [  PhysW-1:0]            wr_phys;
  logic [  PhysW-1:0]            rd_phys;

  if (HasRelay) begin : g_roles
    logic [PhysW-1:0] spare;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned b = 0; b < NumBufs; b++) phys_of[b] <= PhysW'(b);
        spare <= PhysW'(NumBufs);
      end else if (eng_sol_swap_valid) begin
        phys_of[eng_sol_swap_buf] <= spare;
        spare                     <= phys_of[eng_sol_swap_buf];
      end
    end

    assign wr_phys = eng_sol_wr_spare ? spare : phys_of[eng_sol_wr_buf];
  end else begin : g_fixed_roles
    logic unused_swap;

    assign unused_swap = ^{eng_sol_swap_valid, eng_sol_swap_buf, eng_sol_wr_spare};
    for (genvar b = 0; b < NumBufs; b++) begin : g_buf
      assign phys_of[b] = PhysW'(b);
    end
    assign wr_phys = phys_of[eng_sol_wr_buf];
  end

  assign rd_phys = phys_of[cmt_sol_rd_buf];

  // BUFFERS
  logic [NumPhys-1:0][NumBanks-1:0] buf_rd_bits;

  for (genvar b = 0; b < NumPhys; b++) begin : g_buf
    lbv_ram_1r1w #(
        .Depth(SlotWords),
        .Width(NumBanks)
    ) u_buf_ram (
        .clk    (clk),
        .wr_en  (eng_sol_wr_en && wr_in_range && (wr_phys == PhysW'(b))),
        .wr_addr(AddrW'(eng_sol_wr_word)),
        .wr_data(eng_sol_wr_bits),
        .rd_en  (cmt_sol_rd_en && rd_in_range && (rd_phys == PhysW'(b))),
        .rd_addr(AddrW'(cmt_sol_rd_word)),
        .rd_data(buf_rd_bits[b])
    );
  end

  // READ SELECT
  // A word beyond the build reads as zero.
  logic [PhysW-1:0] rd_phys_q;
  logic             rd_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_phys_q <= '0;
      rd_zero_q <= 1'b1;
    end else if (cmt_sol_rd_en) begin
      rd_phys_q <= rd_phys;
      rd_zero_q <= !rd_in_range;
    end
  end

  logic [NumBanks-1:0] rd_bits;

  always_comb begin
    rd_bits = '0;
    for (int b = 0; b < NumPhys; b++) begin
      if (rd_phys_q == PhysW'(b)) rd_bits = buf_rd_bits[b];
    end
  end

  assign sol_cmt_rd_bits = rd_zero_q ? '0 : rd_bits;

endmodule
