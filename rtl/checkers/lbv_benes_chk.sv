// Assertions bound to the Benes network.
module lbv_benes_chk
  import lbv_pkg::*;
#(
    parameter int unsigned Width = PostW + 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            src_benes_valid,
    input logic [BenesBits-1:0]            src_benes_ctl,
    input logic [ NumBanks-1:0][Width-1:0] src_benes_data,
    input logic [ NumBanks-1:0][Width-1:0] benes_dst_data,
    input logic                            valid_s1,
    input logic                            valid_s2
);

  // The XOR of all ports is invariant under any permutation, so it follows the
  // record through the pipeline as a cheap check of the whole network.
  function automatic logic [Width-1:0] fold(input logic [NumBanks-1:0][Width-1:0] data);
    logic [Width-1:0] acc;
    acc = '0;
    for (int unsigned b = 0; b < NumBanks; b++) acc ^= data[b];
    return acc;
  endfunction

  logic [Width-1:0] fold_s1;
  logic [Width-1:0] fold_s2;
  logic [Width-1:0] fold_s3;
  logic             valid_s3;

  always_ff @(posedge clk) begin
    if (src_benes_valid) fold_s1 <= fold(src_benes_data);
    if (valid_s1) fold_s2 <= fold_s1;
    if (valid_s2) fold_s3 <= fold_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  // LATENCY
  initial begin
    if (LatBenes != 3) $fatal(1, "lbv_benes has three register stages, LatBenes is %0d", LatBenes);
  end

  // HANDSHAKE
  /* verilator lint_off SYNCASYNCNET */  // the disable condition samples the asynchronous reset
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(src_benes_valid));

  a_ctl_known :
  assert property (@(posedge clk) disable iff (!rst_n) src_benes_valid |-> !$isunknown(
      src_benes_ctl
  ));

  // PERMUTATION
  // Case equality, so that unknown data on unused banks folds the same way on both sides.
  a_fold_kept :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 |-> fold(
      benes_dst_data
  ) === fold_s3);

endmodule

bind lbv_benes lbv_benes_chk #(.Width(Width)) u_lbv_benes_chk (.*);
