  // ABORT IN A CARRY WAIT
  // Results are held, so the commit stops at window 0's result header after
  // sending window 0's carry. Window 1 decodes, its carry is never sent, and
  // window 2 waits for it. A read interval over which IDLE_CARRY grew on
  // every cycle shows that wait, and the abort is written after it with the
  // results still held, so the last window formed has not read the
  // detectors of its first rounds and must come back aborted.
  localparam int unsigned CarryReadInterval = 300;
  localparam int unsigned CarryReadTries = 100;
  localparam int unsigned CarryAfterReads = 6;

  typedef enum {
    CarryHeld,
    CarryResult
  } carry_event_e;

  typedef struct {
    carry_event_e event_kind;
    int unsigned windows;      // windows formed before the abort
    bit extra_round;           // one round more, buffered without a window
    int unsigned delay;        // cycles from the event to the abort
    int unsigned hold_after;   // cycles the results stay held after the abort
  } carry_placement_t;

  function automatic bit carry_release_test(string name);
    return name inside {"abort_carry", "bank_release"};
  endfunction

  task automatic run_carry_release_test(tb_case test_case, tb_item stream[$]);
    case (test_name)
      "abort_carry": test_abort_carry(test_case, stream);
      "bank_release": test_bank_release(test_case, stream);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  function automatic int unsigned case_cfg(tb_case test_case, int unsigned addr);
    int unsigned value = 0;
    foreach (test_case.cfg_addr[i]) if (test_case.cfg_addr[i] == addr) value = test_case.cfg_data[i];
    return value;
  endfunction

  function automatic void without_quiesce(tb_item stream[$], ref tb_item kept[$]);
    kept.delete();
    foreach (stream[i]) if (stream[i].kind != ItemQuiesce) kept.push_back(stream[i]);
  endfunction

  // Experiments of a context, one list of packets each
  typedef tb_item packet_list_t[$];

  function automatic void experiments_of(tb_item stream[$], int unsigned ctx,
                                         ref packet_list_t experiments[$]);
    packet_list_t current;
    experiments.delete();
    foreach (stream[i]) begin
      if (!stream[i].is_packet() || stream[i].ctx() != ctx) continue;
      if (stream[i].first_round() && current.size() > 0) begin
        experiments.push_back(current);
        current.delete();
      end
      current.push_back(stream[i]);
    end
    if (current.size() > 0) experiments.push_back(current);
  endfunction

  // Reads IDLE_CARRY in pairs until one interval shows the engine waiting
  // for a carry on every cycle
  task automatic wait_carry_wait(string where, output int unsigned idle_last);
    int unsigned idle_before;
    int unsigned idle_after;
    longint unsigned read_before;
    longint unsigned read_after;
    host.read(RegIdleCarry, idle_after);
    read_after = control.cycle;
    for (int n = 0; n < CarryReadTries && !control.stop; n++) begin
      idle_before = idle_after;
      read_before = read_after;
      repeat (CarryReadInterval) @(posedge clk);
      host.read(RegIdleCarry, idle_after);
      read_after = control.cycle;
      if (idle_after - idle_before >= read_after - read_before) begin
        idle_last = idle_after;
        $display("[%0d] %s: IDLE_CARRY %0d to %0d over %0d cycles", control.cycle, where,
                 idle_before, idle_after, read_after - read_before);
        return;
      end
    end
    control.fail($sformatf("%s: no read interval in which the engine waited for a carry throughout",
                           where));
    $fatal(1, "hang");
  endtask

  task automatic test_abort_carry(tb_case test_case, tb_item stream[$]);
    packet_list_t experiments[$];
    carry_placement_t placements[$];
    int ctx = -1;
    int unsigned width;
    int unsigned commit;
    int unsigned strict = 0;
    int unsigned aborts = 0;
    int unsigned skipped = 0;

    host.delay_percent = 0;
    load_tables(test_case);
    apply_config(test_case);

    // The first context with an experiment long enough for three windows
    // and a round to spare
    for (int unsigned c = 0; c < NumCtx && ctx < 0; c++) begin
      int unsigned cfg = case_cfg(test_case, ctx_reg(c, CtxCfg0));
      if (!cfg[0]) continue;
      width  = (cfg >> 8) & 'h3F;
      commit = (cfg >> 16) & 'h3F;
      experiments_of(stream, c, experiments);
      foreach (experiments[k])
        if (ctx < 0 && experiments[k].size() > 2 * commit + width) ctx = int'(c);
    end
    if (ctx < 0) $fatal(1, "abort_carry: no context has an experiment of three windows and a round");
    experiments_of(stream, ctx, experiments);
    $display("abort_carry: context %0d, W %0d, C %0d, %0d experiments", ctx, width, commit,
             experiments.size());

    // Placements
    placements = '{
        '{CarryHeld, 3, 0, 0, 0},
        '{CarryHeld, 3, 0, 17, 500},
        '{CarryHeld, 3, 1, 3, 0},
        '{CarryHeld, 3, 0, 1, 2000},
        '{CarryHeld, 3, 1, 40, 200},
        '{CarryResult, 3, 0, 0, 0},
        '{CarryResult, 3, 0, 4, 0},
        '{CarryResult, 3, 0, 16, 0},
        '{CarryResult, 3, 1, 64, 0}
    };

    foreach (placements[p]) begin
      carry_placement_t place = placements[p];
      packet_list_t experiment;
      packet_list_t rounds;
      int unsigned sent = (place.windows - 1) * commit + width + int'(place.extra_round);
      longint unsigned aborted_before = res_flags[2];
      longint unsigned beats_before = res_beats;
      int unsigned idle_first;
      int unsigned idle_now;
      int window_seq;
      bit waited = 0;
      bit unread = 0;
      int unsigned aborted_now;
      string outcome;

      // The experiments are taken in turn, each long enough to stay open
      experiment.delete();
      rounds.delete();
      for (int k = 0; k < experiments.size() && experiment.size() == 0; k++)
        if (experiments[(p + k) % experiments.size()].size() > sent)
          experiment = experiments[(p + k) % experiments.size()];
      if (experiment.size() == 0) begin
        $display("abort_carry placement %0d: no experiment has more than %0d rounds, skipped", p, sent);
        skipped++;
        continue;
      end
      for (int unsigned k = 0; k < sent; k++) rounds.push_back(experiment[k]);

      // Window 0's result is held until the event
      res_sink.ready_percent = 0;
      res_sink.always_ready = 0;
      run_stream(rounds);
      wait_seq($sformatf("abort_carry placement %0d", p));
      if (lbvm_outstanding(ctx) != int'(place.windows))
        $fatal(1, "abort_carry: context %0d holds %0d windows, %0d expected", ctx,
               lbvm_outstanding(ctx), place.windows);
      window_seq = lbvm_ctx_seq(ctx) - 1;

      if (place.event_kind == CarryHeld) begin
        wait_carry_wait($sformatf("abort_carry placement %0d", p), idle_first);
        unread = 1;
      end else begin
        longint unsigned since = control.cycle;
        res_sink.always_ready = 1;
        while (res_beats == beats_before && !control.stop) begin
          @(posedge clk);
          if (control.cycle - since > stall_cycles) begin
            control.fail($sformatf("abort_carry placement %0d: no result beat for %0d cycles", p,
                                   stall_cycles));
            $fatal(1, "hang");
          end
        end
      end
      repeat (place.delay) @(posedge clk);
      host.write(ctx_reg(ctx, CtxCmd), 1);

      // Results flow in the placements after a result beat, so the last
      // window may have left before these reads end, and IDLE_CARRY growth
      // after the abort is only logged.
      host.read(RegIdleCarry, idle_first);
      for (int n = 0; n < CarryAfterReads; n++) begin
        host.read(RegIdleCarry, idle_now);
        waited |= idle_now != idle_first;
      end
      if (unread) begin
        if (lbvm_abort_unread(ctx, window_seq) == 0)
          control.fail($sformatf("abort_carry: the model holds no window %0d of context %0d",
                                 window_seq, ctx));
        strict++;
      end

      repeat (place.hold_after) @(posedge clk);
      res_sink.always_ready = 0;
      res_sink.ready_percent = 80;
      wait_results($sformatf("abort_carry placement %0d", p));

      // Window 0 was decoded before the abort, so it reports its normal result
      aborted_now = int'(res_flags[2] - aborted_before);
      if (aborted_now >= place.windows)
        control.fail($sformatf("abort_carry placement %0d: window 0 came back aborted", p));
      if (unread && aborted_now == 0)
        control.fail($sformatf("abort_carry placement %0d: no window came back aborted", p));
      outcome = $sformatf("%0d of %0d windows aborted", aborted_now, place.windows);
      $display("[%0d] abort_carry placement %0d: %0d cycles after %s: %s%s%s", control.cycle, p,
               place.delay, place.event_kind == CarryHeld ? "a wait for the carry" :
               "window 0's first result beat", outcome,
               waited ? ", IDLE_CARRY grew after the abort" : "",
               unread ? ", the last window held unread" : "");
      aborts += aborted_now;

      // The context takes the whole experiment again
      run_stream(experiment);
      wait_results($sformatf("abort_carry replay %0d", p));
      if (res_flags[2] != aborted_before + aborted_now)
        control.fail($sformatf("abort_carry replay %0d: a window of the replay came back aborted", p));
      check_registers($sformatf("abort_carry placement %0d", p));
      if (control.stop) break;
    end

    $display("abort_carry: %0d placements, %0d skipped, %0d with the last window held unread, %0d aborted results",
             placements.size(), skipped, strict, aborts);
    if (strict == 0) control.fail("abort_carry: no abort was seen to land in a carry wait");
  endtask

  // WRITES AND LOADS AT A BANK RELEASE
  // Every context is swapped away from bank b while windows on it wait with
  // their results held. The results are let out one beat at a time until
  // the last beat of the last window on bank b is offered, and a table access
  // into bank b is placed against that beat. The bank is in use in the cycle
  // of that beat and free from the next one, so a TBL_DATA write taken at
  // the same edge or earlier is refused and one taken later is stored. A
  // load that starts at a cycle the ports do not show is placed only
  // certainly before or certainly after the release.
  typedef enum {
    ReleaseWrite,
    ReleaseLoadBefore,
    ReleaseLoadAfter
  } release_kind_e;

  typedef struct {
    release_kind_e kind;
    int offset;  // edge of the write less the edge of the last beat
  } release_placement_t;

  typedef enum {
    AccessNone,
    AccessWrite,
    AccessRead
  } release_access_e;

  localparam int unsigned PwlTable = 9;
  localparam int unsigned IrqTableRefusedBit = 3;

  // Lets result beats out one at a time until only the last beat of the
  // last window is left, offered
  task automatic hold_last_beat(string where);
    longint unsigned since = control.cycle;
    forever begin
      @(negedge clk);
      if (res_if.tvalid && res_if.tlast && lbvm_outstanding(-1) == 1) break;
      if (res_if.tvalid) res_if.tready = 1'b1;
      if (control.cycle - since > stall_cycles) begin
        control.fail($sformatf("%s: the last result beat was never offered", where));
        $fatal(1, "hang");
      end
    end
  endtask

  // Takes the held last beat at one edge and a TBL_DATA write or a
  // DESC_DONE read at another, counted from the same negative edge. The
  // handshakes are judged just after the inputs change, so the edges are
  // exact. Returns the edge of the access less the edge of the beat.
  task automatic place_at_release(release_access_e access, int unsigned data, int offset,
                                  output int achieved, output int unsigned read_value);
    int beat_at = offset < 0 ? 1 - offset : 1;
    int access_at = beat_at + offset;
    int beat_edge = -1;
    int access_edge = access == AccessNone ? beat_at : -1;
    bit addr_done = 0;
    bit data_done = 0;
    read_value = 0;
    for (int n = 1; beat_edge < 0 || access_edge < 0; n++) begin
      @(negedge clk);
      res_if.tready = n == beat_at;
      if (access == AccessRead) begin
        axil_if.araddr  = 16'(RegDescDone);
        axil_if.arvalid = n >= access_at && !addr_done;
      end else if (access == AccessWrite) begin
        axil_if.awaddr  = 16'(RegTblData);
        axil_if.wdata   = data;
        axil_if.wstrb   = 4'hF;
        axil_if.awvalid = n >= access_at && !addr_done;
        axil_if.wvalid  = n >= access_at && !data_done;
      end
      #1;
      if (res_if.tready && res_if.tvalid) beat_edge = n;
      if (access == AccessRead) begin
        if (axil_if.arvalid && axil_if.arready) begin
          addr_done   = 1;
          access_edge = n;
        end
      end else if (access == AccessWrite) begin
        if (axil_if.awvalid && axil_if.awready) addr_done = 1;
        if (axil_if.wvalid && axil_if.wready) data_done = 1;
        if (addr_done && data_done && access_edge < 0) access_edge = n;
      end
      if (n > 1000) begin
        control.fail("bank_release: the beat or the access was not taken in 1000 cycles");
        $fatal(1, "hang");
      end
    end
    @(negedge clk);
    res_if.tready   = 1'b0;
    axil_if.awvalid = 1'b0;
    axil_if.wvalid  = 1'b0;
    axil_if.arvalid = 1'b0;

    // Response, taken at the edge after the negative edge that sees it
    if (access == AccessRead) axil_if.rready = 1'b1;
    if (access == AccessWrite) axil_if.bready = 1'b1;
    for (int n = 0; access != AccessNone; n++) begin
      #1;
      if (access == AccessRead && axil_if.rvalid) break;
      if (access == AccessWrite && axil_if.bvalid) break;
      if (n > 1000) begin
        control.fail("bank_release: no response in 1000 cycles");
        $fatal(1, "hang");
      end
      @(negedge clk);
    end
    if (access == AccessRead) read_value = axil_if.rdata;
    @(posedge clk);
    #1;
    axil_if.rready = 1'b0;
    axil_if.bready = 1'b0;
    achieved = access_edge - beat_edge;
  endtask

  task automatic test_bank_release(tb_case test_case, tb_item stream[$]);
    release_placement_t placements[$];
    tb_item rounds[$];
    table_image_t pwl;
    int unsigned pwl_entries[$];
    int unsigned refused_seen = 0;
    int unsigned stored_seen = 0;
    bit write_at_beat = 0;
    bit write_after_beat = 0;
    int unsigned bank = 0;

    host.delay_percent = 0;
    load_tables(test_case);
    load_changed_bank(test_case, 1, 0);
    apply_config(test_case);
    case_table(test_case, PwlTable, pwl);
    foreach (pwl[entry]) pwl_entries.push_back(entry);
    without_quiesce(stream, rounds);
    if (pwl_entries.size() == 0) $fatal(1, "bank_release: the case has no PWL entry");

    // The writes at the beat's own edge come last, so that a failure there
    // still leaves the other placements run, as the test stops at its first
    // failure.
    placements = '{
        '{ReleaseWrite, -1},
        '{ReleaseWrite, 1},
        '{ReleaseWrite, 2},
        '{ReleaseLoadBefore, 0},
        '{ReleaseLoadAfter, 1},
        '{ReleaseWrite, 1},
        '{ReleaseWrite, 0},
        '{ReleaseWrite, 0}
    };

    foreach (placements[p]) begin
      release_placement_t place = placements[p];
      string where = $sformatf("bank_release placement %0d", p);
      int unsigned entry = pwl_entries[p % pwl_entries.size()];
      int unsigned data = pwl[entry][0] ^ (bank == 0 ? 32'h0000_0018 : 32'h0);
      int unsigned expected;
      int unsigned status;
      int unsigned read_value;
      int achieved = 0;
      bit refused;
      longint unsigned addr;

      // Windows on bank b, then every context swapped away from it. The
      // results are held only once SEQ shows every window formed, because
      // the block forms a context's windows only a few ahead of its results.
      res_sink.ready_percent = 80;
      res_sink.always_ready = 0;
      run_stream(rounds);
      wait_seq(where);
      res_sink.ready_percent = 0;
      repeat (2) @(posedge clk);
      if (lbvm_outstanding(-1) == 0) begin
        control.fail($sformatf("%s: every result left before the hold, so no window holds bank %0d",
                               where, bank));
        break;
      end
      desc_push(DescSwap, 0, 1 - bank, AllContexts);
      desc_drain(where);
      clear_irq();

      case (place.kind)
        ReleaseWrite: begin
          host.write(RegTblSel, PwlTable | (bank << 8));
          host.write(RegTblEntry, entry);
          host.write(RegTblWord, 0);
          hold_last_beat(where);
          place_at_release(AccessWrite, data, place.offset, achieved, read_value);
          refused = achieved <= 0;
          write_at_beat |= achieved == 0;
          write_after_beat |= achieved == 1;
        end
        default: begin
          // Sixteen completions left unread hold the load back until a
          // DESC_DONE read makes room
          int unsigned words[$];
          int unsigned expected_done;
          for (int n = 0; n < 16; n++) desc_push(DescSwap, 0, 0, 0);
          desc_settle($sformatf("%s, sixteen completions", where));
          words.push_back(data);
          dma_load(PwlTable, bank, entry, words, addr);
          hold_last_beat(where);
          if (place.kind == ReleaseLoadBefore) begin
            void'(lbvm_desc_done_pop(expected_done));
            host.read(RegDescDone, read_value);
            desc_settle($sformatf("%s, load before the release", where));
            refused = 1;
          end else begin
            place_at_release(AccessRead, 0, place.offset, achieved, read_value);
            void'(lbvm_desc_done_pop(expected_done));
            refused = 0;
            if (achieved < 1)
              control.fail($sformatf("%s: DESC_DONE read %0d edges after the last beat, not after it",
                                     where, achieved));
          end
          if (read_value != expected_done)
            control.fail($sformatf("%s: DESC_DONE reads %h, model %h", where, read_value,
                                   expected_done));
          if (place.kind == ReleaseLoadBefore)
            place_at_release(AccessNone, 0, 0, achieved, read_value);
          desc_drain(where);
        end
      endcase

      // The model's verdict must follow the rule, and the block must match it
      if (lbvm_reg_predict(RegIrqStatus, expected) == 0)
        control.fail($sformatf("%s: the model does not predict IRQ_STATUS", where));
      else if (expected[IrqTableRefusedBit] != refused)
        control.fail($sformatf("%s: the model gives table_refused %0d for an access %0d edges after the last beat",
                               where, expected[IrqTableRefusedBit], achieved));
      host.read(RegIrqStatus, status);
      if (status != expected)
        control.fail($sformatf("%s: IRQ_STATUS %h, model %h", where, status, expected));
      $display("[%0d] %s: %s %0d edges after the last beat on bank %0d, %s", control.cycle, where,
               place.kind == ReleaseWrite ? "TBL_DATA write" :
               place.kind == ReleaseLoadBefore ? "load settled before it, last beat" : "DESC_DONE read",
               achieved, bank, status[IrqTableRefusedBit] ? "refused" : "taken");
      refused_seen += status[IrqTableRefusedBit];
      stored_seen += !status[IrqTableRefusedBit];

      res_sink.ready_percent = 80;
      wait_results(where);
      check_registers(where);
      bank = 1 - bank;
      if (control.stop) break;
    end
    $display("bank_release: %0d placements, %0d refused, %0d taken", placements.size(), refused_seen,
             stored_seen);
    if (!write_at_beat || !write_after_beat)
      control.fail("bank_release: no write was taken with the last beat, or none in the cycle after it");
  endtask
