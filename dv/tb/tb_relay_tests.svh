  // RELAY TESTS
  // A reset or abort must land inside the decode of the window after result
  // relay_target. After that result the testbench reads RECORDS until it
  // has grown by relay_steps, so the target window has issued that many
  // records, and then waits a random 0 to relay_extra cycles. LEGS and
  // ITERATIONS are not read for this, because the block adds a window's
  // legs and iterations to them only at its result. The cases' windows issue
  // about 12 records per iteration, so the default of 36 lands in the third
  // iteration, past a leg 0 of one iteration and far before the last leg.
  int unsigned relay_target = 1;
  int unsigned relay_steps = 36;
  int unsigned relay_extra = 200;
  int unsigned relay_abort_gap = 0;

  // Result headers in arrival order
  bit show_results = $test$plusargs("show_results");
  logic [63:0] relay_headers[$];
  string result_bodies[$];  // beats after the header, in hex
  int unsigned relay_beat;

  always @(posedge clk) begin
    if (show_results && syn_if.tvalid && syn_if.tready)
      $display("[%0d] round beat %h%s", control.cycle, syn_if.tdata, syn_if.tlast ? " last" : "");
    if (!rst_n) begin
      relay_beat = 0;
    end else if (res_if.tvalid && res_if.tready) begin
      if (relay_beat == 0) begin
        relay_headers.push_back(res_if.tdata);
        result_bodies.push_back("");
        if (show_results) $display("[%0d] result header %h", control.cycle, res_if.tdata);
      end else begin
        result_bodies[result_bodies.size()-1] = {result_bodies[result_bodies.size()-1],
                                                $sformatf(" %h", res_if.tdata)};
      end
      relay_beat = res_if.tlast ? 0 : relay_beat + 1;
    end
  end

  // Abort outcome to check at the end: the window in decode keeps its normal
  // result and every later window of the experiment is aborted.
  bit relay_abort_done;
  int unsigned relay_abort_header;
  int unsigned relay_abort_windows;

  localparam int unsigned RegRecordsTb = 'h04C;

  function automatic bit relay_test();
    return test_name inside {"relay", "relay_reset", "relay_abort"};
  endfunction

  // Splits the stream before the second experiment of context 0
  function automatic void relay_split(tb_item stream[$], ref tb_item first[$], ref tb_item second[$]);
    int experiments = 0;
    first.delete();
    second.delete();
    foreach (stream[i]) begin
      if (stream[i].is_packet() && stream[i].ctx() == 0 && stream[i].first_round()) experiments++;
      if (experiments >= 2) second.push_back(stream[i]);
      else first.push_back(stream[i]);
    end
  endfunction

  task automatic relay_mid_leg(tb_case test_case, ref tb_item stream[$]);
    tb_item first[$];
    tb_item second[$];
    longint unsigned base = res_packets;
    longint unsigned since;
    int unsigned hold;
    int unsigned counter_addr;
    string counter_name;
    string what = test_name == "relay_reset" ? "reset" : "abort";

    void'($value$plusargs("relay_target=%d", relay_target));
    void'($value$plusargs("relay_steps=%d", relay_steps));
    void'($value$plusargs("relay_extra=%d", relay_extra));
    void'($value$plusargs("relay_abort_gap=%d", relay_abort_gap));
    relay_split(stream, first, second);
    if (test_name == "relay_abort" && second.size() == 0) begin
      control.fail("relay_abort: the case has no second experiment on context 0");
      return;
    end

    // Wait for the target window's decode
    if (test_name == "relay_reset") first = stream;
    stream_running = 1;
    fork
      run_stream(first);
    join_none
    while (res_packets < base + relay_target) begin
      @(posedge clk);
      if (control.errors != 0) return;
    end

    // Its progress, seen in a counter
    begin
      int unsigned start_value;
      int unsigned value;
      counter_addr = RegRecordsTb;
      counter_name = "RECORDS";
      host.read(counter_addr, start_value);
      value = start_value;
      while (value - start_value < relay_steps) begin
        host.read(counter_addr, value);
        if (res_packets != base + relay_target) begin
          control.fail($sformatf("%s: the target window's result came after result %0d with %s grown by %0d, before the %s",
                                 test_name, relay_target, counter_name, value - start_value, what));
          return;
        end
      end
      hold = test_random.range(0, relay_extra);
      since = control.cycle;
      $display("[%0d] %s grown from %0d to %0d since result %0d", control.cycle, counter_name,
               start_value, value, relay_target);
    end
    while (control.cycle - since < hold) begin
      @(posedge clk);
      if (res_packets != base + relay_target) begin
        control.fail($sformatf(
                     "%s: the target window's result came %0d cycles after %s grew, before the %s",
                     test_name,
                     control.cycle - since,
                     counter_name,
                     what
                     ));
        return;
      end
    end
    $display("[%0d] %s %0d cycles after %s grew, %0d results outstanding", control.cycle, what,
             hold, counter_name, lbvm_outstanding(-1));

    if (test_name == "relay_reset") begin
      reset_block(test_random.range(1, 8), 1);
      check_registers("after the reset in a relay leg");
      load_tables(test_case);
      apply_config(test_case);
      return;
    end

    wait (!stream_running);
    relay_abort_windows = lbvm_outstanding(0);
    relay_abort_header = relay_headers.size();
    relay_abort_probe(second[0]);
    relay_abort_done = 1;
    void'(second.pop_front());
    stream = second;
  endtask

  // Writes CMD.abort of context 0, and in the cycle after the write is taken
  // offers the next experiment's first round, a register write and a read of
  // CFG0 together. Nothing requires the block to take them in that cycle, so
  // the cycle they are taken in is only printed.
  task automatic relay_abort_probe(tb_item packet);
    bit aw_done = 0;
    bit w_done = 0;
    int unsigned taken_at[3] = '{0, 0, 0};
    longint unsigned start;
    longint unsigned since = control.cycle;
    int unsigned responses = 0;

    axil_if.awaddr <= 16'(ctx_reg(0, CtxCmd));
    axil_if.awvalid <= 1'b1;
    axil_if.wdata <= 32'h1;
    axil_if.wstrb <= 4'hF;
    axil_if.wvalid <= 1'b1;
    axil_if.bready <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (axil_if.awvalid && axil_if.awready) begin
        aw_done = 1;
        axil_if.awvalid <= 1'b0;
      end
      if (axil_if.wvalid && axil_if.wready) begin
        w_done = 1;
        axil_if.wvalid <= 1'b0;
      end
      control.check_wait(since, "abort write");
    end
    start = control.cycle;

    // First cycle after the abort, or relay_abort_gap cycles later
    repeat (relay_abort_gap) begin
      @(posedge clk);
      if (axil_if.bvalid && axil_if.bready) responses++;
    end
    syn_if.tvalid <= 1'b1;
    syn_if.tdata <= packet.data[0];
    syn_if.tlast <= packet.last[0];
    fork
      begin
        // The probe write, with the abort's response still to come
        axil_if.awaddr <= 16'(RegIrqEnable);
        axil_if.awvalid <= 1'b1;
        axil_if.wdata <= 32'h0000_0000;
        axil_if.wvalid <= 1'b1;
        aw_done = 0;
        w_done  = 0;
        while (!(aw_done && w_done) || responses < 2) begin
          @(posedge clk);
          if (axil_if.awvalid && axil_if.awready) begin
            aw_done = 1;
            axil_if.awvalid <= 1'b0;
          end
          if (axil_if.wvalid && axil_if.wready) begin
            w_done = 1;
            axil_if.wvalid <= 1'b0;
          end
          if (axil_if.bvalid && axil_if.bready) responses++;
          if (aw_done && w_done && taken_at[1] == 0) taken_at[1] = int'(control.cycle - start);
          control.check_wait(start, "probe write after the abort");
        end
        axil_if.bready <= 1'b0;
      end
      begin
        do @(posedge clk); while (!syn_if.tready);
        taken_at[0] = int'(control.cycle - start);
        syn_driver.idle();
        for (int b = 1; b < packet.data.size(); b++) syn_driver.send_beat(packet.data[b], packet.last[b]);
      end
      begin
        int unsigned expected;
        axil_if.araddr  <= 16'(ctx_reg(0, CtxCfg0));
        axil_if.arvalid <= 1'b1;
        axil_if.rready  <= 1'b1;
        do @(posedge clk); while (!axil_if.arready);
        axil_if.arvalid <= 1'b0;
        taken_at[2] = int'(control.cycle - start);
        while (!(axil_if.rvalid && axil_if.rready)) @(posedge clk);
        axil_if.rready <= 1'b0;
        if (lbvm_reg_predict(ctx_reg(0, CtxCfg0), expected) == 0)
          control.fail("the model does not predict CFG0 after the abort");
        else if (axil_if.rdata != expected)
          control.fail($sformatf(
                       "CFG0 read in the cycle after the abort: %h, model %h", axil_if.rdata, expected));
      end
    join
    $display("[%0d] after the abort: round header taken in cycle %0d, write in %0d, read in %0d",
             control.cycle, taken_at[0], taken_at[1], taken_at[2]);
  endtask

  // LEG GAP
  // Cycles from the last issue of a leg to the first issue of the leg that its
  // restart sweep starts, printed at the end for the largest excess over the
  // window's words. The engine's checker asserts the bound.
  int unsigned leg_gaps;
  int leg_gap_excess;
  int unsigned leg_gap_cycles;
  int unsigned leg_gap_words;
  int unsigned gap_idle;
  bit gap_armed;
  int unsigned gap_words;

