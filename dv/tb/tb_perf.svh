  // PERFORMANCE FIGURES
  // Read at the end of a run from the block's counters. Issue cycles are one
  // record each, so the decode cycles left after issue and hazard stalls are
  // the sweeps, phase and leg ends and window switches.
  task automatic report_perf();
    int unsigned decode_cycles, records, edges, stalls, windows, iterations;
    int unsigned idle_prior, idle_ingest, idle_carry, first_prior;
    longint unsigned other;

    host.read('h048, decode_cycles);
    host.read('h04C, records);
    host.read('h050, edges);
    host.read('h054, stalls);
    host.read('h058, idle_prior);
    host.read('h05C, idle_ingest);
    host.read('h060, idle_carry);
    host.read('h064, first_prior);
    host.read('h068, windows);
    host.read('h06C, iterations);
    if (decode_cycles == 0 || windows == 0 || iterations == 0) begin
      control.fail("perf: no decoded window was counted");
      return;
    end

    other = longint'(decode_cycles) - longint'(records) - longint'(stalls);
    $display("perf windows %0d iterations %0d (%0.2f per window)", windows, iterations,
             real'(iterations) / real'(windows));
    $display("perf edge_utilization %0.2f", 100.0 * real'(edges) / (128.0 * real'(decode_cycles)));
    $display("perf cycles_per_iteration %0.1f", real'(decode_cycles) / real'(iterations));
    $display("perf lane_fill %0.2f", 100.0 * real'(edges) / (128.0 * real'(records)));
    $display("perf per_iteration issue %0.1f stalls %0.1f other %0.1f", real'(records) / real'(iterations),
             real'(stalls) / real'(iterations), real'(other) / real'(iterations));
    $display("perf per_window other %0.1f", real'(other) / real'(windows));
    $display("perf idle_prior %0d idle_ingest %0d idle_carry %0d first_prior %0d", idle_prior,
             idle_ingest, idle_carry, first_prior);
  endtask
