// Relay leg sequencer: picks the next leg, counts solutions and keeps the lightest one.
module lbv_relay
  import lbv_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // settings, sampled at decode start
    input  logic                      regs_eng_relay_enable,
    input  logic        [   LegW-1:0] regs_eng_relay_legs,
    input  logic        [   LegW-1:0] regs_eng_relay_solutions,
    input  logic                      ctl_relay_start,
    // window and leg ends
    input  logic                      ctl_relay_window,
    input  logic        [        1:0] ctl_relay_sol,
    input  logic                      ctl_relay_leg_end,
    input  logic                      ctl_relay_converged,
    input  logic                      ctl_relay_graph_error,
    output logic                      relay_ctl_leg_sweep,
    output logic                      relay_ctl_restart,
    output logic                      relay_ctl_export,
    output logic                      relay_ctl_window_converged,
    output logic        [   LegW-1:0] relay_ctl_legs,
    output logic        [   LegW-1:0] relay_ctl_leg,
    output logic                      relay_ctl_busy,
    // candidate weight from the leg-end sweep
    input  logic                      vnu_relay_weight_valid,
    input  logic signed [WeightW-1:0] vnu_relay_weight,
    output logic signed [WeightW-1:0] relay_ctl_weight,
    // buffer roles
    output logic                      relay_sol_swap_valid,
    output logic        [        1:0] relay_sol_swap_buf
);

  typedef struct packed {
    logic [LegW-1:0] legs;  // legs in all, 1 to 5
    logic [LegW-1:0] solutions;  // converged legs wanted, 1 to 7
  } settings_t;

  // SETTINGS
  // A start is taken while the window before it still runs its legs, so the
  // sampled settings wait beside the active ones.
  settings_t next_settings;
  settings_t pending_q;
  settings_t active_q;

  always_comb begin
    next_settings.legs      = regs_eng_relay_enable ? regs_eng_relay_legs + 1'b1 : LegW'(1);
    next_settings.solutions = regs_eng_relay_solutions;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      active_q  <= '0;
    end else begin
      if (ctl_relay_start) pending_q <= next_settings;
      if (ctl_relay_window) active_q <= pending_q;
    end
  end

  // LEG DECISION
  // Taken in the leg's last drain cycle from registered state only.
  logic [LegW-1:0] leg_q;
  logic [LegW-1:0] found_q;
  logic            have_best_q;
  logic            converged;
  logic [LegW-1:0] found_next;
  logic            more_legs;

  assign converged = ctl_relay_converged && !ctl_relay_graph_error;
  assign found_next = found_q + LegW'(converged);
  assign more_legs = !ctl_relay_graph_error && (leg_q + 1'b1 < active_q.legs) &&
      (found_next < active_q.solutions);

  // A restart always sweeps. A last leg sweeps only to weigh a solution against
  // an earlier one; otherwise its decisions go straight to the window's buffer
  // when they are committed, or are dropped when an earlier solution stands.
  assign relay_ctl_restart = more_legs;
  assign relay_ctl_leg_sweep = more_legs || (converged && have_best_q);
  assign relay_ctl_export = !more_legs && (ctl_relay_graph_error || !have_best_q);
  assign relay_ctl_window_converged = !ctl_relay_graph_error && (converged || have_best_q);
  assign relay_ctl_legs = leg_q + 1'b1;
  assign relay_ctl_leg = leg_q;

  // CANDIDATE
  // A converged leg that is weighed waits for its weight. The earliest solution
  // wins a tie, so only a lighter one replaces the best.
  logic                      weigh_q;
  logic                      keep_q;
  logic                      keep;
  logic signed [WeightW-1:0] best_weight_q;
  logic        [        1:0] sol_q;

  assign keep = weigh_q && vnu_relay_weight_valid &&
      (!have_best_q || (vnu_relay_weight < best_weight_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leg_q         <= '0;
      found_q       <= '0;
      have_best_q   <= 1'b0;
      weigh_q       <= 1'b0;
      keep_q        <= 1'b0;
      best_weight_q <= '0;
      sol_q         <= '0;
    end else if (ctl_relay_window) begin
      leg_q         <= '0;
      found_q       <= '0;
      have_best_q   <= 1'b0;
      weigh_q       <= 1'b0;
      keep_q        <= 1'b0;
      best_weight_q <= '0;
      sol_q         <= ctl_relay_sol;
    end else begin
      if (ctl_relay_leg_end) begin
        found_q <= found_next;
        weigh_q <= converged && relay_ctl_leg_sweep;
        if (more_legs) leg_q <= leg_q + 1'b1;
      end else if (vnu_relay_weight_valid) begin
        weigh_q <= 1'b0;
      end
      keep_q <= keep;
      if (keep) begin
        have_best_q   <= 1'b1;
        best_weight_q <= vnu_relay_weight;
      end
    end
  end

  assign relay_ctl_busy = weigh_q || keep_q;
  assign relay_ctl_weight = best_weight_q;

  assign relay_sol_swap_valid = keep_q;
  assign relay_sol_swap_buf = sol_q;

endmodule
