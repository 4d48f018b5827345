  // ABORT AGAINST WINDOWS HELD BEFORE THE QUEUE
  // A filler context forms every window of an experiment first, so the
  // scheduler's queue is full and later windows wait to enter it. The
  // aborted context then forms windows behind them, and the round that forms
  // its last one takes its tlast at a planned offset from the CMD.abort
  // write. A tlast taken at the edge of the write goes ahead of it, so that
  // round forms its window and the window is counted with those the abort
  // meets. With admission held by the structural update no window of the
  // aborted context can have been offered, so every one of them must come
  // back aborted. With only the results held the engine runs until the
  // commit stops, and the model takes a normal or an aborted result. In the
  // two-context test a second context is aborted right after the first, or
  // right before it. The filler's windows must come back normal, and every
  // aborted context then decodes a whole experiment.
  //
  // The specification gives no depth for the scheduler's queue, so a window
  // held before it cannot be told from one in it. A placement counts as
  // reaching held windows when, with admission held, settled SEQ reads show
  // windows of other contexts formed ahead of the aborted context's, and
  // aborted results carry the numbers of the aborted context's windows that
  // the read before the abort showed formed. That fills any queue of no more
  // windows than were formed ahead.
  localparam int unsigned HeldWindows = 4;  // windows of the aborted context
  localparam int unsigned HeldSecondWindows = 3;
  localparam int HeldOffsets[12] = '{-3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 8, 12};
  localparam int unsigned HeldSettle = 256;  // cycles between SEQ reads that must agree
  // A write, its response two edges later and the next write: the register
  // block takes no write while a response is pending.
  localparam int unsigned HeldPairEdgesMax = 3;

  function automatic bit abort_held_test(string name);
    return name inside {"abort_held", "abort_held_two", "abort_drop"};
  endfunction

  // MONITOR
  // Edge counts of the last header and tlast taken per context and of the
  // last CMD.abort write taken per context, both from this block's own count
  longint unsigned held_edge;
  longint unsigned held_header_edge[MaxCtxTb];
  longint unsigned held_tlast_edge[MaxCtxTb];
  longint unsigned held_abort_edge[MaxCtxTb];
  int unsigned held_results[MaxCtxTb];
  int unsigned held_aborted[MaxCtxTb];
  int unsigned held_aborted_seq[MaxCtxTb][$];  // win_seq of each aborted result
  int unsigned held_b_count;
  int unsigned held_pair_edges;  // the second write of a pair waited on awready and wready
  int unsigned held_aw[$];
  int unsigned held_w[$];
  bit held_in_packet;
  int unsigned held_pkt_ctx;
  int unsigned held_res_beat;

  always @(posedge clk) begin
    held_edge++;
    if (!rst_n) begin
      held_aw.delete();
      held_w.delete();
      held_in_packet = 0;
      held_res_beat  = 0;
    end else begin
      if (syn_if.tvalid && syn_if.tready) begin
        if (!held_in_packet) begin
          held_pkt_ctx = hdr_ctx(syn_if.tdata) % MaxCtxTb;
          held_header_edge[held_pkt_ctx] = held_edge;
        end
        if (syn_if.tlast) held_tlast_edge[held_pkt_ctx] = held_edge;
        held_in_packet = !syn_if.tlast;
      end

      if (axil_if.awvalid && axil_if.awready) held_aw.push_back(axil_if.awaddr);
      if (axil_if.wvalid && axil_if.wready) held_w.push_back(axil_if.wdata);
      while (held_aw.size() > 0 && held_w.size() > 0) begin
        int unsigned addr;
        int unsigned data;
        addr = held_aw.pop_front() & 'hFFFC;
        data = held_w.pop_front();
        if (addr >= CtxBase && addr < CtxBase + CtxStride * NumCtx && addr % CtxStride == CtxCmd && data[0])
          held_abort_edge[(addr - CtxBase) / CtxStride] = held_edge;
      end
      if (axil_if.bvalid && axil_if.bready) held_b_count++;

      if (res_if.tvalid && res_if.tready) begin
        if (held_res_beat == 0) begin
          held_results[res_if.tdata[2:0]]++;
          held_aborted[res_if.tdata[2:0]] += int'(res_if.tdata[5]);
          if (res_if.tdata[5]) held_aborted_seq[res_if.tdata[2:0]].push_back(int'(res_if.tdata[63:48]));
        end
        held_res_beat = res_if.tlast ? 0 : held_res_beat + 1;
      end
    end
  end

  // TIMED ACCESSES
  // Two CMD.abort writes offered back to back, the second from the cycle
  // after the first is taken and held until taken, with bready held high.
  // The register block takes no write while a response is pending, so the
  // second is taken a few edges after the first, not in the adjacent cycle.
  task automatic held_abort_pair(int unsigned first_ctx, int unsigned second_ctx);
    int unsigned responses = held_b_count + 2;
    longint unsigned since = control.cycle;

    axil_if.bready <= 1'b1;
    held_pair_edges = 0;
    for (int k = 0; k < 2; k++) begin
      int unsigned ctx = k == 0 ? first_ctx : second_ctx;
      bit aw_done = 0;
      bit w_done = 0;
      axil_if.awaddr  <= 16'(ctx_reg(ctx, CtxCmd));
      axil_if.wdata   <= 32'd1;
      axil_if.wstrb   <= 4'hF;
      axil_if.awvalid <= 1'b1;
      axil_if.wvalid  <= 1'b1;
      while (!(aw_done && w_done)) begin
        @(posedge clk);
        control.check_wait(since, "abort pair awready and wready");
        if (k == 1) held_pair_edges++;
        if (axil_if.awvalid && axil_if.awready) aw_done = 1;
        if (axil_if.wvalid && axil_if.wready) w_done = 1;
        axil_if.awvalid <= !aw_done;
        axil_if.wvalid  <= !w_done;
      end
    end
    while (held_b_count < responses) begin
      @(posedge clk);
      control.check_wait(since, "abort pair bvalid");
    end
    axil_if.bready <= 1'b0;
  endtask

  // The header of the forming round goes first, then its tlast beat and the
  // abort are offered so that the abort is taken about offset edges after
  // the tlast (before it when negative).
  task automatic held_timed_abort(tb_item round, int offset, int unsigned ctx, int second);
    int unsigned tlast_wait = offset < 0 ? -offset : 0;
    int unsigned write_wait = offset > 0 ? offset : 0;
    tb_item tail = new(ItemPacket);

    if (round.data.size() != 2) $fatal(1, "%s: rounds of %0d beats, the test needs one payload beat", test_name,
                                       round.data.size());
    tail.add_beat(round.data[1], 1'b1);
    syn_driver.send_beat(round.data[0], 1'b0);
    fork
      begin
        repeat (tlast_wait) @(posedge clk);
        syn_driver.send_beat(tail.data[0], 1'b1);
      end
      begin
        repeat (write_wait) @(posedge clk);
        if (second < 0) host.write(ctx_reg(ctx, CtxCmd), 1);
        else if (offset % 2 == 0) held_abort_pair(ctx, second);
        else held_abort_pair(second, ctx);
      end
    join

    // The monitor runs on the same edge as the drivers and may not yet have
    // counted the last transfer, so its edges are read one edge later.
    @(posedge clk);
  endtask

  // SEQ read until two reads HeldSettle cycles apart agree, so a window still
  // on its way through the ingest is counted with the others.
  task automatic held_settled_seq(int unsigned ctx, output int unsigned seq);
    int unsigned previous;
    longint unsigned since = control.cycle;

    host.read(ctx_reg(ctx, CtxSeq), seq);
    do begin
      previous = seq;
      repeat (HeldSettle) @(posedge clk);
      if (control.stop) return;
      host.read(ctx_reg(ctx, CtxSeq), seq);
      if (control.cycle - since > stall_cycles) begin
        control.fail($sformatf("%s: SEQ of context %0d still changing after %0d cycles", test_name, ctx,
                               stall_cycles));
        return;
      end
    end while (seq != previous);
  endtask

  // ABORT AGAINST A DROPPED PACKET
  // Context 0 opens an experiment with two rounds and is aborted, and the
  // host goes on with the experiment's later rounds. Each is a header without
  // first_round on a closed context, so it is dropped to its tlast. The
  // header of the second such round is offered with a second CMD.abort of
  // the context, the write DropOffsets[p] cycles after the header (before it
  // when negative), and the monitor gives the edges at which both were taken.
  // The +abort_hold port check requires tready low in the three cycles after
  // every write, and at least DropSameEdge placements must take the write at
  // the header's edge. The whole experiment then decodes.
  localparam int DropOffsets[10] = '{0, 0, 1, 0, -1, 0, 2, 0, -2, 0};
  localparam int unsigned DropSameEdge = 4;

  task automatic test_abort_drop(tb_case test_case, tb_item stream[$]);
    int unsigned ctx = 0;
    packet_list_t experiments[$];
    packet_list_t rounds;
    int unsigned same_edge = 0;

    if (!abort_hold_check) $fatal(1, "abort_drop: the test needs +abort_hold");
    syn_driver.gap_percent = 0;
    host.delay_percent = 0;
    load_tables(test_case);
    apply_config(test_case);
    experiments_of(stream, ctx, experiments);
    if (experiments.size() == 0 || experiments[0].size() < 4 || experiments[0][2].data.size() != 2)
      $fatal(1, "abort_drop: context %0d needs an experiment of four rounds of one payload beat", ctx);
    rounds = experiments[0];

    foreach (DropOffsets[p]) begin
      int offset = DropOffsets[p];
      packet_list_t head = {rounds[0], rounds[1]};
      packet_list_t dropped = {rounds[2]};
      longint signed measured;

      run_stream(head);
      host.write(ctx_reg(ctx, CtxCmd), 1);
      run_stream(dropped);

      fork
        begin
          repeat (offset < 0 ? -offset : 0) @(posedge clk);
          syn_driver.send_beat(rounds[3].data[0], 1'b0);
          syn_driver.send_beat(rounds[3].data[1], 1'b1);
        end
        begin
          repeat (offset > 0 ? offset : 0) @(posedge clk);
          host.write(ctx_reg(ctx, CtxCmd), 1);
        end
      join
      @(posedge clk);
      measured = longint'(held_abort_edge[ctx]) - longint'(held_header_edge[ctx]);
      if (measured == 0) same_edge++;
      $display("[%0d] abort_drop placement %0d: offset %0d, header at edge %0d, abort at edge %0d, tlast at edge %0d",
               control.cycle, p, offset, held_header_edge[ctx], held_abort_edge[ctx], held_tlast_edge[ctx]);
      repeat (8) @(posedge clk);
      if (control.stop) break;
    end
    wait_results("abort_drop");
    check_registers("after the dropped packets");
    run_stream(rounds);
    wait_results("abort_drop: the whole experiment");
    check_registers("abort_drop end");
    $display("abort_drop: %0d placements, %0d with the abort at the header's edge", $size(DropOffsets), same_edge);
    if (same_edge < DropSameEdge)
      control.fail($sformatf("abort_drop: %0d placements took the abort at a dropped header's edge, %0d needed",
                             same_edge, DropSameEdge));
  endtask

  // RUN
  task automatic run_abort_held_test(tb_case test_case, tb_item stream[$]);
    if (test_name == "abort_drop") test_abort_drop(test_case, stream);
    else test_abort_held(test_case, stream);
  endtask

  task automatic test_abort_held(tb_case test_case, tb_item stream[$]);
    bit two = test_name == "abort_held_two";
    packet_list_t experiments[$];
    int unsigned contexts[$];
    packet_list_t first_experiment[MaxCtxTb];
    int unsigned width;
    int unsigned commit;
    int unsigned placements = 0;
    int unsigned strict = 0;
    int unsigned held_seen = 0;
    int unsigned ahead_least = 0;
    int unsigned formed_seen = 0;
    int unsigned back_to_back = 0;
    int unsigned same_edge = 0;
    int unsigned normal_total = 0;

    syn_driver.gap_percent = 0;
    host.delay_percent = 0;
    load_tables(test_case);
    apply_config(test_case);

    // Contexts with the same window shape and an experiment long enough
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      int unsigned cfg = case_cfg(test_case, ctx_reg(ctx, CtxCfg0));
      if (!cfg[0]) continue;
      if (contexts.size() == 0) begin
        width  = (cfg >> 8) & 'h3F;
        commit = (cfg >> 16) & 'h3F;
      end else if (((cfg >> 8) & 'h3F) != width || ((cfg >> 16) & 'h3F) != commit) continue;
      experiments_of(stream, ctx, experiments);
      if (experiments.size() == 0) continue;
      if (experiments[0].size() < (HeldWindows - 1) * commit + width + 1) continue;
      first_experiment[ctx] = experiments[0];
      contexts.push_back(ctx);
    end
    if (contexts.size() < (two ? 3 : 2))
      $fatal(1, "%s: %0d contexts of one window shape with %0d windows, %0d needed", test_name, contexts.size(),
             HeldWindows, two ? 3 : 2);
    $display("%s: W %0d, C %0d, contexts %p", test_name, width, commit, contexts);

    for (int mode = 0; mode < 2; mode++) begin
      foreach (HeldOffsets[o]) begin
        int offset = HeldOffsets[o];
        int unsigned rotate = placements % contexts.size();
        int unsigned filler = contexts[rotate];
        int unsigned target = contexts[(rotate + 1) % contexts.size()];
        int second = two ? int'(contexts[(rotate + 2) % contexts.size()]) : -1;
        bit admission = mode == 0;
        string where = $sformatf("%s placement %0d", test_name, placements);
        packet_list_t filler_rounds = first_experiment[filler];
        packet_list_t target_rounds;
        packet_list_t second_rounds;
        int unsigned forming = (HeldWindows - 1) * commit + width - 1;
        int unsigned results_before[MaxCtxTb];
        int unsigned aborted_before[MaxCtxTb];
        int unsigned due[MaxCtxTb];
        int unsigned seq_start[MaxCtxTb];
        int unsigned seq_ahead;
        int unsigned seq_read;
        int unsigned aborted_seq_before;
        int unsigned formed_before;
        int unsigned ahead = 0;
        int unsigned reached = 0;
        longint signed measured;
        longint unsigned header_edge;
        longint signed measured_second = 0;
        int unsigned expect_aborted = 0;
        int unsigned got_aborted = 0;

        foreach (held_results[c]) begin
          results_before[c] = held_results[c];
          aborted_before[c] = held_aborted[c];
        end
        aborted_seq_before = held_aborted_seq[target].size();
        for (int unsigned k = 0; k < forming; k++) target_rounds.push_back(first_experiment[target][k]);
        if (second >= 0)
          for (int unsigned k = 0; k < (HeldSecondWindows - 1) * commit + width + 1; k++)
            second_rounds.push_back(first_experiment[second][k]);

        // Queue filled
        res_sink.always_ready = 0;
        res_sink.ready_percent = 0;
        if (admission) struct_update_begin();
        held_settled_seq(filler, seq_start[filler]);
        if (second >= 0) held_settled_seq(second, seq_start[second]);
        held_settled_seq(target, seq_start[target]);
        run_stream(filler_rounds);
        if (second >= 0) run_stream(second_rounds);
        run_stream(target_rounds);
        held_settled_seq(target, seq_read);
        formed_before = (seq_read - seq_start[target]) & 'hFFFF;
        held_settled_seq(filler, seq_ahead);
        ahead += (seq_ahead - seq_start[filler]) & 'hFFFF;
        if (second >= 0) begin
          held_settled_seq(second, seq_ahead);
          ahead += (seq_ahead - seq_start[second]) & 'hFFFF;
        end
        formed_seen += lbvm_outstanding(target);

        // Abort met by the forming round
        held_timed_abort(first_experiment[target][forming], offset, target, second);
        header_edge = held_header_edge[target];
        measured = longint'(held_abort_edge[target]) - longint'(held_tlast_edge[target]);
        if (second >= 0) begin
          measured_second = longint'(held_abort_edge[second]) - longint'(held_abort_edge[target]);
          if ((measured_second == longint'(held_pair_edges) || -measured_second == longint'(held_pair_edges)) &&
              held_pair_edges <= HeldPairEdgesMax)
            back_to_back++;
          else
            control.fail($sformatf("%s: the aborts of contexts %0d and %0d were taken %0d edges apart, the second offered for %0d",
                                   where, target, second, measured_second, held_pair_edges));
        end
        if (admission && measured == 0) same_edge++;
        for (int unsigned c = 0; c < MaxCtxTb; c++) due[c] = c < NumCtx ? lbvm_outstanding(c) : 0;
        $display("[%0d] %s: %s, offset %0d, header at edge %0d, tlast at edge %0d, abort at edge %0d, abort %0d edges after the tlast%s, %0d formed before the abort behind %0d, windows %0d of context %0d%s",
                 control.cycle, where, admission ? "admission held" : "results held", offset, header_edge,
                 held_tlast_edge[target], held_abort_edge[target], measured,
                 second >= 0 ? $sformatf(", context %0d %0d edges after", second, measured_second) : "",
                 formed_before, ahead, due[target], target,
                 second >= 0 ? $sformatf(" and %0d of context %0d", due[second], second) : "");

        // Windows that no decode can have reached
        if (admission) begin
          int unsigned aborted_contexts[$] = {target};
          if (second >= 0) aborted_contexts.push_back(second);
          foreach (aborted_contexts[a]) begin
            int unsigned ctx = aborted_contexts[a];
            int seq_next = lbvm_ctx_seq(ctx);
            for (int k = 0; k < int'(due[ctx]); k++)
              if (lbvm_abort_unread(ctx, seq_next - int'(due[ctx]) + k) == 0)
                control.fail($sformatf("%s: the model holds no window %0d of context %0d", where,
                                       seq_next - int'(due[ctx]) + k, ctx));
            expect_aborted += due[ctx];
          end
          strict++;
        end

        // Results let out
        repeat (test_random.range(0, 200)) @(posedge clk);
        if (admission) struct_update_end();
        res_sink.ready_percent = 80;
        wait_results(where);
        for (int unsigned c = 0; c < NumCtx; c++) got_aborted += held_aborted[c] - aborted_before[c];

        if (held_results[filler] - results_before[filler] != due[filler])
          control.fail($sformatf("%s: filler context %0d gave %0d results, %0d windows were formed", where, filler,
                                 held_results[filler] - results_before[filler], due[filler]));
        if (held_aborted[filler] != aborted_before[filler])
          control.fail($sformatf("%s: a window of filler context %0d came back aborted", where, filler));
        if (admission && got_aborted != expect_aborted)
          control.fail($sformatf("%s: %0d aborted results, %0d windows waited with admission held", where,
                                 got_aborted, expect_aborted));
        normal_total += held_results[filler] - results_before[filler];

        // Formed windows reached behind the others
        for (int unsigned k = aborted_seq_before; k < held_aborted_seq[target].size(); k++)
          if (((held_aborted_seq[target][k] - seq_start[target]) & 'hFFFF) < formed_before) reached++;
        if (admission && ahead > 0 && formed_before > 0 && reached == formed_before) begin
          if (held_seen == 0 || ahead < ahead_least) ahead_least = ahead;
          held_seen++;
        end
        $display("[%0d] %s: %0d aborted, %0d of them formed before the abort", control.cycle, where, got_aborted,
                 reached);

        // Aborted contexts decode a whole experiment again
        begin
          int unsigned aborted_mark = 0;
          for (int unsigned c = 0; c < NumCtx; c++) aborted_mark += held_aborted[c];
          run_stream(first_experiment[target]);
          if (second >= 0) run_stream(first_experiment[second]);
          wait_results($sformatf("%s replay", where));
          for (int unsigned c = 0; c < NumCtx; c++) aborted_mark -= held_aborted[c];
          if (aborted_mark != 0) control.fail($sformatf("%s replay: a window came back aborted", where));
        end
        check_registers(where);
        placements++;
        if (control.stop) break;
      end
    end

    $display("%s: %0d placements, %0d with admission held, %0d with formed windows aborted behind at least %0d others, %0d windows formed ahead of the forming round, %0d filler results%s",
             test_name, placements, strict, held_seen, ahead_least, formed_seen, normal_total,
             two ? $sformatf(", %0d abort pairs back to back", back_to_back) : "");
    if (held_seen == 0)
      control.fail($sformatf("%s: no placement with admission held aborted a formed window behind those of other contexts",
                             test_name));
    if (same_edge == 0)
      control.fail($sformatf("%s: no placement with admission held took the tlast at the abort's edge", test_name));
    if (two && back_to_back != placements)
      control.fail($sformatf("%s: %0d of %0d abort pairs were taken back to back", test_name, back_to_back, placements));
  endtask
