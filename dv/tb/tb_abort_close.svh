  // ABORTS OF ONE-ROUND WINDOWS
  // One context with W = C = 1, so every round forms a window at its tlast.
  //
  // abort_numbering sends a 3-round experiment back to back with the result
  // sink always ready and clears CFG0.enable a swept number of cycles after
  // the first round's tlast, the first time at the edge of the last tlast.
  // A WINDOWS read right after the write that shows no decode ended means
  // window 0's decode had not ended at the write. Window 1 then waited for
  // window 0's carry, and window 2 for window 1's, so both must come back
  // aborted.
  //
  // abort_admission holds admission by the structural update, sends a whole
  // experiment of two or three windows and takes CMD.abort a planned number
  // of cycles after the last tlast, or in its very cycle. No window can have
  // been offered, so every one must come back aborted.
  //
  // abort_ring_full holds the results and streams a long experiment until the
  // ring is full, aborts the context and lets the results out. Every window
  // formed gets one result, and the context then takes a new experiment.
  localparam int unsigned RegWindows = 'h068;
  localparam int unsigned CloseFirst = 4;  // cycles from the first tlast to the enable clear
  localparam int unsigned CloseLast = 1000;
  localparam int unsigned CloseTail = 16;  // placements after window 0's decode before the sweep ends
  localparam int CloseOffsets[10] = '{0, 4, 5, 6, 7, 0, 1, 2, 3, 8};
  localparam int unsigned RingQuiet = 2000;  // cycles without a round beat that show the ring full
  localparam int unsigned RingRelease = 20000;  // cycles allowed for the round port to open after the abort

  function automatic bit abort_close_test(string name);
    return name inside {"abort_numbering", "abort_admission", "abort_ring_full"};
  endfunction

  // MONITOR
  longint unsigned close_edge;
  longint unsigned close_tlasts;
  longint unsigned close_tlast_edge;
  longint unsigned close_write_edge;
  longint unsigned close_syn_edge;
  int unsigned close_ctx;
  bit close_in_packet;
  int unsigned close_pkt_ctx;
  int unsigned close_res_beat;
  bit close_flags[$];  // aborted flag of each result of the context, in order
  longint unsigned close_res_edges[$];
  int unsigned close_aw[$];
  int unsigned close_w[$];

  always @(posedge clk) begin
    close_edge++;
    if (!rst_n) begin
      close_aw.delete();
      close_w.delete();
      close_in_packet = 0;
      close_res_beat  = 0;
    end else begin
      if (syn_if.tvalid && syn_if.tready) begin
        close_syn_edge = close_edge;
        if (!close_in_packet) close_pkt_ctx = hdr_ctx(syn_if.tdata);
        if (syn_if.tlast && close_pkt_ctx == close_ctx) begin
          close_tlasts++;
          close_tlast_edge = close_edge;
        end
        close_in_packet = !syn_if.tlast;
      end

      if (axil_if.awvalid && axil_if.awready) close_aw.push_back(axil_if.awaddr);
      if (axil_if.wvalid && axil_if.wready) close_w.push_back(axil_if.wdata);
      while (close_aw.size() > 0 && close_w.size() > 0) begin
        int unsigned addr;
        int unsigned data;
        addr = close_aw.pop_front();
        data = close_w.pop_front();
        if (closes_context(addr, data, close_ctx)) close_write_edge = close_edge;
      end

      if (res_if.tvalid && res_if.tready) begin
        if (close_res_beat == 0 && res_if.tdata[2:0] == 3'(close_ctx)) begin
          close_flags.push_back(res_if.tdata[5]);
          close_res_edges.push_back(close_edge);
        end
        close_res_beat = res_if.tlast ? 0 : close_res_beat + 1;
      end
    end
  end

  function automatic string close_outcome(int unsigned first, int unsigned count);
    string text = "";
    for (int unsigned k = first; k < first + count; k++)
      text = {text, k < close_flags.size() ? (close_flags[k] ? "A" : "n") : "-"};
    return text;
  endfunction

  // The experiment is sent again and must decode without an aborted result.
  task automatic close_replay(packet_list_t rounds, string where);
    int unsigned first = close_flags.size();
    run_stream(rounds);
    wait_results(where);
    for (int unsigned k = first; k < close_flags.size(); k++)
      if (close_flags[k]) control.fail($sformatf("%s: window %0d came back aborted", where, k - first));
    if (close_flags.size() - first != rounds.size())
      control.fail($sformatf("%s: %0d results for %0d windows", where, close_flags.size() - first, rounds.size()));
  endtask

  // ENABLE CLEARED BEFORE WINDOW 0'S DECODE ENDS
  task automatic close_numbering(int unsigned cfg, packet_list_t rounds);
    int unsigned placements = 0;
    int unsigned strict = 0;
    int unsigned decoded_run = 0;
    string outcomes = "";

    res_sink.always_ready = 1;
    for (int unsigned offset = CloseFirst; offset <= CloseLast && decoded_run < CloseTail; offset++) begin
      longint unsigned tlasts = close_tlasts;
      longint unsigned first_tlast;
      int unsigned windows_before;
      int unsigned windows_after;
      int unsigned first = close_flags.size();
      int seq_base = lbvm_ctx_seq(close_ctx);
      string where = $sformatf("abort_numbering offset %0d", offset);

      host.read(RegWindows, windows_before);
      fork
        run_stream(rounds);
        begin
          wait (close_tlasts != tlasts || control.stop);
          first_tlast = close_edge;
          repeat (offset - 1) @(posedge clk);
          host.write(ctx_reg(close_ctx, CtxCfg0), cfg & ~32'd1);
        end
      join
      host.read(RegWindows, windows_after);
      if (close_write_edge - first_tlast != offset)
        control.fail($sformatf("%s: enable cleared %0d cycles after the first tlast", where,
                               close_write_edge - first_tlast));
      if (close_tlast_edge > close_write_edge)
        control.fail($sformatf("%s: the last tlast came %0d cycles after the write", where,
                               close_tlast_edge - close_write_edge));

      if (windows_after == windows_before) begin
        for (int k = 1; k < int'(rounds.size()); k++)
          if (lbvm_abort_unread(close_ctx, seq_base + k) == 0)
            control.fail($sformatf("%s: the model holds no window %0d", where, seq_base + k));
        strict++;
        decoded_run = 0;
      end else begin
        decoded_run++;
      end

      wait_results(where);
      host.write(ctx_reg(close_ctx, CtxCfg0), cfg);
      $display("[%0d] %s: %s, results %s, first result %0d cycles after the write", control.cycle, where,
               windows_after == windows_before ? "window 0 not yet decoded" : "window 0 decoded",
               close_outcome(first, rounds.size()),
               first < close_res_edges.size() ? longint'(close_res_edges[first]) - longint'(close_write_edge) : 0);
      outcomes = {outcomes, close_outcome(first, rounds.size()), " "};
      placements++;
      if (control.stop) break;
    end

    close_replay(rounds, "abort_numbering replay");
    $display("abort_numbering: %0d placements, %0d with window 0 not yet decoded at the write", placements, strict);
    $display("abort_numbering: results per placement %s", outcomes);
    if (strict == 0) control.fail("abort_numbering: no write was taken before window 0's decode ended");
  endtask

  // ABORT WITH ADMISSION HELD
  task automatic close_admission(packet_list_t rounds);
    packet_list_t experiments[2];
    int unsigned placements = 0;
    int unsigned same_edge = 0;

    experiments[0] = rounds;
    for (int k = 0; k < 2; k++) experiments[1].push_back(rounds[k].copy());
    experiments[1][1].data[0][4] = 1'b1;  // final_round

    res_sink.always_ready = 1;
    foreach (CloseOffsets[o]) begin
      packet_list_t sent = experiments[o % 2];
      packet_list_t head;
      int unsigned first = close_flags.size();
      int unsigned due;
      int seq_next;
      longint signed measured;
      string where = $sformatf("abort_admission placement %0d", placements);

      for (int k = 0; k + 1 < int'(sent.size()); k++) head.push_back(sent[k]);
      struct_update_begin();
      run_stream(head);
      held_timed_abort(sent[sent.size()-1], CloseOffsets[o], close_ctx, -1);
      measured = longint'(held_abort_edge[close_ctx]) - longint'(held_tlast_edge[close_ctx]);
      if (measured == 0) same_edge++;
      due = lbvm_outstanding(close_ctx);
      seq_next = lbvm_ctx_seq(close_ctx);
      if (due != sent.size())
        control.fail($sformatf("%s: the model holds %0d windows, %0d rounds were sent", where, due, sent.size()));
      for (int k = 0; k < int'(due); k++)
        if (lbvm_abort_unread(close_ctx, seq_next - int'(due) + k) == 0)
          control.fail($sformatf("%s: the model holds no window %0d", where, seq_next - int'(due) + k));

      repeat (test_random.range(0, 200)) @(posedge clk);
      struct_update_end();
      wait_results(where);
      $display("[%0d] %s: %0d windows, abort %0d cycles after the last tlast, results %s", control.cycle,
               where, due, measured, close_outcome(first, due));
      close_replay(sent, $sformatf("%s replay", where));
      placements++;
      if (control.stop) break;
    end
    if (same_edge == 0) control.fail("abort_admission: no abort was taken in the cycle of the last tlast");
  endtask

  // ABORT WITH THE RING FULL
  bit ring_sender_stop;
  bit ring_sender_done;

  task automatic ring_sender(packet_list_t rounds);
    foreach (rounds[k]) begin
      if (ring_sender_stop || control.stop) break;
      syn_driver.send_packet(rounds[k]);
    end
    ring_sender_done = 1;
  endtask

  task automatic close_ring_full(packet_list_t long_rounds, packet_list_t rounds);
    longint unsigned tlasts = close_tlasts;
    int unsigned seq_read;
    int unsigned windows_before;
    int unsigned windows_after;
    int unsigned taken;
    int unsigned due;
    int seq_next;
    int unsigned strict = 0;
    int unsigned first = close_flags.size();

    host.read(RegWindows, windows_before);
    res_sink.always_ready = 0;
    res_sink.ready_percent = 0;
    ring_sender_stop = 0;
    ring_sender_done = 0;
    fork
      ring_sender(long_rounds);
    join_none

    // Ring full
    close_syn_edge = close_edge;
    do begin
      @(posedge clk);
      if (ring_sender_done) begin
        control.fail($sformatf("abort_ring_full: all %0d rounds were taken with the results held",
                               long_rounds.size()));
        $fatal(1, "abort_ring_full: no full ring");
      end
    end while (close_edge - close_syn_edge < RingQuiet);
    taken = close_tlasts - tlasts;
    held_settled_seq(close_ctx, seq_read);
    $display("[%0d] abort_ring_full: %0d of %0d rounds taken, SEQ %0d, the model holds %0d windows",
             control.cycle, taken, long_rounds.size(), seq_read & 'hFFFF, lbvm_outstanding(close_ctx));

    // Abort, then the results let out
    ring_sender_stop = 1;
    host.write(ctx_reg(close_ctx, CtxCmd), 1);
    host.read(RegWindows, windows_after);
    due = lbvm_outstanding(close_ctx);
    seq_next = lbvm_ctx_seq(close_ctx);
    for (int k = int'(windows_after - windows_before) + 1; k < int'(due); k++) begin
      if (lbvm_abort_unread(close_ctx, seq_next - int'(due) + k) == 0)
        control.fail($sformatf("abort_ring_full: the model holds no window %0d", seq_next - int'(due) + k));
      strict++;
    end
    $display("[%0d] abort_ring_full: abort taken, %0d windows decoded, %0d windows due, %0d of them must come back aborted",
             control.cycle, windows_after - windows_before, due, strict);
    res_sink.always_ready = 1;

    // Rest of the held packet, then a new experiment
    ring_release("the rest of the packet held at the abort", first, due);
    ring_sender_stop = 0;
    ring_sender_done = 0;
    fork
      ring_sender(rounds);
    join_none
    ring_release("the new experiment", first, due);
    wait_results("abort_ring_full after the abort");
    $display("[%0d] abort_ring_full: results %s, then %s", control.cycle, close_outcome(first, due),
             close_outcome(first + due, rounds.size()));
    if (close_flags.size() - first != due + rounds.size())
      control.fail($sformatf("abort_ring_full: %0d results for %0d windows", close_flags.size() - first,
                             due + rounds.size()));
    for (int unsigned k = first + due; k < close_flags.size(); k++)
      if (close_flags[k])
        control.fail($sformatf("abort_ring_full: window %0d of the new experiment came back aborted", k - first - due));
  endtask

  // The round port must take every beat the sender offers after the abort.
  task automatic ring_release(string what, int unsigned first, int unsigned due);
    longint unsigned since = control.cycle;
    int unsigned idle_carry;
    int unsigned idle_later;

    host.read(RegIdleCarry, idle_carry);
    while (!ring_sender_done) begin
      @(posedge clk);
      if (control.cycle - since > RingRelease) begin
        host.read(RegIdleCarry, idle_later);
        control.fail($sformatf(
                     "abort_ring_full: s_axis_syn_tready held low on %s for %0d cycles with the result sink ready, %0d of %0d results of the aborted experiment out (%s), IDLE_CARRY %0d, %0d cycles later %0d",
                     what, RingRelease, close_flags.size() - first, due, close_outcome(first, close_flags.size() - first),
                     idle_carry, control.cycle - since, idle_later));
        $fatal(1, "hang");
      end
    end
  endtask

  // RUN
  task automatic run_abort_close_test(tb_case test_case, tb_item stream[$]);
    packet_list_t experiments[$];
    packet_list_t short_rounds;
    packet_list_t long_rounds;
    int unsigned cfg;

    syn_driver.gap_percent = 0;
    host.delay_percent = 0;
    load_tables(test_case);
    apply_config(test_case);

    close_ctx = CtxLimit;
    for (int unsigned ctx = 0; ctx < NumCtx && close_ctx == CtxLimit; ctx++) begin
      cfg = case_cfg(test_case, ctx_reg(ctx, CtxCfg0));
      if (cfg[0] && ((cfg >> 8) & 'h3F) == 1 && ((cfg >> 16) & 'h3F) == 1) close_ctx = ctx;
    end
    if (close_ctx == CtxLimit) $fatal(1, "%s: no context with W = C = 1", test_name);
    experiments_of(stream, close_ctx, experiments);
    foreach (experiments[e]) begin
      if (experiments[e].size() == 3 && short_rounds.size() == 0) short_rounds = experiments[e];
      if (experiments[e].size() >= 200 && long_rounds.size() == 0) long_rounds = experiments[e];
    end
    if (short_rounds.size() == 0 || long_rounds.size() == 0)
      $fatal(1, "%s: context %0d needs experiments of 3 and of at least 200 rounds", test_name, close_ctx);
    foreach (short_rounds[k])
      if (short_rounds[k].data.size() != 2)
        $fatal(1, "%s: rounds of %0d beats, the test needs one payload beat", test_name, short_rounds[k].data.size());
    $display("%s: context %0d, CFG0 %h", test_name, close_ctx, cfg);

    case (test_name)
      "abort_numbering": close_numbering(cfg, short_rounds);
      "abort_admission": close_admission(short_rounds);
      default: close_ring_full(long_rounds, short_rounds);
    endcase
    check_registers(test_name);
  endtask
