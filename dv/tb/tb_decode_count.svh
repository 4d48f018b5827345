  // DECODE COUNT DURING A DETECTOR WAIT
  // Results are held, so the commit stops at the header of the first result
  // and the carry of the window after it is never sent. The window after that
  // is started and waits for its detectors, and the engine has nothing else to
  // do. The test looks for a read interval over which IDLE_CARRY grew every
  // cycle and requires DECODE_CYCLES to stay put over that interval.
  localparam int unsigned DecodeHoldInterval = 1000;
  localparam int unsigned DecodeHoldTries = 200;
  localparam int unsigned RegHoldDecodeCycles = 'h048;
  localparam int unsigned RegHoldIdleCarry = 'h060;

  function automatic bit decode_count_test(string name);
    return name == "decode_hold";
  endfunction

  task automatic read_decode_idle(output int unsigned decode, output int unsigned idle,
                                  output longint unsigned at);
    host.read(RegHoldDecodeCycles, decode);
    at = control.cycle;
    host.read(RegHoldIdleCarry, idle);
  endtask

  task automatic test_decode_hold(tb_case test_case, tb_item stream[$]);
    int unsigned decode_before;
    int unsigned decode_after;
    int unsigned idle_before;
    int unsigned idle_after;
    longint unsigned read_before;
    longint unsigned read_after;
    bit placed;
    host.delay_percent = 0;
    load_tables(test_case);
    apply_config(test_case);
    res_sink.ready_percent = 0;
    fork
      run_stream(stream);
    join_none

    // Read pairs until one spans a wait
    placed = 0;
    read_decode_idle(decode_after, idle_after, read_after);
    for (int n = 0; n < DecodeHoldTries && !placed && !control.stop; n++) begin
      decode_before = decode_after;
      idle_before   = idle_after;
      read_before   = read_after;
      repeat (DecodeHoldInterval) @(posedge clk);
      read_decode_idle(decode_after, idle_after, read_after);
      placed = (idle_after - idle_before >= read_after - read_before);
    end
    if (!placed) begin
      control.fail("decode hold: no read interval in which the engine waited for a carry throughout");
    end else begin
      $display("[%0d] decode hold: IDLE_CARRY %0d to %0d, DECODE_CYCLES %0d to %0d over %0d cycles",
               control.cycle, idle_before, idle_after, decode_before, decode_after,
               read_after - read_before);
      if (decode_after != decode_before)
        control.fail($sformatf("decode hold: DECODE_CYCLES grew by %0d while the engine waited",
                               decode_after - decode_before));
    end

    res_sink.ready_percent = 80;
    wait (!stream_running);
  endtask
