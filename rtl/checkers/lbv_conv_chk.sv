// Assertions on the convergence unit, bound into every instance.
/* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as their disable
module lbv_conv_chk
  import lbv_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          eng_conv_leg_start,
    input logic                          eng_conv_valid,
    input seg_result_t [NumCnp-1:0][1:0] eng_conv_seg,
    input logic        [NumCnp-1:0]      eng_conv_pair,
    input logic                          eng_conv_group_last,
    input logic                          conv_eng_kill,
    input logic                          conv_gs_stop,
    input logic                          conv_eng_converged,
    input logic        [WinRowW-1:0]      rows_q,
    input logic        [WinRowW-1:0]      count_q
);

  // INPUT RULES
  for (genvar k = 0; k < NumCnp; k++) begin : g_cnp
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_conv_valid && !eng_conv_pair[k] |-> !eng_conv_seg[k][1].valid)
    else $error("conv: processor %0d has a second row without its pair bit", k);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(eng_conv_leg_start && eng_conv_valid))
  else $error("conv: record at the write-back during a leg start");

  // COUNT AND DECISION
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= rows_q)
  else $error("conv: count %0d above the window's %0d rows", count_q, rows_q);

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      conv_eng_converged
  ) |-> $past(
      eng_conv_valid && eng_conv_group_last
  ))
  else $error("conv: converged without a group end");

  assert property (@(posedge clk) disable iff (!rst_n)
      conv_eng_converged && !eng_conv_leg_start |=> conv_eng_converged)
  else $error("conv: converged dropped inside a leg");

  assert property (@(posedge clk) disable iff (!rst_n) eng_conv_leg_start |=> !conv_eng_converged)
  else $error("conv: converged held across a leg start");

  // OUTPUTS
  assert property (@(posedge clk) disable iff (!rst_n)
      conv_eng_kill == (eng_conv_valid && conv_eng_converged))
  else $error("conv: kill differs from converged");

  assert property (@(posedge clk) disable iff (!rst_n) conv_gs_stop == conv_eng_converged)
  else $error("conv: stop differs from converged");

endmodule

bind lbv_conv lbv_conv_chk u_conv_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .eng_conv_leg_start (eng_conv_leg_start),
    .eng_conv_valid     (eng_conv_valid),
    .eng_conv_seg       (eng_conv_seg),
    .eng_conv_pair      (eng_conv_pair),
    .eng_conv_group_last(eng_conv_group_last),
    .conv_eng_kill      (conv_eng_kill),
    .conv_gs_stop       (conv_gs_stop),
    .conv_eng_converged (conv_eng_converged),
    .rows_q             (rows_q),
    .count_q            (count_q)
);
/* verilator lint_on SYNCASYNCNET */
