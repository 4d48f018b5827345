// Assertions bound to the engine delay line.
module lbv_bp_engine_pipe_chk
  import lbv_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             ctl_pipe_leg_start,
    input logic             conv_pipe_kill,
    input logic [LatPipe:0] pipe_valid
);

  localparam int unsigned ConvTap = LatPostRd + LatMemTerm + LatBenes + LatCnp + LatVnuLane;

  // A kill of the leg not yet cleared by the next leg start.
  logic killed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) killed <= 1'b0;
    else if (ctl_pipe_leg_start) killed <= 1'b0;
    else if (pipe_valid[ConvTap] && conv_pipe_kill) killed <= 1'b1;
  end

  /* verilator lint_off SYNCASYNCNET */  // the disable condition samples the asynchronous reset

  a_leg_on_empty_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_pipe_leg_start |-> pipe_valid == '0);

  a_kill_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      killed && pipe_valid[ConvTap] |-> conv_pipe_kill);

endmodule

bind lbv_bp_engine_pipe lbv_bp_engine_pipe_chk u_lbv_bp_engine_pipe_chk (.*);
