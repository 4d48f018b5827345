  // PRIOR GENERATION AGAINST HOST EVENTS
  localparam int unsigned RegIdlePrior = 'h058;
  localparam int unsigned RegFirstPrior = 'h064;
  localparam int unsigned FillLoadEntries = 16384;

  function automatic bit prior_test(string name);
    return name inside {"fill_load", "swap_fill", "prior_stop", "mech_ends", "prior_mix"};
  endfunction

  task automatic run_prior_test(tb_case test_case, tb_item stream[$]);
    case (test_name)
      "fill_load": test_fill_load(test_case, stream);
      "swap_fill": test_swap_fill(test_case, stream);
      "prior_stop": test_prior_stop(test_case, stream);
      "mech_ends": test_mech_ends(test_case, stream);
      "prior_mix": test_prior_mix(test_case, stream);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  function automatic bit cfg0_write(int unsigned addr);
    return addr >= CtxBase && addr < CtxBase + CtxStride * CtxLimit && (addr - CtxBase) % CtxStride == CtxCfg0;
  endfunction

  // The case's configuration with every context left disabled
  task automatic apply_config_disabled(tb_case test_case);
    foreach (test_case.cfg_addr[i])
      host.write(test_case.cfg_addr[i],
                 cfg0_write(test_case.cfg_addr[i]) ? test_case.cfg_data[i] & ~32'd1 : test_case.cfg_data[i]);
    if (relay_override) host.write(RegRelay, relay_value);
  endtask

  task automatic enable_contexts(tb_case test_case);
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++)
      if (test_case.enabled(ctx)) host.write(ctx_reg(ctx, CtxCfg0), case_cfg(test_case, ctx_reg(ctx, CtxCfg0)));
  endtask

  // Banked words changed so that a window reading one of them would decode
  // differently: other ticks and transports, directories that start one
  // entry later, other PWL and heating LLRs
  function automatic void spoiled_image(tb_case test_case, int unsigned table_id, ref table_image_t image);
    case_table(test_case, table_id, image);
    foreach (image[entry]) begin
      case (table_id)
        7: image[entry][0] ^= 32'h0003_0500;
        8: image[entry][0] ^= 32'h0000_0001;
        default: image[entry][0] ^= 32'h0000_0018;
      endcase
    end
  endfunction

  function automatic void packets_only(tb_item stream[$], ref tb_item packets[$]);
    packets.delete();
    foreach (stream[i]) if (stream[i].is_packet()) packets.push_back(stream[i]);
  endfunction

  // SLOT FILLS AGAINST WRITES INTO THEIR BANK
  // The contexts are enabled while a DMA load rewrites bank 0's schedule
  // table with the words it already holds, so the slot fills of the first
  // windows wait on the load's writes. A PWL load into bank 0 pushed behind
  // it finds the bank in use and is refused. Once the load has ended, window
  // writes of spoiled schedule, directory, PWL and heating words into bank 0
  // run until every result is in, and each must be dropped.
  bit fill_load_over;
  bit fill_stream_done;

  task automatic test_fill_load(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    tb_item first[$];
    tb_item second[$];
    int unsigned words[$];
    longint unsigned addr;
    longint unsigned beats_before;
    longint unsigned results_before;
    longint unsigned since;
    int unsigned load_beats;
    int unsigned results_in_load;
    int unsigned windows_in_load = 0;
    int unsigned passes = 0;

    memory.set_gaps(70, 50);
    load_tables(test_case);
    apply_config_disabled(test_case);
    clear_irq();

    // Schedule table of bank 0 as stored, random words past the case's entries
    case_table(test_case, 7, image);
    for (int unsigned entry = 0; entry < FillLoadEntries; entry++)
      words.push_back(image.exists(entry) ? image[entry][0] : 32'(test_random.next()) & 'hFF_FFFF);
    load_beats = (words.size() + 3) / 4;
    beats_before = memory.beats_taken;
    dma_load(7, 0, 0, words, addr);
    since = control.cycle;
    while (memory.beats_taken - beats_before < 8) begin
      @(posedge clk);
      if (control.cycle - since > stall_cycles) begin
        control.fail("fill_load: the schedule load never started");
        $fatal(1, "hang");
      end
    end
    enable_contexts(test_case);
    if (memory.beats_taken - beats_before >= load_beats)
      control.fail("fill_load: the schedule load ended before the contexts were enabled");
    $display("[%0d] contexts enabled after %0d of %0d beats", control.cycle, memory.beats_taken - beats_before,
             load_beats);

    case_table(test_case, 9, image);
    dma_load_image(9, 0, image);

    // Halves of the stream by packets
    begin
      int unsigned packets = 0;
      int unsigned sent = 0;
      foreach (stream[i]) if (stream[i].is_packet()) packets++;
      foreach (stream[i]) begin
        if (sent < packets / 2) first.push_back(stream[i]);
        else second.push_back(stream[i]);
        if (stream[i].is_packet()) sent++;
      end
    end
    fill_load_over = 0;
    fill_stream_done = 0;
    results_before = res_packets;
    stream_running = 1;
    fork
      begin
        run_stream(first);
        stream_running = 1;
        wait (fill_load_over || control.stop);
        run_stream(second);
        fill_stream_done = 1;
      end
    join_none

    while (memory.beats_taken - beats_before < load_beats && !control.stop) @(posedge clk);
    results_in_load = int'(res_packets - results_before);
    for (int ctx = 0; ctx < int'(NumCtx); ctx++) windows_in_load += lbvm_ctx_seq(ctx);
    $display("[%0d] schedule load ended: %0d windows formed, %0d results in", control.cycle, windows_in_load,
             results_in_load);
    if (results_in_load == 0) control.fail("fill_load: no window was decoded while the schedule load ran");
    desc_drain("refused PWL load");
    check_irq_bit("PWL load into a bank in use", IrqTableRefused, 1);
    clear_irq();
    fill_load_over = 1;

    while (!control.stop && (!fill_stream_done || lbvm_outstanding(-1) > 0)) begin
      for (int unsigned table_id = 7; table_id < NumTables; table_id++) begin
        spoiled_image(test_case, table_id, image);
        window_write(table_id, 0, 0, image);
      end
      passes++;
    end
    $display("[%0d] %0d passes of window writes into bank 0", control.cycle, passes);
    if (passes == 0) control.fail("fill_load: every result was in before the window writes");
    check_irq_bit("window writes into a bank in use", IrqTableRefused, 1);
  endtask

  // SWAP DURING A SLOT FILL
  // Bank 1 holds changed PWL and heating LLRs and gammas. Each batch of the
  // stream forms its windows while admission is held by the structural
  // update, so they all hold the bank selected before the swap. The update
  // is then cleared and a swap pushed 0 to 48 cycles later, into the prior
  // generation of the first window picked. Only desc_done is enabled, so irq
  // rising marks the swap, and IDLE_PRIOR, read until it stops growing,
  // marks the end of that prior generation. The next batch's windows take
  // the new banks. Every other swap moves context 0 alone, so the contexts'
  // windows then alternate between the two banks.
  longint unsigned swap_irq_cycle;
  bit swap_irq_armed;

  always @(posedge clk) begin
    if (swap_irq_armed && irq) begin
      swap_irq_cycle = stamp_clock;
      swap_irq_armed = 0;
    end
  end

  task automatic test_swap_fill(tb_case test_case, tb_item stream[$]);
    tb_item packets[$];
    int unsigned delays[$] = '{0, 4, 8, 12, 16, 20, 24, 32, 40, 48};
    int unsigned replays = 2;
    int unsigned bank[MaxCtxTb] = '{default: 0};
    int unsigned batches = 0;
    int unsigned landed = 0;
    int unsigned next = 0;

    host.delay_percent = 0;
    load_tables(test_case);
    load_changed_bank(test_case, 1, 0);
    apply_config(test_case);
    host.write(RegIrqEnable, IrqDescDone);
    packets_only(stream, packets);

    for (int unsigned replay = 0; replay < replays && !control.stop; replay++) begin
      next = 0;
      while (next < packets.size() && !control.stop) begin
        tb_item batch[$];
        int unsigned seq_before[MaxCtxTb];
        int unsigned ctrl;
        int unsigned idle_now;
        int unsigned idle_last;
        int unsigned delay = delays[batches % delays.size()];
        longint unsigned released;
        longint unsigned pushed;
        longint unsigned prior_end;
        longint unsigned changed_at;
        bit full = 0;
        int unsigned set = batches % 2 == 0 ? AllContexts : 1;
        int unsigned target_bank = bank[0] ^ 1;

        struct_update_begin();
        for (int ctx = 0; ctx < int'(NumCtx); ctx++) seq_before[ctx] = lbvm_ctx_seq(ctx);

        // The batch ends with the first window formed. A second window of the
        // context would wait for the first one's carry before it takes its
        // sequence number, which the held admission never lets come.
        while (next < packets.size() && !full) begin
          batch = {packets[next]};
          run_stream(batch);
          next++;
          for (int ctx = 0; ctx < int'(NumCtx); ctx++)
            if (lbvm_ctx_seq(ctx) != seq_before[ctx]) full = 1;
        end
        wait_seq($sformatf("swap_fill batch %0d", batches));

        host.write(RegDesc0, DescSwap | (target_bank << 16) | (set << 24));
        host.write(RegDesc1, 0);
        host.write(RegDesc2, 0);
        clear_irq();
        host.read(RegIdlePrior, idle_last);
        swap_irq_cycle = 0;
        swap_irq_armed = 1;

        void'(lbvm_reg_predict(RegCtrl, ctrl));
        host.write(RegCtrl, ctrl & ~32'd2);
        released = stamp_clock;
        repeat (delay) @(posedge clk);
        host.write(RegDescPush, 0);
        pushed = stamp_clock;

        // IDLE_PRIOR stops growing once the first window's priors are done
        changed_at = stamp_clock;
        forever begin
          host.read(RegIdlePrior, idle_now);
          if (control.stop) break;
          if (idle_now != idle_last) changed_at = stamp_clock;
          else if (stamp_clock - changed_at > 24) break;
          idle_last = idle_now;
        end
        prior_end = changed_at;
        desc_drain($sformatf("swap_fill batch %0d", batches));
        swap_irq_armed = 0;
        foreach (bank[ctx]) if (set[ctx]) bank[ctx] = target_bank;

        $display("[%0d] swap_fill batch %0d: update cleared at %0d, swap to bank %0d (contexts %h) pushed at %0d, irq at %0d, priors done by %0d%s",
                 control.cycle, batches, released, target_bank, set, pushed, swap_irq_cycle, prior_end,
                 swap_irq_cycle > released && swap_irq_cycle < prior_end ? ", inside the prior generation" : "");
        if (swap_irq_cycle > released && swap_irq_cycle < prior_end) landed++;
        batches++;
      end
      wait_results($sformatf("swap_fill replay %0d", replay));
    end
    check_registers("after the swaps");
    $display("swap_fill: %0d batches, %0d swaps inside the first prior generation", batches, landed);
    if (landed < 3) control.fail("swap_fill: fewer than three swaps landed inside a prior generation");
  endtask

  // ABORT AND RESET DURING PRIOR GENERATION
  // The first window of each context is formed, and the context of the
  // first one picked is aborted (+stop=abort) or the block reset
  // (+stop=reset) at a point inside that window's prior generation. The
  // span is calibrated on the first job after power-on, where FIRST_PRIOR
  // counts from its hand-over to the end of its priors, relative to the tlast
  // beat that formed the window. An aborted window comes back aborted or
  // normal, the other context's window follows it through prior generation,
  // and a reset is followed by the first-cycle accesses and a table load.
  // The whole case runs at the end.
  localparam int unsigned PriorAbortPlaces = 8;
  localparam int unsigned PriorResetPlaces = 4;

  function automatic void head_windows(tb_case test_case, tb_item stream[$], ref tb_item head[$]);
    head.delete();
    foreach (stream[i]) begin
      int unsigned width;
      if (!stream[i].is_packet()) continue;
      width = (case_cfg(test_case, ctx_reg(stream[i].ctx(), CtxCfg0)) >> 8) & 'h3F;
      if (stream[i].round() < width && !stream[i].final_round()) head.push_back(stream[i]);
      if (stream[i].final_round()) break;
    end
  endfunction

  // The earliest tlast stamp of the windows formed since the given sequence numbers
  function automatic longint unsigned head_tlast(int unsigned seq_before[MaxCtxTb], output int unsigned ctx_first);
    longint unsigned earliest = '1;
    ctx_first = 0;
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++)
      if (lbvm_ctx_seq(int'(ctx)) != seq_before[ctx] && window_stamped(ctx, seq_before[ctx]) &&
          window_tlast[window_key(ctx, seq_before[ctx])] < earliest) begin
        earliest  = window_tlast[window_key(ctx, seq_before[ctx])];
        ctx_first = ctx;
      end
    return earliest;
  endfunction

  task automatic close_contexts(tb_case test_case);
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++)
      if (test_case.enabled(ctx)) host.write(ctx_reg(ctx, CtxCmd), 1);
  endtask

  task automatic test_prior_stop(tb_case test_case, tb_item stream[$]);
    string stop_kind = "abort";
    tb_item head[$];
    int unsigned seq_before[MaxCtxTb];
    int unsigned ctx_first;
    int unsigned value = 0;
    int unsigned span;
    int unsigned places;
    int unsigned in_span = 0;
    int unsigned aborted = 0;
    longint unsigned tlast;
    longint unsigned start = 0;
    longint unsigned lead;
    longint unsigned since;
    longint signed offset;

    void'($value$plusargs("stop=%s", stop_kind));
    if (!(stop_kind inside {"abort", "reset"})) $fatal(1, "prior_stop: +stop=abort or +stop=reset wanted");
    places = stop_kind == "abort" ? PriorAbortPlaces : PriorResetPlaces;
    host.delay_percent = 0;
    load_tables(test_case);
    apply_config(test_case);
    head_windows(test_case, stream, head);

    // Calibration: FIRST_PRIOR read while it grows gives the hand-over
    for (int ctx = 0; ctx < int'(NumCtx); ctx++) seq_before[ctx] = lbvm_ctx_seq(ctx);
    run_stream(head);
    tlast = head_tlast(seq_before, ctx_first);
    if (tlast == '1) $fatal(1, "prior_stop: the head of the stream forms no window");
    since = control.cycle;
    forever begin
      int unsigned earlier = value;
      host.read(RegFirstPrior, value);
      if (value != 0 && value != earlier) start = stamp_clock - value;
      if (value != 0 && value == earlier) break;
      if (control.cycle - since > stall_cycles) $fatal(1, "prior_stop: FIRST_PRIOR never settled");
    end
    span = value;
    wait_results("prior_stop calibration");
    close_contexts(test_case);
    $display("prior_stop: first job's priors from %0d to %0d cycles after the tlast beat", start - tlast,
             start - tlast + span);
    if (start == 0 || start < tlast) $fatal(1, "prior_stop: no read saw FIRST_PRIOR grow");
    lead = start - tlast;

    for (int unsigned place = 0; place < places && !control.stop; place++) begin
      longint unsigned target;
      longint unsigned stopped;
      longint unsigned results_before = res_packets;
      longint unsigned aborted_before = res_flags[2];

      for (int ctx = 0; ctx < int'(NumCtx); ctx++) seq_before[ctx] = lbvm_ctx_seq(ctx);
      run_stream(head);
      tlast = head_tlast(seq_before, ctx_first);
      target = stop_kind == "abort" ? tlast + lead + span * place / places :
                                      tlast + lead + span * (2 * place + 1) / (2 * places);
      while (stamp_clock + 1 < target && !control.stop) @(posedge clk);
      stopped = stamp_clock + 1;
      offset = longint'(stopped) - longint'(tlast);
      if (stopped >= tlast + lead && stopped < tlast + lead + span) in_span++;
      if (res_packets != results_before) control.fail("prior_stop: a result arrived before the stop");

      if (stop_kind == "abort") begin
        host.write(ctx_reg(ctx_first, CtxCmd), 1);
        wait_results($sformatf("prior_stop placement %0d", place));
        aborted += int'(res_flags[2] != aborted_before);
        $display("[%0d] prior_stop: context %0d aborted %0d cycles after the tlast beat, %s", control.cycle,
                 ctx_first, offset, res_flags[2] != aborted_before ? "aborted result" : "normal result");
        close_contexts(test_case);
      end else begin
        $display("[%0d] prior_stop: reset %0d cycles after the tlast beat", control.cycle, offset);
        reset_block(test_random.range(1, 8), 1);
        check_registers($sformatf("after the reset of placement %0d", place));
        load_tables(test_case);
        apply_config(test_case);
      end
    end

    $display("prior_stop: %0d placements, %0d inside the calibrated span, %0d aborted", places, in_span, aborted);
    if (in_span < places / 2) control.fail("prior_stop: fewer than half of the stops fell inside the span");
    if (stop_kind == "abort" && aborted == 0) control.fail("prior_stop: no abort came before its window's decode");
    run_stream(stream);
  endtask

  // MECHANISM LISTS AT BOTH ENDS OF THE TABLE
  // The template of interior even rounds moves to the last 256 entries and
  // the one of odd rounds that end an experiment to the last 128, so entry 0
  // is read only by a window's first group and the table's last entry only
  // by the last group of a window that ends its experiment. Two passes load
  // new lists, each with its mechanisms spread over all four places, so the
  // one that straddles the two words is used. The first pass writes entry 0
  // through the window and loads from entry 1 and from the end block by DMA,
  // the second loads from entry 0 and from one entry below the end block, so
  // every beat stores two entries, on even and on odd entry pairs. Flips of
  // +flip<n> are armed for the first pass and of +later_flip<n> for the second.
  localparam int unsigned EndBlock = 256;

  function automatic int unsigned posmap_template(tb_case test_case, int unsigned position);
    int unsigned map = case_cfg(test_case, ctx_reg(0, CtxPosMap0 + 4 * (position / 8)));
    return (map >> (4 * (position % 8))) & 'hF;
  endfunction

  // The given list with its mechanisms in random places, an unused slot
  // sometimes given a static LLR and a used one sometimes a third mechanism
  function automatic entry_words_t spread_mechanisms(entry_words_t words);
    logic [39:0] bits = {words[1][7:0], words[0]};
    logic [39:0] placed = '0;
    logic [9:0] used[$];
    int unsigned places[$] = '{0, 1, 2, 3};
    entry_words_t result;
    for (int i = 0; i < 4; i++) if (bits[10*i+8+:2] != 2'd0) used.push_back(bits[10*i+:10]);
    if (used.size() == 0) begin
      if (test_random.chance(50)) used.push_back({2'd1, 8'(test_random.next())});
    end else if (used.size() < 4 && test_random.chance(30)) begin
      used.push_back({2'd1, 8'(test_random.range(96, 127))});
    end
    foreach (used[k]) begin
      int unsigned pick = test_random.range(0, places.size() - 1);
      placed[10*places[pick]+:10] = used[k];
      places.delete(pick);
    end
    result.push_back(placed[31:0]);
    result.push_back(32'(placed[39:32]));
    return result;
  endfunction

  function automatic void mech_image(table_image_t lists, int unsigned moved[int unsigned],
                                     table_image_t directory, ref table_image_t image);
    entry_words_t empty;
    empty.push_back(0);
    empty.push_back(0);
    image.delete();
    foreach (lists[entry]) image[entry] = spread_mechanisms(lists[entry]);
    foreach (moved[template_id]) begin
      int unsigned old_base = directory[template_id][1] >> 17;
      for (int unsigned slot = 0; slot < 128; slot++)
        image[moved[template_id] + slot] = spread_mechanisms(lists[old_base + slot]);
    end
    image[MechEntries - EndBlock - 1] = spread_mechanisms(empty);
  endfunction

  // Entries first to last of the image by DMA
  task automatic dma_load_range(int unsigned table_id, table_image_t image, int unsigned first, int unsigned last);
    int unsigned words[$];
    longint unsigned addr;
    for (int unsigned entry = first; entry <= last; entry++) begin
      if (!image.exists(entry)) $fatal(1, "%s: table %0d entry %0d not in the image", test_name, table_id, entry);
      words = {words, image[entry]};
    end
    dma_load(table_id, 0, first, words, addr);
  endtask

  task automatic test_mech_ends(tb_case test_case, tb_item stream[$]);
    table_image_t lists;
    table_image_t commits;
    table_image_t directory;
    table_image_t image;
    int unsigned moved[int unsigned];
    int unsigned low_end = 0;
    int unsigned end_base = MechEntries - EndBlock;
    parity_flip_t flips[$];
    parity_flip_t later[$];
    int counts[2] = '{-1, -1};

    parity_plusargs("flip", flips);
    parity_plusargs("later_flip", later);
    void'($value$plusargs("parity_count=%d", counts[0]));
    void'($value$plusargs("later_count=%d", counts[1]));
    host.delay_percent = 0;
    load_tables(test_case);
    host.write(RegIrqEnable, IrqParityError);

    case_table(test_case, 1, directory);
    case_table(test_case, 2, lists);
    case_table(test_case, 3, commits);
    foreach (lists[entry]) low_end = entry + 1;
    moved[posmap_template(test_case, 0)] = end_base;
    moved[posmap_template(test_case, 11)] = end_base + 128;
    foreach (moved[template_id])
      if (((directory[template_id][0] >> 20) & 'hFF) != 1)
        $fatal(1, "mech_ends: template_id %0d is not one word wide", template_id);

    for (int pass = 0; pass < 2 && !control.stop; pass++) begin
      string when = $sformatf("mech_ends pass %0d", pass);
      parity_flip_t armed[$];
      if (pass == 0) armed = flips;
      else armed = later;

      mech_image(lists, moved, directory, image);
      struct_update_begin();

      // Directory and commit entries of the moved templates
      if (pass == 0) begin
        table_image_t moved_dir;
        table_image_t moved_commits;
        foreach (moved[template_id]) begin
          int unsigned old_base = directory[template_id][1] >> 17;
          moved_dir[template_id] = directory[template_id];
          moved_dir[template_id][1] = (directory[template_id][1] & 'h1_FFFF) | (moved[template_id] << 17);
          for (int unsigned slot = 0; slot < 128; slot++)
            moved_commits[moved[template_id] + slot] = commits[old_base + slot];
        end
        window_write(1, 0, 0, moved_dir);
        dma_load_range(3, moved_commits, end_base, MechEntries - 1);
      end

      foreach (armed[i]) parity_arm(armed[i]);
      if (pass == 0) begin
        table_image_t first_entry;
        first_entry[0] = image[0];
        window_write(2, 0, 0, first_entry);
        dma_load_range(2, image, 1, low_end - 1);
        dma_load_range(2, image, end_base, MechEntries - 1);
      end else begin
        dma_load_range(2, image, 0, low_end - 1);
        dma_load_range(2, image, end_base - 1, MechEntries - 1);
      end
      desc_drain(when);
      struct_update_end();
      parity_flips_taken(when);

      if (pass == 0) apply_config(test_case);
      run_stream(stream);
      parity_check(when, armed.size() > 0 ? "flagged" : "none", armed.size() > 0 ? counts[pass] : 0);
      parity_clear_err();
    end
  endtask

  // SCHEDULES AND BANKS ACROSS FOUR CONTEXTS
  // Contexts 2 and 3 copy the configuration of contexts 0 and 1, and every
  // packet is sent once for each, so windows of four contexts follow one
  // another through prior generation. Bank 1 holds other ticks and
  // transports (some past PWL entry 63 and at 255 transports) and other PWL
  // and heating LLRs. Each pass waits for every result before it changes a
  // bank or PWL_SHIFT, because the model samples both when a window forms.
  localparam int unsigned MixPasses = 4;

  function automatic int unsigned drawn_ticks();
    case (test_random.range(0, 9))
      0: return 0;
      1: return 'hFFFF;
      2: return (63 << 6) + test_random.range(0, 63);
      3: return (64 << 6) + test_random.range(0, 127);
      4: return test_random.range(0, 63);
      default: return test_random.range(0, 4095);
    endcase
  endfunction

  function automatic int unsigned drawn_transports();
    case (test_random.range(0, 5))
      0: return 255;
      1: return 254;
      2: return 0;
      default: return test_random.range(0, 255);
    endcase
  endfunction

  function automatic void mixed_bank_image(tb_case test_case, int unsigned table_id, ref table_image_t image);
    case_table(test_case, table_id, image);
    case (table_id)
      7: foreach (image[entry]) image[entry][0] = (drawn_transports() << 16) | drawn_ticks();
      9: begin
        image.delete();
        for (int unsigned entry = 0; entry < 64; entry++) begin
          entry_words_t word;
          word.push_back(32'(test_random.next()) & 'hFFFF);
          image[entry] = word;
        end
        image[0][0] = (image[0][0] & 'hFF00) | 'h80;
        image[63][0] = test_random.chance(50) ? 'h7F7F : 'h8080;
      end
      10: begin
        image.delete();
        for (int unsigned entry = 0; entry < 256; entry++) begin
          entry_words_t word;
          word.push_back(32'(test_random.next()) & 'hFF);
          image[entry] = word;
        end
        image[254][0] = 'h7F;
        image[255][0] = 'h80;
      end
      default: ;
    endcase
  endfunction

  function automatic int unsigned mix_schedule(int unsigned pass, int unsigned ctx, int unsigned round);
    case (pass)
      0: return (round + ctx) % 4;
      1, 2: return 1;
      default: return test_random.range(0, 3);
    endcase
  endfunction

  function automatic tb_item mix_packet(tb_item packet, int unsigned ctx, int unsigned schedule);
    tb_item result = packet.copy();
    result.data[0][2:0] = 3'(ctx);
    result.data[0][15:8] = 8'(schedule);
    return result;
  endfunction

  task automatic test_prior_mix(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    tb_item packets[$];
    int unsigned shift[MixPasses] = '{0, 0, 2, 15};

    if (NumCtx < 4) $fatal(1, "prior_mix: four contexts wanted");
    foreach (test_case.cfg_addr[i])
      if (test_case.cfg_addr[i] >= ctx_reg(2, 0) && test_case.cfg_addr[i] < ctx_reg(CtxLimit, 0))
        $fatal(1, "prior_mix: the case configures context 2 or above");
    host.delay_percent = 0;
    load_tables(test_case);
    for (int unsigned table_id = 6; table_id < NumTables; table_id++) begin
      mixed_bank_image(test_case, table_id, image);
      dma_load_image(table_id, 1, image);
    end
    desc_drain("bank 1 loads");

    foreach (test_case.cfg_addr[i]) begin
      host.write(test_case.cfg_addr[i], test_case.cfg_data[i]);
      if (test_case.cfg_addr[i] >= CtxBase && test_case.cfg_addr[i] < ctx_reg(2, 0))
        host.write(test_case.cfg_addr[i] + 2 * CtxStride, test_case.cfg_data[i]);
    end
    packets_only(stream, packets);

    for (int unsigned pass = 0; pass < MixPasses && !control.stop; pass++) begin
      tb_item mixed[$];
      case (pass)
        1: desc_push(DescSwap, 0, 1, 'b1100);
        2: begin
          desc_push(DescSwap, 0, 1, 'b0001);
          desc_push(DescSwap, 0, 0, 'b1000);
        end
        default: ;
      endcase
      desc_drain($sformatf("prior_mix pass %0d swaps", pass));
      if (shift[pass] != 0) host.write(RegPwlShift, shift[pass]);

      foreach (packets[i]) begin
        int unsigned ctx = packets[i].ctx();
        int unsigned round = packets[i].round();
        mixed.push_back(mix_packet(packets[i], ctx, mix_schedule(pass, ctx, round)));
        mixed.push_back(mix_packet(packets[i], ctx + 2, mix_schedule(pass, ctx + 2, round)));
      end
      run_stream(mixed);
      wait_results($sformatf("prior_mix pass %0d", pass));
      wait_seq($sformatf("prior_mix pass %0d", pass));
      $display("[%0d] prior_mix pass %0d: %0d packets, PWL_SHIFT %0d", control.cycle, pass, mixed.size(),
               shift[pass]);
    end
    check_registers("after the schedule mix");
  endtask
