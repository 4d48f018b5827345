// Relay leg sequencer against a leg loop written after the reference model, through the buffer moves it asks for.
module tb_relay;
  import lbv_pkg::*;

  localparam int unsigned Windows = 4000;
  localparam int unsigned Watchdog = 2000000;
  localparam int unsigned NoLeg = 15;  // buffer content before any export

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic                      relay_enable;
  logic        [   LegW-1:0] relay_legs;
  logic        [   LegW-1:0] relay_solutions;
  logic                      start;
  logic                      window;
  logic        [        1:0] window_sol;
  logic                      leg_end;
  logic                      converged;
  logic                      graph_error;
  logic                      leg_sweep;
  logic                      restart;
  logic                      export_now;
  logic                      window_converged;
  logic        [   LegW-1:0] legs;
  logic        [   LegW-1:0] running_leg;
  logic                      busy;
  logic                      weight_valid;
  logic signed [WeightW-1:0] weight;
  logic signed [WeightW-1:0] best_weight;
  logic                      swap_valid;
  logic        [        1:0] swap_buf;

  lbv_relay u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_eng_relay_enable     (relay_enable),
      .regs_eng_relay_legs       (relay_legs),
      .regs_eng_relay_solutions  (relay_solutions),
      .ctl_relay_start           (start),
      .ctl_relay_window          (window),
      .ctl_relay_sol             (window_sol),
      .ctl_relay_leg_end         (leg_end),
      .ctl_relay_converged       (converged),
      .ctl_relay_graph_error     (graph_error),
      .relay_ctl_leg_sweep       (leg_sweep),
      .relay_ctl_restart         (restart),
      .relay_ctl_export          (export_now),
      .relay_ctl_window_converged(window_converged),
      .relay_ctl_legs            (legs),
      .relay_ctl_leg             (running_leg),
      .relay_ctl_busy            (busy),
      .vnu_relay_weight_valid    (weight_valid),
      .vnu_relay_weight          (weight),
      .relay_ctl_weight          (best_weight),
      .relay_sol_swap_valid      (swap_valid),
      .relay_sol_swap_buf        (swap_buf)
  );

  // BUFFERS
  // Each buffer holds the number of the leg whose decisions were written to
  // it. The engine writes the spare on a leg-end sweep and the window's buffer
  // on a final export, and a swap exchanges the two.
  int buffer_leg[5];
  int role_of[4];
  int spare;

  task automatic reset_buffers();
    for (int b = 0; b < 5; b++) buffer_leg[b] = NoLeg;
    for (int b = 0; b < 4; b++) role_of[b] = b;
    spare = 4;
  endtask

  // STIMULUS AND CHECKS
  int errors = 0;
  int swaps = 0;
  int ties = 0;
  int weighed = 0;
  int windows_done = 0;
  int legs_run_total = 0;
  int graph_errors = 0;
  int converged_windows = 0;
  int several_solutions = 0;
  int swap_pending = 0;  // swaps seen but not yet applied by the checker

  function automatic void fail(input string text);
    errors++;
    if (errors < 20) $display("ERROR %s", text);
  endfunction

  // Random register values, changed every cycle that is not a start.
  task automatic scramble();
    relay_enable    = 1'($urandom);
    relay_legs      = LegW'($urandom_range(4, 0));
    relay_solutions = LegW'($urandom_range(7, 1));
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
    if (swap_valid) begin
      int held;
      held = role_of[swap_buf];
      role_of[swap_buf] = spare;
      spare = held;
      swaps++;
    end
    start = 1'b0;
    window = 1'b0;
    leg_end = 1'b0;
    weight_valid = 1'b0;
    scramble();
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick();
  endtask

  // One window: the leg loop of the reference model decides what is expected,
  // the sequencer's answers decide what is run and moved.
  task automatic run_window(input bit allow_reset, output bit was_reset);
    bit enable;
    int extra;
    int wanted;
    int count;
    int sol;
    int leg;
    int solutions;
    bit have_best;
    int best;
    int committed;
    bit model_converged;
    int model_legs;
    bit stop;
    int weights         [MaxLegs];
    bit conv_of         [MaxLegs];
    bit error_of        [MaxLegs];
    int reset_leg;

    was_reset = 1'b0;
    enable = 1'($urandom);
    extra = $urandom_range(4, 0);
    wanted = $urandom_range(7, 1);
    count = enable ? extra + 1 : 1;
    sol = $urandom_range(3, 0);
    for (int l = 0; l < MaxLegs; l++) begin
      conv_of[l] = ($urandom_range(2, 0) != 0);
      error_of[l] = !conv_of[l] && ($urandom_range(20, 0) == 0);
      // narrow weights, so that ties happen
      weights[l] = ($urandom_range(3, 0) == 0) ? $urandom_range(3, 0) :
          $signed($urandom_range(200000, 0)) - 100000;
      if ($urandom_range(9, 0) == 0) weights[l] = (1 << (WeightW - 1)) - 1;
      if ($urandom_range(9, 0) == 0) weights[l] = -(1 << (WeightW - 1));
    end

    // reference leg loop
    solutions = 0;
    have_best = 1'b0;
    best = 0;
    committed = NoLeg;
    model_legs = 0;
    stop = 1'b0;
    for (int l = 0; l < count && !stop; l++) begin
      model_legs++;
      if (error_of[l] && !conv_of[l]) begin
        committed = l;
        have_best = 1'b0;
        stop = 1'b1;
      end else if (conv_of[l]) begin
        solutions++;
        if (!have_best || weights[l] < best) begin
          committed = l;
          best = weights[l];
          have_best = 1'b1;
        end
        if (solutions >= wanted) stop = 1'b1;
      end else if (!have_best) begin
        committed = l;
      end
    end
    model_converged = have_best;
    if (model_converged && solutions > 1) several_solutions++;

    // the start samples the settings, later register values must not count
    relay_enable = enable;
    relay_legs = LegW'(extra);
    relay_solutions = LegW'(wanted);
    start = 1'b1;
    @(posedge clk);
    #1;
    start = 1'b0;
    idle($urandom_range(6, 0));
    while (busy) tick();
    window = 1'b1;
    window_sol = 2'(sol);
    tick();

    reset_leg = (allow_reset && $urandom_range(9, 0) == 0) ? $urandom_range(count - 1, 0) : -1;
    leg = 0;
    forever begin
      bit sweep;
      bit again;
      idle($urandom_range(12, 4));
      if (leg == reset_leg) begin
        rst_n = 1'b0;
        #3;
        if (busy || swap_valid) fail("sequencer busy during reset");
        @(posedge clk);
        #1;
        rst_n = 1'b1;
        reset_buffers();
        was_reset = 1'b1;
        return;
      end
      if (running_leg !== LegW'(leg))
        fail($sformatf("running leg %0d, expected %0d", running_leg, leg));
      if (busy) fail("busy at a leg end");
      leg_end = 1'b1;
      converged = conv_of[leg] && !error_of[leg];
      graph_error = error_of[leg] && !conv_of[leg];
      #1;
      sweep = leg_sweep;
      again = restart;
      if (again && !sweep) fail("restart without a sweep");
      if (!again) begin
        if (legs !== LegW'(model_legs)) fail($sformatf("legs %0d, expected %0d", legs, model_legs));
        if (leg + 1 != model_legs)
          fail($sformatf("last leg %0d, expected %0d", leg, model_legs - 1));
        if (window_converged !== model_converged) begin
          fail($sformatf("window converged %b, expected %b", window_converged, model_converged));
        end
        if (export_now) buffer_leg[role_of[sol]] = leg;
      end
      if (sweep) buffer_leg[spare] = leg;
      tick();
      // a weighed candidate holds the engine until its swap
      if (sweep && conv_of[leg] && !busy) fail("not busy while a candidate is weighed");
      converged   = 1'($urandom);
      graph_error = 1'($urandom);
      if (sweep) begin
        idle($urandom_range(5, 0));
        weight = WeightW'(weights[leg]);
        weight_valid = 1'b1;
        if (conv_of[leg] && !error_of[leg]) begin
          weighed++;
          if (have_best && weights[leg] == best && leg != committed) ties++;
        end
        tick();
        idle(2);
      end
      if (!again) break;
      leg++;
      if (leg >= count) begin
        fail("more legs than configured");
        break;
      end
    end
    while (busy) tick();
    if (buffer_leg[role_of[sol]] != committed) begin
      for (int l = 0; l < count; l++) begin
        $display("  leg %0d: converged %b, graph error %b, weight %0d", l, conv_of[l], error_of[l],
                 weights[l]);
      end
      fail($sformatf(
           "window buffer holds leg %0d, expected leg %0d (legs %0d, wanted %0d)",
           buffer_leg[role_of[sol]],
           committed,
           count,
           wanted
           ));
    end
    windows_done++;
    legs_run_total += model_legs;
    if (model_converged) converged_windows++;
    for (int l = 0; l < model_legs; l++) if (error_of[l] && !conv_of[l]) graph_errors++;
  endtask

  initial begin
    bit was_reset;
    void'($urandom(32'h0ee1_a7e5));
    start = 1'b0;
    window = 1'b0;
    window_sol = '0;
    leg_end = 1'b0;
    converged = 1'b0;
    graph_error = 1'b0;
    weight_valid = 1'b0;
    weight = '0;
    scramble();
    reset_buffers();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    idle(2);
    for (int n = 0; n < Windows; n++) begin
      run_window(1'b1, was_reset);
      idle($urandom_range(3, 0));
    end
    $display("windows %0d (%0d converged, %0d with several solutions), legs %0d, graph errors %0d",
             windows_done, converged_windows, several_solutions, legs_run_total, graph_errors);
    $display("weighed candidates %0d, swaps %0d, ties %0d", weighed, swaps, ties);
    if (several_solutions < 100 || swaps < 200 || ties < 10 || graph_errors < 20 ||
        windows_done < Windows / 2) begin
      fail("coverage of the run is too thin");
    end
    if (errors != 0) $fatal(1, "FAIL tb_relay: %0d errors", errors);
    $display("PASS tb_relay");
    $finish;
  end

  int watchdog_count = 0;
  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count > Watchdog) $fatal(1, "FAIL tb_relay: watchdog");
  end

endmodule
