// Assertions on the solution store: addresses in range and no read of a word being written.
module lbv_sol_store_chk
  import lbv_pkg::*;
#(
    parameter int unsigned SlotWords = 160,
    parameter int unsigned PhysW     = 3,
    parameter int unsigned NumPhys   = 5
) (
    input logic clk,
    input logic rst_n,

    input logic             eng_sol_wr_en,
    input logic [WordW-1:0] eng_sol_wr_word,
    input logic [PhysW-1:0] wr_phys,
    input logic             eng_sol_swap_valid,
    input logic [      1:0] eng_sol_swap_buf,
    input logic             cmt_sol_rd_en,
    input logic [      1:0] cmt_sol_rd_buf,
    input logic [WordW-1:0] cmt_sol_rd_word,
    input logic [PhysW-1:0] rd_phys
);

  logic live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!live)
                   eng_sol_wr_en |-> (32'(eng_sol_wr_word) < SlotWords));

  a_read_in_range :
  assert property (@(posedge clk) disable iff (!live)
                   cmt_sol_rd_en |-> (32'(cmt_sol_rd_word) < SlotWords));

  // The buffer map names physical buffers only.
  a_read_buffer_in_range :
  assert property (@(posedge clk) disable iff (!live) cmt_sol_rd_en |-> (int'(rd_phys) < NumPhys));

  // The buffer being committed is never the one being written, so a read
  // never meets a write of the same word.
  a_no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!live)
                   !(eng_sol_wr_en && cmt_sol_rd_en && (wr_phys == rd_phys) &&
                     (eng_sol_wr_word == cmt_sol_rd_word)));

  // A window's buffer changes role only while the engine holds it.
  a_no_swap_of_read_buffer :
  assert property (@(posedge clk) disable iff (!live)
                   !(eng_sol_swap_valid && cmt_sol_rd_en && (eng_sol_swap_buf == cmt_sol_rd_buf)));

endmodule

bind lbv_sol_store lbv_sol_store_chk #(
    .SlotWords(SlotWords),
    .PhysW    (PhysW),
    .NumPhys  (NumPhys)
) u_sol_store_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .eng_sol_wr_en     (eng_sol_wr_en),
    .eng_sol_wr_word   (eng_sol_wr_word),
    .wr_phys           (wr_phys),
    .eng_sol_swap_valid(eng_sol_swap_valid),
    .eng_sol_swap_buf  (eng_sol_swap_buf),
    .cmt_sol_rd_en     (cmt_sol_rd_en),
    .cmt_sol_rd_buf    (cmt_sol_rd_buf),
    .cmt_sol_rd_word   (cmt_sol_rd_word),
    .rd_phys           (rd_phys)
);
