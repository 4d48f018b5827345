  // TABLES, REGISTERS AND PRIOR READS
  localparam int unsigned RegRecordsSpec = 'h04C;

  function automatic bit spec_test(string name);
    return name inside {"relay_bank", "enable_clear", "alpha_beta", "prior_skip", "table_window", "swap_formed"};
  endfunction

  task automatic run_spec_test(tb_case test_case, tb_item stream[$]);
    case (test_name)
      "relay_bank": test_relay_bank(test_case, stream);
      "enable_clear": test_enable_clear(test_case, stream);
      "alpha_beta": test_alpha_beta(test_case, stream);
      "prior_skip": test_prior_skip(test_case, stream);
      "table_window": test_table_window(test_case, stream);
      "swap_formed": test_swap_formed(test_case, stream);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // RESULT LOG
  // Header and flips of every result, in arrival order
  logic [63:0] spec_headers[$];
  logic [63:0] spec_flips[$];
  int unsigned spec_beat;

  always @(posedge clk) begin
    if (!rst_n) spec_beat = 0;
    else if (res_if.tvalid && res_if.tready) begin
      if (spec_beat == 0) spec_headers.push_back(res_if.tdata);
      if (spec_beat == 1) spec_flips.push_back(res_if.tdata);
      spec_beat = res_if.tlast ? 0 : spec_beat + 1;
    end
  end

  // Sends packets while admission is held, from position next up to the
  // packet that forms a context's second waiting window. The block may hold
  // back the sequence number of a further window until admission resumes,
  // and a test that compares SEQ with the model must stop there.
  task automatic spec_send_held(tb_item packets[$], ref int unsigned next);
    while (next < packets.size()) begin
      tb_item one[$];
      one.push_back(packets[next]);
      run_stream(one);
      next++;
      for (int ctx = 0; ctx < int'(NumCtx); ctx++) if (lbvm_outstanding(ctx) >= 2) return;
    end
  endtask

  task automatic spec_wait_records(string where);
    int unsigned start_value;
    int unsigned value;
    longint unsigned since = control.cycle;
    host.read(RegRecordsSpec, start_value);
    value = start_value;
    while (value == start_value) begin
      host.read(RegRecordsSpec, value);
      if (control.cycle - since > stall_cycles) begin
        control.fail($sformatf("%s: RECORDS stays at %0d", where, value));
        $fatal(1, "hang");
      end
    end
  endtask

  // RELAY LEGS ACROSS A SWAP
  // Bank 1 holds the case's banked tables with every gamma g replaced by
  // -g - 1 (bits 5:0 of each byte inverted), so only legs after leg 0 tell
  // the banks apart.
  // Pass p forms its windows on bank p mod 2 in batches. Each batch is formed
  // while admission is held, every context is then swapped to the other bank,
  // and admission is released, so every leg and restart of those windows runs
  // after the swap and must use the bank they were formed with. Passes 0 and
  // 1 decode the same stream on bank 0 and bank 1, and at least one window
  // that ran a later leg must differ between them, or the test could not see
  // a wrong bank.
  task automatic test_relay_bank(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    tb_item packets[$];
    int unsigned passes = 3;
    int unsigned batches = 0;
    int unsigned first_of[$];
    logic [63:0] headers[2][MaxCtxTb][$];
    logic [63:0] flips[2][MaxCtxTb][$];
    int unsigned late = 0;
    int unsigned differ = 0;
    void'($value$plusargs("passes=%d", passes));
    if (passes < 2) passes = 2;

    load_tables(test_case);
    for (int unsigned table_id = 6; table_id < NumTables; table_id++) begin
      case_table(test_case, table_id, image);
      if (table_id == 6)
        foreach (image[entry]) for (int w = 0; w < 32; w++) image[entry][w] ^= 32'h3F3F_3F3F;
      dma_load_image(table_id, 1, image);
    end
    desc_drain("bank 1 loads");
    apply_config(test_case);
    packets_only(stream, packets);

    for (int unsigned pass = 0; pass < passes; pass++) begin
      int unsigned bank = pass % 2;
      int unsigned next = 0;
      first_of.push_back(spec_headers.size());
      while (next < packets.size()) begin
        string where = $sformatf("relay_bank pass %0d batch %0d", pass, batches++);
        desc_push(DescSwap, 0, bank, AllContexts);
        desc_drain(where);
        struct_update_begin();
        spec_send_held(packets, next);
        wait_seq(where);
        $display("[%0d] %s: %0d windows formed on bank %0d, swap to bank %0d", control.cycle, where,
                 lbvm_outstanding(-1), bank, 1 - bank);
        desc_push(DescSwap, 0, 1 - bank, AllContexts);
        desc_drain(where);
        struct_update_end();
        wait_results(where);
      end
      if (pass < 2)
        for (int unsigned k = first_of[pass]; k < spec_headers.size(); k++) begin
          headers[pass][spec_headers[k][2:0]].push_back(spec_headers[k]);
          flips[pass][spec_headers[k][2:0]].push_back(spec_flips[k]);
        end
    end

    // The same windows on either bank
    for (int ctx = 0; ctx < int'(MaxCtxTb); ctx++) begin
      if (headers[0][ctx].size() != headers[1][ctx].size()) begin
        control.fail($sformatf("relay_bank: context %0d gave %0d and %0d results in the first two passes", ctx,
                               headers[0][ctx].size(), headers[1][ctx].size()));
        continue;
      end
      foreach (headers[0][ctx][k]) begin
        logic [63:0] on_zero = headers[0][ctx][k];
        logic [63:0] on_one = headers[1][ctx][k];
        if (on_zero[18:16] < 2 && on_one[18:16] < 2) continue;
        late++;
        if (on_zero[47:0] != on_one[47:0] || flips[0][ctx][k] != flips[1][ctx][k]) differ++;
      end
    end
    $display("relay_bank: %0d windows ran a leg after leg 0, %0d of them decode differently on the two banks",
             late, differ);
    if (differ == 0) control.fail("relay_bank: no window with later legs tells the banks apart");
  endtask

  // WINDOWS FORMED BEFORE A SWAP
  // Bank 1 holds the case's banked tables with the idle ticks and transports
  // of every schedule entry, every PWL and heating LLR and every gamma
  // changed. Each experiment of context 0 first runs on bank 0 and on bank 1
  // with the results flowing, and at least one window must differ between
  // the two. Then, with the result sink held, experiment e is streamed whole
  // on bank e mod 2, and SwapFormedWait cycles after its last tlast SEQ must
  // count every window of it. A window is formed once its rounds are in the
  // ring, which no held result delays, but the specification gives no bound
  // on the cycles to its sequence number, so the test takes this one. The
  // model is then told that every window is formed, the swap to the other
  // bank is pushed and drained, and the sink is released. Every window must
  // come back as decoded on its old bank.
  localparam int unsigned SwapFormedWait = 3000;

  task automatic test_swap_formed(tb_case test_case, tb_item stream[$]);
    int unsigned ctx = 0;
    packet_list_t experiments[$];
    table_image_t image;
    logic [63:0] headers[2][2][$];  // experiment, bank
    logic [63:0] flips[2][2][$];
    int unsigned differ = 0;
    int unsigned wrong = 0;

    load_tables(test_case);
    for (int unsigned table_id = 6; table_id < NumTables; table_id++) begin
      case_table(test_case, table_id, image);
      case (table_id)
        6: foreach (image[entry]) for (int w = 0; w < 32; w++) image[entry][w] ^= 32'h0505_0505;
        7: foreach (image[entry]) image[entry][0] ^= 32'h0003_0155;
        9, 10: foreach (image[entry]) image[entry][0] ^= 32'h0000_0018;
        default: ;
      endcase
      dma_load_image(table_id, 1, image);
    end
    desc_drain("bank 1 loads");
    apply_config(test_case);
    experiments_of(stream, ctx, experiments);
    if (experiments.size() < 2) $fatal(1, "swap_formed: context %0d has %0d experiments, 2 needed", ctx,
                                       experiments.size());

    // Each experiment on both banks
    for (int unsigned e = 0; e < 2; e++)
      for (int unsigned bank = 0; bank < 2; bank++) begin
        int unsigned first = spec_headers.size();
        desc_push(DescSwap, 0, bank, 1 << ctx);
        desc_drain($sformatf("swap_formed: experiment %0d on bank %0d", e, bank));
        run_stream(experiments[e]);
        wait_results($sformatf("swap_formed: experiment %0d on bank %0d", e, bank));
        for (int unsigned k = first; k < spec_headers.size(); k++) begin
          headers[e][bank].push_back(spec_headers[k]);
          flips[e][bank].push_back(spec_flips[k]);
        end
      end
    for (int unsigned e = 0; e < 2; e++) begin
      int unsigned count = 0;
      foreach (headers[e][0][k])
        if (headers[e][0][k][47:0] != headers[e][1][k][47:0] || flips[e][0][k] != flips[e][1][k]) count++;
      $display("swap_formed: experiment %0d, %0d of %0d windows decode differently on the two banks", e, count,
               headers[e][0].size());
      differ += count;
    end
    if (differ == 0) control.fail("swap_formed: no window tells the banks apart");

    // Swap after the windows are formed
    for (int unsigned e = 0; e < 2 && !control.stop; e++) begin
      string where = $sformatf("swap_formed experiment %0d", e);
      int unsigned bank = e % 2;
      int unsigned seq_before;
      int unsigned value;
      int unsigned first;

      desc_push(DescSwap, 0, bank, 1 << ctx);
      desc_drain(where);
      seq_before = lbvm_ctx_seq(ctx);
      first = spec_headers.size();
      res_sink.always_ready = 0;
      res_sink.ready_percent = 0;
      run_stream(experiments[e]);
      repeat (SwapFormedWait) @(posedge clk);

      host.read(ctx_reg(ctx, CtxSeq), value);
      $display("[%0d] %s: SEQ %h %0d cycles after the last tlast, %0d windows formed before it, %0d rounds sent",
               control.cycle, where, value, SwapFormedWait, (value - seq_before) & 'hFFFF, experiments[e].size());
      if (value[15:0] != 16'(lbvm_ctx_seq(ctx)) || (value - seq_before) % 'h10000 != experiments[e].size())
        control.fail($sformatf("%s: SEQ reads %h %0d cycles after the last tlast of %0d rounds, %h expected",
                               where, value[15:0], SwapFormedWait, experiments[e].size(), lbvm_ctx_seq(ctx)));

      // The read ends on the monitor's edge, which tells the model the SEQ
      // value read. One edge later it is told of every window instead.
      @(posedge clk);
      lbvm_seq_seen(int'(ctx), lbvm_ctx_seq(ctx));
      desc_push(DescSwap, 0, 1 - bank, 1 << ctx);
      desc_drain(where);
      res_sink.ready_percent = 80;
      wait_results(where);

      for (int unsigned k = first; k < spec_headers.size(); k++) begin
        int unsigned window = k - first;
        int on_bank = -1;
        for (int b = 0; b < 2; b++)
          if (window < headers[e][b].size() && spec_headers[k][47:0] == headers[e][b][window][47:0] &&
              spec_flips[k] == flips[e][b][window] && on_bank != int'(bank))
            on_bank = b;
        if (on_bank != int'(bank)) begin
          wrong++;
          $display("%s: window %0d (win_seq %0d) %s", where, window, spec_headers[k][63:48],
                   on_bank < 0 ? "matches neither bank" : $sformatf("decoded on bank %0d", on_bank));
        end
      end
    end
    check_registers("after the swaps");
    if (wrong != 0) control.fail($sformatf("swap_formed: %0d windows formed before a swap did not keep their bank",
                                           wrong));
  endtask

  // ENABLE CLEARED WITH WINDOWS IN FLIGHT
  // The head of the stream forms its windows while admission is held. Once
  // admission is released and RECORDS shows the first decode, every enabled
  // context is disabled by a CFG0 write that keeps its other fields. Every
  // formed window must still give exactly one result, in its context's order,
  // and the model takes a normal or an aborted result from each. The window
  // whose records were seen was offered before the clear and must come back
  // normal, and at least one must come back aborted. The contexts are then
  // enabled again, one context is disabled and enabled again in the middle of
  // the running stream, and the whole stream runs at the end.
  task automatic test_enable_clear(tb_case test_case, tb_item stream[$]);
    tb_item packets[$];
    tb_item head[$];
    tb_item tail[$];
    int unsigned contexts[$];
    int unsigned first;
    int unsigned formed;
    int unsigned aborted = 0;
    int unsigned percent = 40;
    void'($value$plusargs("clear_percent=%d", percent));

    load_tables(test_case);
    apply_config(test_case);
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) if (test_case.enabled(ctx)) contexts.push_back(ctx);
    packets_only(stream, packets);
    split_stream(packets, percent, head, tail);

    // Windows held, then the clear after the first records. A context stops
    // at its second waiting window, as in spec_send_held.
    struct_update_begin();
    foreach (head[i]) begin
      tb_item one[$];
      if (lbvm_outstanding(head[i].ctx()) >= 2) continue;
      one.push_back(head[i]);
      run_stream(one);
    end
    wait_seq("enable_clear head");
    formed = lbvm_outstanding(-1);
    first = spec_headers.size();
    struct_update_end();
    spec_wait_records("enable_clear");
    foreach (contexts[k])
      host.write(ctx_reg(contexts[k], CtxCfg0), case_cfg(test_case, ctx_reg(contexts[k], CtxCfg0)) & ~32'd1);
    wait_results("enable_clear");
    for (int unsigned k = first; k < spec_headers.size(); k++) aborted += spec_headers[k][5];
    $display("[%0d] enable_clear: %0d windows formed, %0d results, %0d aborted", control.cycle, formed,
             spec_headers.size() - first, aborted);
    if (formed < 2) control.fail($sformatf("enable_clear: only %0d windows were in flight", formed));
    if (aborted == 0) control.fail("enable_clear: no window came back aborted");
    if (aborted == spec_headers.size() - first)
      control.fail("enable_clear: the window whose records were issued came back aborted");
    check_registers("contexts disabled");

    // One context cleared and set again under traffic
    enable_contexts(test_case);
    begin
      longint unsigned total = 0;
      longint unsigned stop_at;
      int unsigned ctx = contexts[test_random.range(0, contexts.size() - 1)];
      foreach (packets[i]) total += packets[i].data.size();
      stop_at = syn_beats + longint'(test_random.range(int'(total / 4), int'(total * 3 / 4)));
      stream_running = 1;
      fork
        run_stream(packets);
      join_none
      while (stream_running && syn_beats < stop_at) @(posedge clk);
      $display("[%0d] enable_clear: context %0d disabled under traffic", control.cycle, ctx);
      host.write(ctx_reg(ctx, CtxCfg0), case_cfg(test_case, ctx_reg(ctx, CtxCfg0)) & ~32'd1);
      repeat (test_random.range(20, 300)) @(posedge clk);
      host.write(ctx_reg(ctx, CtxCfg0), case_cfg(test_case, ctx_reg(ctx, CtxCfg0)));
      wait (!stream_running);
      wait_results("enable_clear under traffic");
    end
    run_stream(stream);
  endtask

  // NORMALIZATION ACROSS ALPHA_BETA
  // The stream runs once for each value, each written while nothing is in
  // flight: alpha 31 (the normalized magnitude saturates at 127 from 66 up),
  // alpha 0 (every check message zero), beta 15 with alpha 16, all ones (the
  // reserved bits read back as zero) and a middle value.
  task automatic test_alpha_beta(tb_case test_case, tb_item stream[$]);
    int unsigned values[5] = '{32'h0000_001F, 32'h0000_0F00, 32'h0000_0F10, 32'hFFFF_FFFF, 32'h0000_0713};
    load_tables(test_case);
    apply_config(test_case);
    foreach (values[i]) begin
      string where = $sformatf("alpha_beta %h", values[i]);
      host.write(RegAlphaBeta, values[i]);
      check_registers(where);
      run_stream(stream);
      wait_results(where);
      wait_seq(where);
    end
  endtask

  // TABLE WINDOW WRITES THAT STORE NOTHING
  // After the case's tables, with the grant held: TBL_DATA writes to unknown
  // table ids and to word indices past the entry (both ignored, TBL_WORD and
  // TBL_ENTRY held), then spoiled words of a graph record, a template, a
  // mechanism list and a leg that stop one word short of the entry, so none
  // is stored. Registers are then written through unaligned addresses
  // and partial byte strobes, which the block must take as whole words. The
  // stream must decode on the case's own tables.
  task automatic test_table_window(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    int unsigned spoiled[4] = '{0, 1, 2, 6};
    load_tables(test_case);
    struct_update_begin();

    // Unknown ids and words past the entry
    for (int unsigned table_id = NumTables; table_id < 32; table_id += 3) begin
      host.write(RegTblSel, table_id | (table_id[0] << 8));
      host.write(RegTblEntry, table_id);
      host.write(RegTblWord, 0);
      host.write(RegTblData, 32'(test_random.next()));
      check_registers($sformatf("TBL_DATA to table %0d", table_id));
    end
    for (int unsigned table_id = 0; table_id < NumTables; table_id++) begin
      host.write(RegTblSel, table_id);
      host.write(RegTblEntry, 1);
      host.write(RegTblWord, table_words(table_id) + test_random.range(0, 127 - table_words(table_id)));
      host.write(RegTblData, 32'(test_random.next()));
      check_registers($sformatf("TBL_DATA past the words of table %0d", table_id));
    end

    // Entries left short of their last word
    foreach (spoiled[k]) begin
      int unsigned table_id = spoiled[k];
      int unsigned entry;
      case_table(test_case, table_id, image);
      if (!image.first(entry)) $fatal(1, "table_window: the case writes no entry of table %0d", table_id);
      host.write(RegTblSel, table_id);
      host.write(RegTblEntry, entry);
      host.write(RegTblWord, 0);
      for (int unsigned w = 0; w + 1 < table_words(table_id); w++)
        host.write(RegTblData, image[entry][w] ^ 32'h0000_0FF0);
      check_registers($sformatf("table %0d entry %0d left short", table_id, entry));
    end
    struct_update_end();

    // Unaligned addresses and byte strobes
    host.write(RegAlphaBeta | 3, 32'h0000_0A1F, 1, 4'h1);
    host.write(RegPwlShift | 1, 32'h0000_0003, 1, 4'h2);
    host.write(RegIrqEnable | 2, 32'h0000_00FF, 1, 4'h0);
    check_registers("unaligned writes with byte strobes");

    apply_config(test_case);
    run_stream(stream);
  endtask

  // PRIOR READS THAT NO RESULT DEPENDS ON
  // The final round of every experiment names schedule SkipSchedule, which no
  // other round uses, and its directory entry and ion slot words are stored
  // with bad parity. With +skip=empty the experiment-end positions of interior
  // rounds (2 and 11) map to template SkipTemplate, which has no words, records
  // or rows, so no window reads those words. With +skip=over the window-start
  // position of even rounds (3) maps to a template of as many words as the
  // build holds, with mechanism lists of its own that name no mechanism.
  // Every window after an experiment's first then passes the prior buffer,
  // and its rounds from 2 on lie beyond a full buffer, so the final round's
  // schedule is not read. With +skip=control the maps are kept and the same
  // words are read, which shows that the flips are live. With +skip=over and
  // +skip_mech_flip the first mechanism list entry of the oversized template
  // is stored bad too. It lies below the build's words, so every window past
  // the buffer reads it and must come back with parity_error set.
  localparam int unsigned SkipTemplate = 15;
  localparam int unsigned SkipSchedule = 77;
  localparam int unsigned SkipFirst = 60000;  // ion slots no case schedule reaches
  localparam int unsigned SkipSlots = 3;
  localparam int unsigned SkipColumns = 1024;  // mechanism entries of the oversized template

  function automatic void add_table_word(tb_case test_case, int unsigned table_id, int unsigned entry,
                                         int unsigned word, int unsigned data);
    test_case.tbl_id.push_back(table_id);
    test_case.tbl_entry.push_back(entry);
    test_case.tbl_word.push_back(word);
    test_case.tbl_data.push_back(data);
  endfunction

  function automatic int unsigned with_nibble(int unsigned value, int unsigned index, int unsigned nibble);
    return (value & ~(32'hF << (4 * index))) | (nibble << (4 * index));
  endfunction

  task automatic test_prior_skip(tb_case test_case, tb_item stream[$]);
    string skip = "empty";
    string expect_reads = "none";
    int expect_count = -1;
    int unsigned enable;
    int unsigned finals = 0;
    tb_item edited[$];
    parity_flip_t flip;
    void'($value$plusargs("skip=%s", skip));
    void'($value$plusargs("parity_expect=%s", expect_reads));
    void'($value$plusargs("parity_count=%d", expect_count));

    // Schedule of the final rounds and its words
    foreach (stream[i]) begin
      tb_item item = stream[i];
      if (item.is_packet()) begin
        if (item.data[0][15:8] == 8'(SkipSchedule))
          $fatal(1, "prior_skip: the case already uses schedule %0d", SkipSchedule);
        if (item.final_round()) begin
          item = item.copy();
          item.data[0][15:8] = 8'(SkipSchedule);
          finals++;
        end
      end
      edited.push_back(item);
    end
    if (finals == 0) $fatal(1, "prior_skip: the case has no final round");
    add_table_word(test_case, 8, SkipSchedule, 0, SkipFirst | (SkipSlots << 16));
    for (int unsigned slot = 0; slot < SkipSlots; slot++)
      add_table_word(test_case, 7, SkipFirst + slot, 0, ((slot + 2) << 16) | (150 * slot + 40));

    // Templates that keep the final rounds from being read
    case (skip)
      "empty": begin
        add_table_word(test_case, 1, SkipTemplate, 0, 0);
        add_table_word(test_case, 1, SkipTemplate, 1, 0);
        foreach (test_case.cfg_addr[i])
          for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
            if (test_case.cfg_addr[i] == ctx_reg(ctx, CtxPosMap0))
              test_case.cfg_data[i] = with_nibble(test_case.cfg_data[i], 2, SkipTemplate);
            if (test_case.cfg_addr[i] == ctx_reg(ctx, CtxPosMap1))
              test_case.cfg_data[i] = with_nibble(test_case.cfg_data[i], 3, SkipTemplate);
          end
      end
      "over": begin
        add_table_word(test_case, 1, SkipTemplate, 0, SlotWords << 20);
        add_table_word(test_case, 1, SkipTemplate, 1, SkipColumns << 17);
        for (int unsigned entry = SkipColumns; entry < SkipColumns + 128 * SlotWords; entry++) begin
          add_table_word(test_case, 2, entry, 0, 0);
          add_table_word(test_case, 2, entry, 1, 0);
        end
        foreach (test_case.cfg_addr[i])
          for (int unsigned ctx = 0; ctx < NumCtx; ctx++)
            if (test_case.cfg_addr[i] == ctx_reg(ctx, CtxPosMap0))
              test_case.cfg_data[i] = with_nibble(test_case.cfg_data[i], 3, SkipTemplate);
      end
      "control": ;
      default: $fatal(1, "prior_skip: unknown +skip=%s", skip);
    endcase

    flip.table_id = 8;
    flip.bank = 0;
    flip.entry = SkipSchedule;
    flip.word = 0;
    parity_arm(flip);
    for (int unsigned slot = 0; slot < SkipSlots; slot++) begin
      flip.table_id = 7;
      flip.entry = SkipFirst + slot;
      parity_arm(flip);
    end
    if ($test$plusargs("skip_mech_flip")) begin
      if (skip != "over") $fatal(1, "prior_skip: +skip_mech_flip needs +skip=over");
      flip.table_id = 2;
      flip.entry = SkipColumns;
      parity_arm(flip);
    end

    load_tables(test_case);
    parity_flips_taken("table load");
    host.read(RegIrqEnable, enable);
    host.write(RegIrqEnable, enable | IrqParityError);
    apply_config(test_case);
    $display("[%0d] prior_skip %s: %0d final rounds on schedule %0d", control.cycle, skip, finals,
             SkipSchedule);
    run_stream(edited);
    parity_check("end of stream", expect_reads, expect_count);
  endtask
