  // INGEST RING LIMITS
  localparam int unsigned RingBeats = 128;
  localparam int unsigned RingStuckCycles = 3000;  // a beat offered this long is held by a full ring
  localparam int unsigned RingRoomSlack = 400;  // cycles from a known free to tready
  localparam int unsigned RingStaged = 2;  // rounds taken beyond a full ring
  localparam int unsigned RegBadPackets = 'h044;

  function automatic bit ring_test(string name);
    return name inside {"ring_fill", "ring_mix", "ring_stop"};
  endfunction

  task automatic run_ring_test(tb_case test_case, tb_item stream[$]);
    case (test_name)
      "ring_fill": test_ring_fill(test_case, stream);
      "ring_mix": test_ring_mix(test_case, stream);
      "ring_stop": test_ring_stop(test_case, stream);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // RING MONITOR
  // Rounds held per context are counted from the ports: a round adds one when
  // its tlast is taken and it was not a bad packet, and a result takes away the
  // rounds it commits. A window frees its rounds no later than its result, so
  // the count is an upper bound on what the ring holds. While admission is held
  // and the grant has been seen nothing else can be freed, so the count is
  // exact and the limit on rounds taken beyond a full ring is checked.
  bit ring_on;
  bit ring_exact;
  int unsigned ring_bpr[MaxCtxTb];
  int ring_held[MaxCtxTb];  // rounds of the current epoch, less their results
  bit ring_known[MaxCtxTb];  // cleared by an abort until its windows are out
  bit ring_abort_open[MaxCtxTb];  // abort taken, old windows not yet counted
  int unsigned ring_old_windows[MaxCtxTb];  // results of the aborted experiment still due
  longint unsigned ring_taken[MaxCtxTb];  // clean rounds taken, over the test
  int ring_max_held[MaxCtxTb];

  int unsigned ring_pkt_beats;
  int unsigned ring_pkt_ctx;
  bit ring_pkt_discard;
  int unsigned ring_bad_count;
  int unsigned ring_res_beats;
  logic [63:0] ring_res_header;
  int unsigned ring_stuck;  // consecutive cycles with a beat offered and not taken
  int unsigned ring_room_wait;  // of those, cycles with room known in every ring
  longint unsigned ring_stuck_total;
  longint unsigned ring_room_checked;

  // Handshakes of the cycle before, processed at the falling edge once the
  // model has taken them
  bit ring_syn_take;
  bit ring_syn_offer;
  logic [63:0] ring_syn_data;
  bit ring_syn_last;
  bit ring_res_take;
  logic [63:0] ring_res_data;
  bit ring_res_last;
  int unsigned ring_aw[$];
  int unsigned ring_w[$];
  int unsigned ring_abort_mask;

  function automatic int unsigned ring_capacity(int unsigned ctx);
    return RingBeats / ring_bpr[ctx];
  endfunction

  function automatic int unsigned ring_beyond();
    int unsigned total = 0;
    for (int ctx = 0; ctx < int'(NumCtx); ctx++)
      if (ring_held[ctx] > int'(ring_capacity(ctx))) total += ring_held[ctx] - ring_capacity(ctx);
    return total;
  endfunction

  always @(posedge clk) begin
    ring_syn_take <= syn_if.tvalid && syn_if.tready;
    ring_syn_offer <= syn_if.tvalid && !syn_if.tready;
    ring_syn_data <= syn_if.tdata;
    ring_syn_last <= syn_if.tlast;
    ring_res_take <= res_if.tvalid && res_if.tready;
    ring_res_data <= res_if.tdata;
    ring_res_last <= res_if.tlast;
    if (rst_n) begin
      bit [MaxCtxTb-1:0] aborts;
      int unsigned addr;
      int unsigned data;
      aborts = '0;
      if (axil_if.awvalid && axil_if.awready) ring_aw.push_back(axil_if.awaddr);
      if (axil_if.wvalid && axil_if.wready) ring_w.push_back(axil_if.wdata);
      while (ring_aw.size() > 0 && ring_w.size() > 0) begin
        addr = ring_aw.pop_front() & 'hFFFC;
        data = ring_w.pop_front();
        if (addr >= CtxBase && addr < CtxBase + CtxStride * NumCtx && addr % CtxStride == CtxCmd
            && data[0])
          aborts[(addr - CtxBase) / CtxStride] = 1'b1;
      end
      ring_abort_mask <= aborts;
    end
  end

  always @(negedge clk) begin
    if (ring_on && !block_in_reset) begin
      ring_abort_events();
      if (ring_syn_take) ring_syn_beat();
      if (ring_res_take) ring_res_beat();
      ring_watch_stall();
    end
  end

  function automatic void ring_abort_events();
    for (int ctx = 0; ctx < int'(NumCtx); ctx++) begin
      if (!ring_abort_mask[ctx]) continue;
      // The round in reception, its header taken in this cycle included,
      // belongs to the aborted experiment and adds nothing to the held
      // rounds. One whose tlast is taken in this cycle completes ahead of the
      // abort, and its window is counted with the old ones.
      if ((ring_pkt_beats > 0 && ring_pkt_ctx == ctx)
          || (ring_syn_take && ring_pkt_beats == 0 && hdr_ctx(ring_syn_data) == ctx))
        ring_pkt_discard = 1;
      ring_held[ctx] = 0;
      ring_known[ctx] = 0;
      ring_abort_open[ctx] = 1;
      ring_old_windows[ctx] = lbvm_outstanding(ctx);
      if (ring_old_windows[ctx] == 0) ring_known[ctx] = 1;
    end
  endfunction

  function automatic void ring_syn_beat();
    int unsigned bad;
    if (ring_pkt_beats == 0) ring_pkt_ctx = hdr_ctx(ring_syn_data);

    // Payload of a third round beyond a full ring
    if (ring_exact && ring_pkt_beats > 0 && !ring_pkt_discard
        && ring_held[ring_pkt_ctx] + 1 > int'(ring_capacity(ring_pkt_ctx)) && ring_beyond() >= RingStaged)
      control.fail($sformatf(
                   "ring: payload beat of context %0d taken with %0d rounds held beyond full rings (context %0d holds %0d of %0d)",
                   ring_pkt_ctx, ring_beyond(), ring_pkt_ctx, ring_held[ring_pkt_ctx],
                   ring_capacity(ring_pkt_ctx)));
    ring_pkt_beats++;
    if (!ring_syn_last) return;

    void'(lbvm_reg_predict(RegBadPackets, bad));
    if (bad == ring_bad_count && !ring_pkt_discard && ring_pkt_ctx < NumCtx) begin
      ring_held[ring_pkt_ctx]++;
      ring_taken[ring_pkt_ctx]++;
      if (ring_held[ring_pkt_ctx] > ring_max_held[ring_pkt_ctx])
        ring_max_held[ring_pkt_ctx] = ring_held[ring_pkt_ctx];
    end
    ring_bad_count = bad;
    ring_pkt_beats = 0;
    ring_pkt_discard = 0;
  endfunction

  function automatic void ring_res_beat();
    int unsigned ctx;
    if (ring_res_beats == 0) ring_res_header = ring_res_data;
    ring_res_beats++;
    if (!ring_res_last) return;
    ring_res_beats = 0;
    ctx = ring_res_header[2:0];
    if (ctx >= NumCtx) return;
    if (ring_abort_open[ctx]) begin
      if (ring_old_windows[ctx] > 0) ring_old_windows[ctx]--;
      if (ring_old_windows[ctx] == 0) begin
        ring_abort_open[ctx] = 0;
        ring_known[ctx] = 1;
      end
      return;
    end
    ring_held[ctx] -= int'(ring_res_header[25:20]);
    if (ring_held[ctx] < 0) begin
      control.fail($sformatf("ring: context %0d results commit more rounds than were taken", ctx));
      ring_held[ctx] = 0;
    end
  endfunction

  // Every ring has room for what is taken and the offered round fits, so
  // tready must rise. The slack covers the free between a decode and its
  // result, the rounds that were held beyond the ring going in, and the
  // abort's own hold.
  function automatic void ring_watch_stall();
    bit room = 1;
    int unsigned ctx;
    if (!ring_syn_offer) begin
      ring_stuck = 0;
      ring_room_wait = 0;
      return;
    end
    ring_stuck++;
    ring_stuck_total++;
    ctx = ring_pkt_beats == 0 ? hdr_ctx(ring_syn_data) : ring_pkt_ctx;
    for (int c = 0; c < int'(NumCtx); c++)
      if (!ring_known[c] || ring_held[c] > int'(ring_capacity(c))) room = 0;
    if (ctx >= NumCtx || ring_held[ctx] + 1 > int'(ring_capacity(ctx)) || ring_pkt_discard) room = 0;
    ring_room_wait = room ? ring_room_wait + 1 : 0;
    if (room) ring_room_checked++;
    if (ring_room_wait == RingRoomSlack)
      control.fail($sformatf(
                   "ring: s_axis_syn_tready low for %0d cycles on a round of context %0d with room in every ring (held %0d %0d %0d %0d)",
                   RingRoomSlack, ctx, ring_held[0], ring_held[1], ring_held[2], ring_held[3]));
  endfunction

  function automatic void ring_start(tb_case test_case);
    void'(lbvm_reg_predict(RegBadPackets, ring_bad_count));
    for (int ctx = 0; ctx < int'(MaxCtxTb); ctx++) begin
      int unsigned cfg1;
      void'(lbvm_reg_predict(ctx_reg(ctx, CtxCfg1), cfg1));
      ring_bpr[ctx] = ((cfg1 & 'h3FF) + 63) / 64;
      if (ring_bpr[ctx] == 0) ring_bpr[ctx] = 1;
      ring_known[ctx] = 1;
    end
    ring_on = 1;
  endfunction

  task automatic ring_report();
    for (int ctx = 0; ctx < int'(NumCtx); ctx++)
      $display("ring: context %0d, %0d beats a round, %0d rounds taken, at most %0d held of %0d",
               ctx, ring_bpr[ctx], ring_taken[ctx], ring_max_held[ctx], ring_capacity(ctx));
    $display("ring: %0d cycles with a round held back, %0d of them with room known", ring_stuck_total,
             ring_room_checked);
  endtask

  // STIMULUS
  // Round packets are the case's rounds of the context, renumbered, with M
  // raised so that each round takes the given number of payload beats. The
  // graphs name only the case's detectors, so the added ones are never read
  // and carry random bits.
  task automatic ring_configure(tb_case test_case, int unsigned beats[MaxCtxTb], int width,
                                int commit);
    load_tables(test_case);
    foreach (test_case.cfg_addr[i]) begin
      int unsigned addr = test_case.cfg_addr[i];
      if (addr == RegCtrl && HasCorr) test_case.cfg_data[i] |= 1;
      for (int ctx = 0; ctx < int'(NumCtx); ctx++) begin
        if (addr == ctx_reg(ctx, CtxCfg1) && beats[ctx] > 1)
          test_case.cfg_data[i] += 64 * (beats[ctx] - 1);
        if (addr == ctx_reg(ctx, CtxCfg0)) begin
          if (width > 0) test_case.cfg_data[i] = (test_case.cfg_data[i] & ~32'h3F00) | (width << 8);
          if (commit > 0)
            test_case.cfg_data[i] = (test_case.cfg_data[i] & ~32'h3F_0000) | (commit << 16);
        end
      end
    end
    apply_config(test_case);
    ring_start(test_case);
  endtask

  function automatic void ring_sources(tb_item stream[$], int unsigned ctx, ref tb_item sources[$]);
    sources.delete();
    foreach (stream[i]) if (stream[i].is_packet() && stream[i].ctx() == ctx) sources.push_back(stream[i]);
  endfunction

  function automatic tb_item ring_round(tb_item sources[$], int unsigned ctx, int unsigned round,
                                        bit first, bit final_round);
    tb_item source = sources[round % sources.size()];
    tb_item packet = new(ItemPacket);
    logic [63:0] header = hdr_with_round(source.data[0] & ~64'h1F, round);
    header[2:0] = 3'(ctx);
    header[3] = first;
    header[4] = final_round;
    packet.add_beat(header, 1'b0);
    for (int unsigned b = 0; b < ring_bpr[ctx]; b++) begin
      logic [63:0] payload = b + 1 < source.data.size() ? source.data[b+1] : test_random.next();
      packet.add_beat(payload, b + 1 == ring_bpr[ctx]);
    end
    return packet;
  endfunction

  function automatic void ring_experiment(tb_item sources[$], int unsigned ctx, int unsigned rounds,
                                          ref tb_item packets[$]);
    packets.delete();
    for (int unsigned r = 0; r < rounds; r++)
      packets.push_back(ring_round(sources, ctx, r, r == 0, r + 1 == rounds));
  endfunction

  // Sends packets until the list ends or ring_cut is set. A packet already
  // started is finished.
  bit ring_cut;
  bit ring_sending;

  task automatic ring_send(tb_item packets[$]);
    ring_sending = 1;
    foreach (packets[i]) begin
      if (ring_cut) break;
      syn_driver.send_packet(packets[i]);
    end
    ring_sending = 0;
  endtask

  // Waits until a beat has been held back for RingStuckCycles, or the sender
  // is done. Returns 1 when held.
  task automatic ring_wait_stuck(output bit stuck);
    stuck = 0;
    while (ring_sending) begin
      @(posedge clk);
      if (ring_stuck >= RingStuckCycles) begin
        stuck = 1;
        return;
      end
    end
  endtask

  task automatic ring_hold_results();
    res_sink.always_ready = 0;
    res_sink.ready_percent = 0;
  endtask

  task automatic ring_free_results();
    res_sink.always_ready = 0;
    res_sink.ready_percent = 80;
  endtask

  // Lets one result packet out
  task automatic ring_release_one();
    longint unsigned packets = res_packets;
    longint unsigned since = control.cycle;
    res_sink.always_ready = 1;
    while (res_packets == packets) begin
      @(posedge clk);
      control.check_wait(since, "ring: result released");
    end
    res_sink.always_ready = 0;
  endtask

  // Checks the rounds taken of a context against its ring while admission
  // is held: every round that fits, at most RingStaged more and no payload
  // beat of the round after them.
  task automatic ring_check_full(string where, int unsigned ctx);
    int unsigned capacity = ring_capacity(ctx);
    $display("[%0d] %s: context %0d, %0d beats a round, %0d rounds held of %0d, %0d beats of the next taken",
             control.cycle, where, ctx, ring_bpr[ctx], ring_held[ctx], capacity,
             ring_pkt_ctx == ctx ? ring_pkt_beats : 0);
    if (ring_held[ctx] < int'(capacity))
      control.fail($sformatf("%s: tready held low with %0d rounds in a ring of %0d", where,
                             ring_held[ctx], capacity));
    if (ring_held[ctx] > int'(capacity + RingStaged))
      control.fail($sformatf("%s: %0d rounds taken into a ring of %0d", where, ring_held[ctx],
                             capacity));
    if (ring_held[ctx] >= int'(capacity + RingStaged) && ring_pkt_beats > 1)
      control.fail($sformatf("%s: %0d beats of a third round taken beyond a full ring", where,
                             ring_pkt_beats));
  endtask

  function automatic void ring_beats_plusarg(ref int unsigned beats[MaxCtxTb]);
    string text;
    int unsigned values[4];
    if (!$value$plusargs("ring_beats=%s", text)) return;
    if ($sscanf(text, "%d,%d,%d,%d", values[0], values[1], values[2], values[3]) != 4)
      $fatal(1, "+ring_beats takes four numbers");
    foreach (values[i]) beats[i] = values[i];
  endfunction

  function automatic int ring_int_plusarg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Each ring test starts from the case's tables and configuration with its
  // own beats a round, window and commit, which plusargs can change, and
  // sends without gaps or host delays.
  task automatic ring_prologue(tb_case test_case, int unsigned beats[MaxCtxTb], int width, int commit);
    ring_beats_plusarg(beats);
    host.delay_percent = 0;
    syn_driver.gap_percent = 0;
    ring_configure(test_case, beats, ring_int_plusarg("ring_width", width),
                   ring_int_plusarg("ring_commit", commit));
  endtask

  // FULL RING AND RELEASE
  // Each context in turn fills its ring while admission is held, so nothing
  // is freed. The results are then held and admission released, and results
  // are let out one at a time, each a free that makes room for the rounds
  // held back.
  task automatic test_ring_fill(tb_case test_case, tb_item stream[$]);
    int unsigned beats[MaxCtxTb] = '{1, 2, 3, 5, 1, 1, 1, 1};
    int unsigned steps = ring_int_plusarg("ring_steps", 8);
    ring_prologue(test_case, beats, 4, 3);

    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      tb_item sources[$];
      tb_item packets[$];
      bit stuck;
      longint unsigned taken_before;
      string where = $sformatf("ring_fill context %0d", ctx);
      if (!test_case.enabled(ctx)) continue;
      ring_sources(stream, ctx, sources);
      ring_experiment(sources, ctx, ring_capacity(ctx) + 12, packets);

      // Fill with admission held
      struct_update_begin();
      ring_exact = 1;
      ring_cut = 0;
      ring_sending = 1;
      fork
        ring_send(packets);
      join_none
      ring_wait_stuck(stuck);
      if (!stuck) control.fail($sformatf("%s: every round was taken while admission was held", where));
      ring_check_full(where, ctx);

      // Admission released with the results held
      ring_hold_results();
      ring_exact = 0;
      struct_update_end();
      taken_before = ring_taken[ctx];
      ring_wait_stuck(stuck);
      $display("[%0d] %s: %0d rounds more taken with the results held", control.cycle, where,
               ring_taken[ctx] - taken_before);

      // Results let out one at a time, then freely
      for (int unsigned step = 0; step < steps && ring_sending; step++) begin
        taken_before = ring_taken[ctx];
        ring_release_one();
        repeat (RingRoomSlack + 100) @(posedge clk);
        $display("[%0d] %s: result %0d out, %0d rounds taken after it", control.cycle, where,
                 step, ring_taken[ctx] - taken_before);
      end
      ring_free_results();
      wait (!ring_sending);
      wait_results(where);
    end
    ring_report();
  endtask

  // MANY CONTEXTS, SHORT WINDOWS
  // Every context sends a long experiment, interleaved at random and
  // without gaps. Windows of two rounds committing one make a free for every
  // round, and the decode is far slower than the stream, so the rings stay at
  // their limits while frees and commits of all contexts meet.
  task automatic test_ring_mix(tb_case test_case, tb_item stream[$]);
    int unsigned beats[MaxCtxTb] = '{1, 2, 1, 3, 1, 1, 1, 1};
    tb_item queues[MaxCtxTb][$];
    tb_item mixed[$];
    int unsigned contexts[$];
    int unsigned extra = ring_int_plusarg("ring_extra", 24);
    res_sink.stall_percent = 5;
    res_sink.stall_max = 3000;
    ring_prologue(test_case, beats, 2, 1);

    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      tb_item sources[$];
      tb_item packets[$];
      if (!test_case.enabled(ctx)) continue;
      ring_sources(stream, ctx, sources);
      ring_experiment(sources, ctx, ring_capacity(ctx) + extra, packets);
      queues[ctx] = packets;
      contexts.push_back(ctx);
    end
    if (contexts.size() < 2) $fatal(1, "ring_mix: the case enables fewer than two contexts");
    forever begin
      int unsigned left[$];
      foreach (contexts[k]) if (queues[contexts[k]].size() > 0) left.push_back(contexts[k]);
      if (left.size() == 0) break;
      mixed.push_back(queues[left[test_random.range(0, left.size() - 1)]].pop_front());
    end

    ring_send(mixed);
    wait_results("ring_mix");
    ring_report();
    if (ring_room_checked == 0) control.fail("ring_mix: no round was held back with room known");
    foreach (contexts[k])
      if (ring_max_held[contexts[k]] < int'(ring_capacity(contexts[k])))
        $display("ring_mix: context %0d never held a full ring's worth of rounds", contexts[k]);
  endtask

  // ABORT AND TRUNCATION AT A FULL RING
  // With admission held, a context fills its ring and then loses its
  // experiment to an abort or a bad packet, with the ring full or one round
  // short of it. A new experiment follows while admission is still held: after
  // an abort the ring may already be empty, after a truncation its rounds all
  // sit in windows still to be decoded. Admission is then released. The
  // seed turns the four kinds over the contexts.
  typedef enum {
    StopAbortFull,
    StopTruncateFull,
    StopTruncateNear,
    StopAbortNear
  } ring_stop_e;

  task automatic test_ring_stop(tb_case test_case, tb_item stream[$]);
    int unsigned beats[MaxCtxTb] = '{3, 1, 2, 5, 1, 1, 1, 1};
    ring_stop_e kinds[4] = '{StopAbortFull, StopTruncateFull, StopTruncateNear, StopAbortNear};
    int unsigned passes = ring_int_plusarg("ring_passes", 1);
    ring_prologue(test_case, beats, 4, 3);

    for (int unsigned pass = 0; pass < passes; pass++) begin
      for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
        tb_item sources[$];
        tb_item packets[$];
        tb_item next[$];
        ring_stop_e kind = kinds[(ctx + pass + seed) % 4];
        int unsigned capacity = ring_capacity(ctx);
        int unsigned good;
        bit stuck;
        longint unsigned taken_before;
        string where = $sformatf("ring_stop pass %0d context %0d %s", pass, ctx, kind.name());
        if (!test_case.enabled(ctx)) continue;
        ring_sources(stream, ctx, sources);
        case (kind)
          StopAbortFull: good = capacity + 12;
          StopTruncateFull: good = capacity;
          default: good = capacity - 1;
        endcase
        ring_experiment(sources, ctx, good + 4, packets);
        while (packets.size() > good) void'(packets.pop_back());

        // The bad packet follows the rounds that fill the ring: tlast early
        // when it is full, out of sequence when one round short.
        if (kind == StopTruncateFull) begin
          tb_item bad = ring_round(sources, ctx, capacity, 0, 0);
          void'(bad.data.pop_back());
          void'(bad.last.pop_back());
          bad.last[bad.last.size()-1] = 1'b1;
          packets.push_back(bad);
        end
        if (kind == StopTruncateNear) packets.push_back(ring_round(sources, ctx, good + 2, 0, 0));
        ring_experiment(sources, ctx, capacity + 8, next);

        struct_update_begin();
        ring_exact = 1;
        ring_cut = 0;
        ring_sending = 1;
        fork
          ring_send(packets);
        join_none
        ring_wait_stuck(stuck);
        case (kind)
          StopAbortFull: begin
            if (!stuck) control.fail($sformatf("%s: the ring took every round", where));
            ring_check_full(where, ctx);
          end
          StopAbortNear: if (stuck) control.fail($sformatf("%s: a round that fits was held back", where));
          default:
          if (stuck) $display("[%0d] %s: the bad packet is held back by the full ring", control.cycle, where);
        endcase
        repeat (200) @(posedge clk);

        // The round held back is finished after the abort and dropped. The
        // time the abort takes to free the ring is not fixed, so a stream
        // still held after RingStuckCycles only goes to the log.
        if (kind inside {StopAbortFull, StopAbortNear}) begin
          ring_cut = 1;
          host.write(ctx_reg(ctx, CtxCmd), 1);
          for (int unsigned n = 0; n < RingStuckCycles && ring_sending; n++) @(posedge clk);
          if (ring_sending)
            $display("[%0d] %s: the stream is still held after the abort", control.cycle, where);
        end

        // The next experiment while admission is still held
        if (!ring_sending) begin
          taken_before = ring_taken[ctx];
          ring_cut = 0;
          ring_sending = 1;
          fork
            ring_send(next);
          join_none
          ring_wait_stuck(stuck);
          $display("[%0d] %s: %0d rounds of the next experiment taken while admission is held",
                   control.cycle, where, ring_taken[ctx] - taken_before);
          if (!stuck) control.fail($sformatf("%s: the next experiment was taken whole", where));
          if (kind inside {StopTruncateFull, StopTruncateNear}
              && ring_taken[ctx] - taken_before > RingStaged + (capacity - good))
            control.fail($sformatf("%s: %0d rounds taken into a ring whose rounds all wait for decode",
                                   where, ring_taken[ctx] - taken_before));
        end else begin
          ring_exact = 0;
          struct_update_end();
          wait (!ring_sending);
          ring_sending = 1;
          fork
            ring_send(next);
          join_none
        end

        ring_exact = 0;
        struct_update_end();
        wait (!ring_sending);
        wait_results(where);
      end
    end
    ring_report();
  endtask
