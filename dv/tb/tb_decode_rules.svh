  // CASE EDITS FROM PLUSARGS
  // +table_word<n>=<table>,<entry>,<word>,<data> replaces one word of the
  // case's table list before it is loaded, and +reg<n>=<addr>,<data> writes a
  // register after the case's configuration (all hex, n = 0 to 7). The model
  // sees both through the ports, so it predicts every window on the edited
  // tables and registers. +stream_junk sets random bits in the reserved
  // header fields and in the payload bits at or above M of every round.
  localparam int unsigned EditLimit = 8;

  function automatic void decode_rules_edit_case(tb_case test_case);
    for (int n = 0; n < EditLimit; n++) begin
      string text;
      int unsigned table_id;
      int unsigned entry;
      int unsigned word;
      int unsigned data;
      bit found = 0;
      if (!$value$plusargs($sformatf("table_word%0d=%%s", n), text)) continue;
      if ($sscanf(text, "%h,%h,%h,%h", table_id, entry, word, data) != 4) begin
        control.fail($sformatf("+table_word%0d=%s: table,entry,word,data", n, text));
        continue;
      end
      foreach (test_case.tbl_id[i]) begin
        if (test_case.tbl_id[i] == table_id && test_case.tbl_entry[i] == entry &&
            test_case.tbl_word[i] == word) begin
          $display("table %0d entry %0d word %0d: %h replaced by %h", table_id, entry, word,
                   test_case.tbl_data[i], data);
          test_case.tbl_data[i] = data;
          found = 1;
        end
      end
      if (!found)
        control.fail($sformatf("+table_word%0d: the case writes no word %0d of table %0d entry %0d",
                               n, word, table_id, entry));
    end
    if ($test$plusargs("stream_junk")) stream_junk(test_case);
  endfunction

  function automatic void stream_junk(tb_case test_case);
    int unsigned detectors[CtxLimit];
    int unsigned packets = 0;
    foreach (test_case.cfg_addr[i])
    for (int unsigned ctx = 0; ctx < CtxLimit; ctx++)
    if (test_case.cfg_addr[i] == ctx_reg(ctx, CtxCfg1)) detectors[ctx] = test_case.cfg_data[i] & 'h3FF;
    foreach (test_case.stream[i]) begin
      tb_item packet = test_case.stream[i];
      int unsigned ctx;
      int unsigned beats;
      if (!packet.is_packet()) continue;
      ctx = int'(packet.data[0][2:0]);
      packet.data[0][7:5] = 3'(test_random.next());
      packet.data[0][63:32] = 32'(test_random.next()) | 32'h1;
      beats = (detectors[ctx] + 63) / 64;
      if (ctx < CtxLimit && detectors[ctx] % 64 != 0 && packet.data.size() == beats + 1) begin
        logic [63:0] mask = '1;
        mask = mask << (detectors[ctx] % 64);
        packet.data[beats] |= mask & {32'(test_random.next()), 32'(test_random.next())};
      end
      packets++;
    end
    $display("reserved header bits and payload bits above M set in %0d packets", packets);
  endfunction

  task automatic decode_rules_writes();
    for (int n = 0; n < EditLimit; n++) begin
      string text;
      int unsigned addr;
      int unsigned data;
      if (!$value$plusargs($sformatf("reg%0d=%%s", n), text)) continue;
      if ($sscanf(text, "%h,%h", addr, data) != 2) begin
        control.fail($sformatf("+reg%0d=%s: addr,data", n, text));
        continue;
      end
      host.write(addr, data);
    end
  endtask

  // RESULT HEADERS
  int unsigned decode_rules_headers_seen;

  // +min_legs=<n>, +min_graph_errors=<n> and +min_undecoded=<n> ask for a
  // result of that many legs and that many results with graph_error, all or
  // not decoded, so a test cannot pass without reaching what it is for.
  // +min_iterations=<n> asks for a result of that many iterations in the
  // model, which the header shows only modulo 256. +same_results=<n> asks
  // that results n to 2n-1 repeat converged, the flips and the correction
  // beats of results 0 to n-1, for a stream that sends the same windows twice.
  task automatic decode_rules_end();
    int unsigned min_legs = 0;
    int unsigned min_graph_errors = 0;
    int unsigned min_undecoded = 0;
    int unsigned min_iterations;
    int unsigned legs_seen = 0;
    int unsigned undecoded = 0;
    int unsigned graph_errors = 0;
    void'($value$plusargs("min_legs=%d", min_legs));
    void'($value$plusargs("min_graph_errors=%d", min_graph_errors));
    void'($value$plusargs("min_undecoded=%d", min_undecoded));
    if ($value$plusargs("min_iterations=%d", min_iterations)) begin
      $display("decode rules: most iterations of one result %0d (model)", lbvm_most_iterations());
      if (lbvm_most_iterations() < int'(min_iterations))
        control.fail($sformatf("no result ran %0d iterations (most %0d)", min_iterations,
                               lbvm_most_iterations()));
    end
    foreach (relay_headers[i]) begin
      logic [63:0] header = relay_headers[i];
      if (header[5]) continue;
      if (int'(header[18:16]) > int'(legs_seen)) legs_seen = int'(header[18:16]);
      if (header[6]) begin
        graph_errors++;
        if (header[15:8] == 0 && header[18:16] == 0) undecoded++;
      end
    end
    $display("decode rules: most legs %0d, %0d graph errors, %0d of them undecoded", legs_seen,
             graph_errors, undecoded);
    if (min_legs != 0 && legs_seen < min_legs)
      control.fail($sformatf("no result ran %0d legs (most %0d)", min_legs, legs_seen));
    if (graph_errors < min_graph_errors)
      control.fail($sformatf("%0d results with graph_error, %0d wanted", graph_errors,
                             min_graph_errors));
    if (undecoded < min_undecoded)
      control.fail($sformatf("%0d results not decoded with graph_error, %0d wanted", undecoded,
                             min_undecoded));
    same_results_check();
  endtask

  task automatic same_results_check();
    int unsigned count;
    int unsigned differ = 0;
    if (!$value$plusargs("same_results=%d", count)) return;
    if (relay_headers.size() < 2 * count) begin
      control.fail($sformatf("same results: %0d results, %0d wanted", relay_headers.size(), 2 * count));
      return;
    end
    for (int unsigned i = 0; i < count; i++) begin
      logic [63:0] first = relay_headers[i];
      logic [63:0] again = relay_headers[count+i];
      if (first[3] != again[3] || result_bodies[i] != result_bodies[count+i]) begin
        differ++;
        control.fail($sformatf(
                     "same results: result %0d (header %h, beats%s) and result %0d (header %h, beats%s) differ",
                     i + 1, first, result_bodies[i], count + i + 1, again, result_bodies[count+i]));
      end
    end
    $display("same results: %0d of %0d pairs differ", differ, count);
  endtask

  // PHASE COUNT CHANGED UNDER A DECODING WINDOW
  // Context 0's first experiment is sent, and inside the decode of the window
  // after result relay_target the host clears CFG0.enable and writes CFG0
  // with the other phase count (or +new_phases=<n>), and with +new_limit=<n>
  // also CFG1 with that iteration limit. That window must finish normally
  // with every leg on the count and limit it started with, which the model
  // predicts. The context is then enabled again with the new values for the
  // rest of the stream.
  function automatic bit decode_rules_test(string name);
    return name == "phase_change";
  endfunction

  task automatic run_decode_rules_test(tb_case test_case, ref tb_item stream[$]);
    tb_item first[$];
    tb_item second[$];
    longint unsigned base;
    int unsigned start_value;
    int unsigned value;
    int unsigned cfg0;
    int unsigned changed;
    int unsigned header_index;
    int unsigned min_legs = 3;
    int unsigned new_phases;
    int unsigned new_limit;
    int unsigned cfg1;

    void'($value$plusargs("relay_target=%d", relay_target));
    void'($value$plusargs("relay_steps=%d", relay_steps));
    void'($value$plusargs("relay_extra=%d", relay_extra));
    void'($value$plusargs("min_legs=%d", min_legs));
    relay_split(stream, first, second);

    // Inside the target window's decode
    base = res_packets;
    stream_running = 1;
    fork
      run_stream(first);
    join_none
    while (res_packets < base + relay_target && control.errors == 0) @(posedge clk);
    host.read(RegRecordsTb, start_value);
    value = start_value;
    while (value - start_value < relay_steps && control.errors == 0) host.read(RegRecordsTb, value);
    repeat (test_random.range(0, relay_extra)) @(posedge clk);
    if (res_packets != base + relay_target) begin
      control.fail($sformatf("phase_change: the target window's result came before the writes"));
      return;
    end

    // Enable cleared, then the other phase count
    void'(lbvm_reg_predict(ctx_reg(0, CtxCfg0), cfg0));
    new_phases = cfg0[25:24] == 2 ? 3 : 2;
    void'($value$plusargs("new_phases=%d", new_phases));
    changed = (cfg0 & ~32'h0300_0001) | ((new_phases & 3) << 24);
    header_index = relay_headers.size();
    host.write(ctx_reg(0, CtxCfg0), cfg0 & ~32'd1);
    host.write(ctx_reg(0, CtxCfg0), changed);
    $display("[%0d] CFG0 of context 0 from %h to %h with RECORDS grown by %0d, %0d results outstanding",
             control.cycle, cfg0, changed, value - start_value, lbvm_outstanding(-1));

    // Iteration limit rewritten too
    if ($value$plusargs("new_limit=%d", new_limit)) begin
      void'(lbvm_reg_predict(ctx_reg(0, CtxCfg1), cfg1));
      host.write(ctx_reg(0, CtxCfg1), (cfg1 & ~32'h00FF_0000) | ((new_limit & 'hFF) << 16));
      $display("[%0d] iteration limit of context 0 from %0d to %0d", control.cycle, cfg1[23:16],
               new_limit);
    end
    wait (!stream_running);
    wait_results("phase change");

    // The window in decode kept its result and ran later legs
    begin
      bit found = 0;
      for (int i = int'(header_index); i < relay_headers.size(); i++) begin
        logic [63:0] header = relay_headers[i];
        if (header[2:0] != 0) continue;
        found = 1;
        if (header[5]) control.fail($sformatf("phase_change: the window in decode came back aborted"));
        else if (int'(header[18:16]) < int'(min_legs))
          control.fail($sformatf("phase_change: the window in decode ran %0d legs, %0d wanted",
                                 header[18:16], min_legs));
        else
          $display("window %0d ran %0d legs and %0d iterations across the writes", header[63:48],
                   header[18:16], header[15:8]);
        break;
      end
      if (!found) control.fail("phase_change: no result of context 0 after the writes");
    end

    // The new count for every later window
    host.write(ctx_reg(0, CtxCfg0), changed | 1);
    stream = second;
  endtask
