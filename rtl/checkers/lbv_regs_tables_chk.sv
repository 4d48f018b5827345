// Assertions for the table unit: bus ownership, DMA words, bank counts and the structural grant.
module lbv_regs_tables_chk
  import lbv_pkg::*;
#(
    parameter int unsigned HoldW = 11
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     take,
    input logic                     banked,
    input logic                     sel_bank_q,
    input logic                     dma_take,
    input logic                     dma_tbl_valid,
    input tbl_wr_t                  dma_tbl,
    input logic                     dq_tbl_load_active,
    input logic                     dma_tbl_ready,
    input logic    [1:0][HoldW-1:0] hold_q,
    input logic                     ing_regs_form_valid,
    input logic                     ing_regs_form_bank,
    input logic                     sch_regs_win_done_valid,
    input logic                     sch_regs_win_done_bank,
    input logic                     struct_grant,
    input logic                     regs_sch_struct_req,
    input tbl_wr_t                  regs_all_tbl
);

  // RESET
  assert property (@(posedge clk) !rst_n |-> !dma_tbl_ready)
  else $error("DMA table words taken in reset");

  // BUS OWNERSHIP
  assert property (@(posedge clk) disable iff (!rst_n) !(take && dma_take))
  else $error("window write and DMA word in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) take |-> !dq_tbl_load_active)
  else $error("window write taken during a load");

  assert property (@(posedge clk) disable iff (!rst_n) dma_tbl_valid |-> dq_tbl_load_active)
  else $error("DMA table word outside a load");

  for (genvar j = 0; j < TblLanes; j++) begin : g_dma_lane
    assert property (@(posedge clk) disable iff (!rst_n)
                     dma_tbl_valid && dma_tbl.valid[j] |-> dma_tbl.lane[j].parity == ^dma_tbl.lane[j].data)
    else $error("DMA table word with bad parity in lane %0d", j);
  end : g_dma_lane

  // WINDOW WRITES
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      take
  ) |-> regs_all_tbl.valid == TblLanes'(1))
  else $error("window write on a lane other than lane 0");

  // A write is decided a cycle after its handshake, so a window released in the decision's
  // cycle still holds the bank against it.
  assert property (@(posedge clk) disable iff (!rst_n) take && banked |-> hold_q[sel_bank_q] == '0)
  else $error("window write into a bank that a window holds");

  // BANK COUNTS
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
                     sch_regs_win_done_valid && (sch_regs_win_done_bank == 1'(b)) |->
                     (hold_q[b] != '0) || (ing_regs_form_valid && (ing_regs_form_bank == 1'(b))))
    else $error("result of a window that holds no bank %0d", b);

    assert property (@(posedge clk) disable iff (!rst_n)
                     ing_regs_form_valid && (ing_regs_form_bank == 1'(b)) |->
                     (hold_q[b] != '1) ||
                     (sch_regs_win_done_valid && (sch_regs_win_done_bank == 1'(b))))
    else $error("bank %0d window count overflows", b);
  end : g_bank

  // STRUCTURAL GRANT
  assert property (@(posedge clk) disable iff (!rst_n) struct_grant |-> regs_sch_struct_req)
  else $error("grant without a request");

endmodule

bind lbv_regs_tables lbv_regs_tables_chk #(
    .HoldW(HoldW)
) u_regs_tables_chk (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .banked(banked),
    .sel_bank_q(sel_bank_q),
    .dma_take(dma_take),
    .dma_tbl_valid(dma_tbl_valid),
    .dma_tbl(dma_tbl),
    .dq_tbl_load_active(dq_tbl_load_active),
    .dma_tbl_ready(dma_tbl_ready),
    .hold_q(hold_q),
    .ing_regs_form_valid(ing_regs_form_valid),
    .ing_regs_form_bank(ing_regs_form_bank),
    .sch_regs_win_done_valid(sch_regs_win_done_valid),
    .sch_regs_win_done_bank(sch_regs_win_done_bank),
    .struct_grant(struct_grant),
    .regs_sch_struct_req(regs_sch_struct_req),
    .regs_all_tbl(regs_all_tbl)
);
