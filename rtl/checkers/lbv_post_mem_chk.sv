// Assertions bound to the posterior banks.
module lbv_post_mem_chk
  import lbv_pkg::*;
#(
    parameter int unsigned SlotWords = 160
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic       [NumBanks-1:0]            vnu_pm_rd_en,
    input logic       [NumBanks-1:0][WordW-1:0] vnu_pm_rd_word,
    input logic       [NumBanks-1:0]            vnu_pm_wr_en,
    input logic       [NumBanks-1:0][WordW-1:0] vnu_pm_wr_word,
    input post_word_t [NumBanks-1:0]            vnu_pm_wr_data
);

  /* verilator lint_off SYNCASYNCNET */  // the disable condition samples the asynchronous reset

  // ENABLES
  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({vnu_pm_rd_en, vnu_pm_wr_en}));

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    // ADDRESS RANGE
    a_read_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        vnu_pm_rd_en[b] |-> vnu_pm_rd_word[b] < WordW'(SlotWords));

    a_write_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        vnu_pm_wr_en[b] |-> vnu_pm_wr_word[b] < WordW'(SlotWords));

    // WRITE DATA
    // A marked word of the post-processor may hold the pattern of -512, so the
    // posterior range is checked in the VNU, which knows the source.
    a_write_known :
    assert property (@(posedge clk) disable iff (!rst_n) vnu_pm_wr_en[b] |-> !$isunknown(
        vnu_pm_wr_data[b]
    ));
  end

endmodule

bind lbv_post_mem lbv_post_mem_chk #(.SlotWords(SlotWords)) u_lbv_post_mem_chk (.*);
