// Assertions bound to the relay leg sequencer.
module lbv_relay_chk
  import lbv_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            ctl_relay_start,
    input logic            ctl_relay_window,
    input logic            ctl_relay_leg_end,
    input logic            ctl_relay_converged,
    input logic            ctl_relay_graph_error,
    input logic            relay_ctl_leg_sweep,
    input logic            relay_ctl_restart,
    input logic            relay_ctl_export,
    input logic [LegW-1:0] relay_ctl_legs,
    input logic [LegW-1:0] relay_ctl_leg,
    input logic            relay_ctl_busy,
    input logic            vnu_relay_weight_valid,
    input logic            relay_sol_swap_valid,
    input logic [LegW-1:0] active_legs,
    input logic [LegW-1:0] active_solutions,
    input logic [LegW-1:0] found_q,
    input logic            weigh_q,
    input logic            keep
);

  // Window of the decode in progress, from its first leg to its last leg end.
  logic window_open;
  logic weighed_last;  // the last leg end started a weighed sweep
  logic start_seen;  // a start since the last window

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open  <= 1'b0;
      weighed_last <= 1'b0;
      start_seen   <= 1'b0;
    end else begin
      if (ctl_relay_window) window_open <= 1'b1;
      else if (ctl_relay_leg_end && !relay_ctl_restart) window_open <= 1'b0;
      if (ctl_relay_leg_end) weighed_last <= relay_ctl_leg_sweep;
      else if (vnu_relay_weight_valid) weighed_last <= 1'b0;
      if (ctl_relay_start) start_seen <= 1'b1;
      else if (ctl_relay_window) start_seen <= 1'b0;
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // the disable condition samples the asynchronous reset

  // CONTROL KNOWN
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ctl_relay_start,
        ctl_relay_window,
        ctl_relay_leg_end,
        vnu_relay_weight_valid,
        relay_sol_swap_valid,
        relay_ctl_busy
      }
  ));

  a_decision_known :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_relay_leg_end |-> !$isunknown(
      {
        ctl_relay_converged,
        ctl_relay_graph_error,
        relay_ctl_leg_sweep,
        relay_ctl_restart,
        relay_ctl_export,
        relay_ctl_legs
      }
  ));

  // WINDOWS AND LEGS
  a_window_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_relay_window |->
      start_seen || ctl_relay_start);

  a_one_summary_per_window :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_relay_window |-> !window_open);

  a_leg_end_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_relay_leg_end |-> window_open);

  a_settings_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) window_open |->
      (active_legs >= LegW'(1)) && (active_legs <= LegW'(MaxLegs)) &&
      (active_solutions != '0));

  a_legs_within_setting :
  assert property (@(posedge clk) disable iff (!rst_n) window_open |->
      (relay_ctl_leg < active_legs) && (relay_ctl_legs <= active_legs));

  a_solutions_within_legs :
  assert property (@(posedge clk) disable iff (!rst_n) window_open |-> found_q <= relay_ctl_leg);

  // DECISIONS
  a_restart_sweeps :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_relay_leg_end && relay_ctl_restart |->
      relay_ctl_leg_sweep && !relay_ctl_export);

  a_graph_error_ends :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_relay_leg_end && ctl_relay_graph_error
      |-> !relay_ctl_restart && relay_ctl_export);

  a_no_export_after_weighing :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_relay_leg_end && relay_ctl_leg_sweep
      |-> !relay_ctl_export);

  // CANDIDATE HANDSHAKE
  // A weight is taken before the next leg ends, and a kept candidate swaps
  // buffer roles exactly once, in the cycle after its weight.
  a_weight_before_next_leg_end :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_relay_leg_end |-> !weigh_q &&
      !relay_ctl_busy);

  a_weight_follows_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) vnu_relay_weight_valid |-> weighed_last);

  a_swap_after_keep :
  assert property (@(posedge clk) disable iff (!rst_n) relay_sol_swap_valid |-> $past(keep));

  a_swap_once :
  assert property (@(posedge clk) disable iff (!rst_n) relay_sol_swap_valid |=> !relay_sol_swap_valid);

  a_no_new_window_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_relay_window |-> !relay_ctl_busy);

endmodule

bind lbv_relay lbv_relay_chk u_relay_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctl_relay_start       (ctl_relay_start),
    .ctl_relay_window      (ctl_relay_window),
    .ctl_relay_leg_end     (ctl_relay_leg_end),
    .ctl_relay_converged   (ctl_relay_converged),
    .ctl_relay_graph_error (ctl_relay_graph_error),
    .relay_ctl_leg_sweep   (relay_ctl_leg_sweep),
    .relay_ctl_restart     (relay_ctl_restart),
    .relay_ctl_export      (relay_ctl_export),
    .relay_ctl_legs        (relay_ctl_legs),
    .relay_ctl_leg         (relay_ctl_leg),
    .relay_ctl_busy        (relay_ctl_busy),
    .vnu_relay_weight_valid(vnu_relay_weight_valid),
    .relay_sol_swap_valid  (relay_sol_swap_valid),
    .active_legs           (active_q.legs),
    .active_solutions      (active_q.solutions),
    .found_q               (found_q),
    .weigh_q               (weigh_q),
    .keep                  (keep)
);
