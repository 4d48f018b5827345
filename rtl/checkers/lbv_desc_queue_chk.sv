// Assertions for the descriptor queue: FIFO bounds, the DMA handshake and one descriptor at a time.
module lbv_desc_queue_chk
  import lbv_pkg::*;
#(
    parameter int unsigned CountW = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic     [CountW-1:0] fifo_count_q,
    input logic                  push,
    input logic                  pop,
    input logic     [CountW-1:0] done_count_q,
    input logic                  done_push,
    input logic                  done_take,
    input logic                  running,
    input logic                  dq_dma_req_valid,
    input logic                  dq_dma_req_ready,
    input dma_req_t              dq_dma_req,
    input logic                  dma_dq_done_valid,
    input logic                  dq_tbl_load_active,
    input logic                  dq_tbl_swap_valid,
    input logic                  dq_tbl_struct_load
);

  // RESET
  assert property (@(posedge clk) !rst_n |-> !dq_dma_req_valid && !dq_tbl_load_active &&
                   !dq_tbl_struct_load)
  else $error("descriptor queue active in reset");

  // FIFOS
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q <= CountW'(DescDepth))
  else $error("descriptor FIFO over its depth");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q == CountW'(DescDepth) |-> !push)
  else $error("push into a full descriptor FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> fifo_count_q != '0)
  else $error("pop from an empty descriptor FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) done_count_q <= CountW'(DescDepth))
  else $error("completion FIFO over its depth");

  assert property (@(posedge clk) disable iff (!rst_n)
                   done_count_q == CountW'(DescDepth) |-> !done_push || done_take)
  else $error("completion pushed into a full completion FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |=> fifo_count_q == $past(
      fifo_count_q
  ) + 1'b1)
  else $error("descriptor count missed a push");

  assert property (@(posedge clk) disable iff (!rst_n) pop && !push |=> fifo_count_q == $past(
      fifo_count_q
  ) - 1'b1)
  else $error("descriptor count missed a pop");

  // ONE AT A TIME
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !running)
  else $error("descriptor started while one runs");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> done_count_q != CountW'(DescDepth))
  else $error("descriptor started with the completion FIFO full");

  assert property (@(posedge clk) disable iff (!rst_n) dq_tbl_swap_valid |-> !dq_tbl_load_active)
  else $error("swap during a load");

  // DMA HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
                   dq_dma_req_valid && !dq_dma_req_ready |=> dq_dma_req_valid && $stable(
      dq_dma_req
  ))
  else $error("DMA request dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
                   dq_dma_req_valid |-> dq_dma_req.total_words != '0)
  else $error("DMA request of no words");

  assert property (@(posedge clk) disable iff (!rst_n) dq_dma_req_valid |-> dq_dma_req.addr[3:0] == '0)
  else $error("DMA request not 16-byte aligned");

  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_dq_done_valid |-> dq_tbl_load_active && !dq_dma_req_valid)
  else $error("DMA done without a load taken");

  assert property (@(posedge clk) disable iff (!rst_n)
                   dq_tbl_struct_load |-> dq_tbl_load_active || $past(
      dq_tbl_load_active
  ))
  else $error("structural load flag outlives its load");

endmodule

bind lbv_desc_queue lbv_desc_queue_chk #(
    .CountW(CountW)
) u_desc_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_count_q(fifo_count_q),
    .push(push),
    .pop(pop),
    .done_count_q(done_count_q),
    .done_push(done_push),
    .done_take(done_take),
    .running(running),
    .dq_dma_req_valid(dq_dma_req_valid),
    .dq_dma_req_ready(dq_dma_req_ready),
    .dq_dma_req(dq_dma_req),
    .dma_dq_done_valid(dma_dq_done_valid),
    .dq_tbl_load_active(dq_tbl_load_active),
    .dq_tbl_swap_valid(dq_tbl_swap_valid),
    .dq_tbl_struct_load(dq_tbl_struct_load)
);