`ifndef TB_NETLIST
  always @(posedge clk) begin
    if (!rst_n) begin
      gap_idle  = 0;
      gap_armed = 0;
    end else begin
      if (dut.u_bp_engine.gs_eng_issue_valid) begin
        if (gap_armed && (leg_gaps == 0 || int'(gap_idle + 1) - int'(gap_words) > leg_gap_excess))
        begin
          leg_gap_excess = int'(gap_idle + 1) - int'(gap_words);
          leg_gap_cycles = gap_idle + 1;
          leg_gap_words  = gap_words;
        end
        if (gap_armed) leg_gaps++;
        gap_idle  = 0;
        gap_armed = 0;
      end else begin
        gap_idle++;
      end
      if (dut.u_bp_engine.eng_vnu_sweep.start) begin
        gap_armed = dut.u_bp_engine.eng_vnu_sweep.leg_end &&
            dut.u_bp_engine.eng_vnu_sweep.restart && !gap_armed;
        gap_words = dut.u_bp_engine.eng_vnu_sweep.load_words;
      end
    end
  end
`endif

  // A netlist has no engine hierarchy to watch, so a relay measurement fails
  // there instead of printing no gap.
  function automatic void report_leg_gaps();
`ifdef TB_NETLIST
    if (relay_test() && $test$plusargs("perf"))
      control.fail("relay leg gaps are measured inside the engine, which a netlist does not have");
`endif
    if (leg_gaps != 0)
      $display("relay leg gap: %0d legs, largest %0d cycles over %0d words (LatPipe %0d)",
               leg_gaps, leg_gap_cycles, leg_gap_words, lbv_pkg::LatPipe);
  endfunction

  // Reads LEGS and UNCONVERGED once every result is in, and checks the abort
  // outcome.
  task automatic relay_end();
    int unsigned addrs[2] = '{'h070, 'h074};
    string names[2] = '{"LEGS", "UNCONVERGED"};
    wait_results("end of relay test");
    repeat (200) @(posedge clk);
    foreach (addrs[i]) begin
      int unsigned expected;
      int unsigned value;
      host.read(addrs[i], value);
      if (lbvm_reg_predict(addrs[i], expected) == 0)
        control.fail($sformatf("the model does not predict %s", names[i]));
      else if (value != expected)
        control.fail($sformatf("%s reads %0d, model %0d", names[i], value, expected));
      $display("counter %s %0d", names[i], value);
    end

    if (relay_abort_done) begin
      if (relay_abort_windows < 2)
        control.fail($sformatf("abort met %0d windows, the test needs two", relay_abort_windows));
      for (int unsigned k = 0; k < relay_abort_windows; k++) begin
        int unsigned index = relay_abort_header + k;
        if (index >= relay_headers.size()) begin
          control.fail($sformatf("result %0d after the abort is missing", k));
          break;
        end
        if (relay_headers[index][5] != (k != 0))
          control.fail($sformatf(
                       "result %0d after the abort (header %h): aborted %b, expected %b",
                       k,
                       relay_headers[index],
                       relay_headers[index][5],
                       k != 0
                       ));
      end
    end
  endtask
