// Posterior banks, one read and one write per bank per cycle with write forwarding.
module lbv_post_mem
  import lbv_pkg::*;
#(
    parameter int unsigned SlotWords = 160
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic       [NumBanks-1:0]            vnu_pm_rd_en,
    input  logic       [NumBanks-1:0][WordW-1:0] vnu_pm_rd_word,
    output post_word_t [NumBanks-1:0]            pm_vnu_rd_data,
    input  logic       [NumBanks-1:0]            vnu_pm_wr_en,
    input  logic       [NumBanks-1:0][WordW-1:0] vnu_pm_wr_word,
    input  post_word_t [NumBanks-1:0]            vnu_pm_wr_data
);

  localparam int unsigned AddrW = (SlotWords > 1) ? $clog2(SlotWords) : 1;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    post_word_t ram_rd_data;
    post_word_t forward_set_q;  // bits read as one
    post_word_t forward_keep_q;  // bits taken from the RAM
    logic       forward_hit;

    lbv_ram_1r1w #(
        .Depth(SlotWords),
        .Width($bits(post_word_t))
    ) u_ram (
        .clk    (clk),
        .wr_en  (vnu_pm_wr_en[b]),
        .wr_addr(vnu_pm_wr_word[b][AddrW-1:0]),
        .wr_data(vnu_pm_wr_data[b]),
        .rd_en  (vnu_pm_rd_en[b]),
        .rd_addr(vnu_pm_rd_word[b][AddrW-1:0]),
        .rd_data(ram_rd_data)
    );

    // The RAM returns the old word on a same-cycle read and write of one
    // address, so the write data is kept and replaces the RAM word one cycle
    // later. The restart sweep writes a bank from the read data in that cycle,
    // so the forward is applied per bit from two registers (set to one, keep
    // the RAM bit) rather than by one select that fans out to every bit.
    assign forward_hit = vnu_pm_rd_en[b] && vnu_pm_wr_en[b] &&
        (vnu_pm_rd_word[b] == vnu_pm_wr_word[b]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        forward_set_q  <= '0;
        forward_keep_q <= '1;
      end else if (forward_hit) begin
        forward_set_q  <= vnu_pm_wr_data[b];
        forward_keep_q <= vnu_pm_wr_data[b];
      end else if (vnu_pm_rd_en[b]) begin
        forward_set_q  <= '0;
        forward_keep_q <= '1;
      end
    end

    assign pm_vnu_rd_data[b] = forward_set_q | (ram_rd_data & forward_keep_q);
  end

endmodule
