  // RACES AT THE HOST PORTS
  import "DPI-C" function void lbvm_swap_summary(
    output int old_bank,
    output int new_bank,
    output int either
  );
  import "DPI-C" function int lbvm_abort_unread(
    int ctx,
    int seq
  );

  function automatic bit race_test(string name);
    return name inside {"window_race", "swap_race", "struct_fall", "abort_fill"};
  endfunction

  task automatic run_race_test(tb_case test_case, tb_item stream[$]);
    case (test_name)
      "window_race": test_window_race(test_case, stream);
      "swap_race": test_swap_race(test_case, stream);
      "struct_fall": test_struct_fall(test_case, stream);
      "abort_fill": test_abort_fill(test_case, stream);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // HELD LOADS
  // The memory stops returning beats once a load has taken the given number,
  // so the load certainly runs until the test lets it go on. A beat already
  // offered is still taken, so the test waits a few cycles after the stop.
  int unsigned data_percent_saved;

  task automatic hold_load(string where, longint unsigned beats_before, int unsigned beats,
                           int unsigned load_beats);
    longint unsigned since = control.cycle;
    if (memory.no_gaps) $fatal(1, "%s: a held load needs gaps in the memory", where);
    while (memory.beats_taken - beats_before < beats || memory.outstanding == 0) begin
      @(posedge clk);
      if (control.cycle - since > stall_cycles) begin
        control.fail($sformatf("%s: the load never reached beat %0d", where, beats));
        $fatal(1, "hang");
      end
    end
    data_percent_saved = memory.data_percent;
    memory.data_percent = 0;
    repeat (8) @(posedge clk);
    if (memory.beats_taken - beats_before >= load_beats)
      control.fail($sformatf("%s: the load ended before it was held", where));
    $display("[%0d] %s: load held after %0d of %0d beats", control.cycle, where,
             memory.beats_taken - beats_before, load_beats);
  endtask

  task automatic release_load(string where, longint unsigned beats_before, int unsigned load_beats);
    if (memory.beats_taken - beats_before >= load_beats)
      control.fail($sformatf("%s: the held load ended before its release", where));
    memory.data_percent = data_percent_saved;
  endtask

  // The model must predict GSTATUS while the load is held, and the read must
  // show the grant bit the specification gives.
  task automatic check_held(string where, bit grant);
    int unsigned expected;
    int unsigned value;
    if (lbvm_reg_predict(RegGstatus, expected) == 0) begin
      control.fail($sformatf("%s: the model does not predict GSTATUS while a load is held", where));
      return;
    end
    host.read(RegGstatus, value);
    if (value != expected || value[0] != grant || !value[1])
      control.fail($sformatf("%s: GSTATUS %h, model %h, grant %0d expected with a load running", where,
                             value, expected, grant));
    check_registers(where);
  endtask

  // Window writes of whole entries from the given entry on
  task automatic window_write(int unsigned table_id, int unsigned bank, int unsigned first,
                              table_image_t image);
    int unsigned next = first;
    host.write(RegTblSel, table_id | (bank << 8));
    host.write(RegTblEntry, first);
    host.write(RegTblWord, 0);
    foreach (image[entry]) begin
      if (entry < first) continue;
      if (entry != next) begin
        host.write(RegTblEntry, entry);
        host.write(RegTblWord, 0);
      end
      begin
        entry_words_t data = image[entry];
        foreach (data[w]) host.write(RegTblData, data[w]);
      end
      next = entry + 1;
    end
  endtask

  function automatic void changed_image(tb_case test_case, int unsigned table_id,
                                        ref table_image_t image);
    case_table(test_case, table_id, image);
    if (table_id == 9 || table_id == 10)
      foreach (image[entry]) image[entry][0] = image[entry][0] ^ 32'h0000_0018;
    if (table_id == 6)
      foreach (image[entry]) for (int w = 0; w < 32; w++) image[entry][w] ^= 32'h0101_0101;
  endfunction

  // TBL_DATA AGAINST A RUNNING LOAD
  // Bank 1 holds the changed tables. A load of the changed leg table into
  // bank 1 is held after its first two entries, and the window writes bank
  // 0's words over leg entry 0 and over every PWL and heating entry of bank
  // 1. The load owns the table bus, so every write is dropped with
  // table_refused while TBL_ENTRY and TBL_WORD advance. The stream then runs
  // on bank 1, whose windows would differ wherever a write had been taken.
  task automatic test_window_race(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    int unsigned words[$];
    longint unsigned addr;
    longint unsigned beats_before;
    int unsigned load_beats;

    memory.set_gaps(70, 70);
    load_tables(test_case);
    load_changed_bank(test_case, 1);
    apply_config(test_case);
    clear_irq();

    changed_image(test_case, 6, image);
    image_words(image, 6, 0, 5, words);
    load_beats = (words.size() + 3) / 4;
    addr = place(4 * words.size());
    beats_before = memory.beats_taken;
    foreach (words[k]) memory.store(addr + 4 * k, words[k]);
    desc_push(DescLoad, 6, 1, 0, 0, 5, 32'(addr));
    hold_load("leg load", beats_before, (2 * 33 + 3) / 4 + 1, load_beats);
    check_held("leg load held", 0);

    case_table(test_case, 6, image);
    image.delete(1);
    image.delete(2);
    image.delete(3);
    image.delete(4);
    window_write(6, 1, 0, image);
    case_table(test_case, 9, image);
    window_write(9, 1, 0, image);
    case_table(test_case, 10, image);
    window_write(10, 1, 0, image);
    check_held("after the window writes", 0);

    release_load("leg load", beats_before, load_beats);
    desc_drain("leg load after the window writes");
    check_irq_bit("window writes during the load", IrqTableRefused, 1);
    check_registers("after the held load");
    clear_irq();

    // A write once the load is seen to complete is taken.
    changed_image(test_case, 9, image);
    window_write(9, 1, 0, image);
    check_irq_bit("window write after the load", IrqTableRefused, 0);

    desc_push(DescSwap, 0, 1, AllContexts);
    desc_drain("swap to bank 1");
    check_registers("on bank 1");
    run_stream(stream);
  endtask

  // SWAP AGAINST THE FORMING OF WINDOWS
  // Every round packet is a one-round experiment, so every window ends its
  // experiment and none carries into another. Bank 1 holds the case's tables
  // with every PWL and heating LLR at zero and every gamma at -0.5, so most
  // windows decode differently on it. Gamma acts from a window's second
  // iteration, so it also tells the banks apart on a case with static priors.
  // The swap to bank 1 is pushed while the stream runs, just after SEQ is
  // read for every context, and GSTATUS is read from a random 2,000 to 5,000
  // cycles later until the swap's completion shows.
  // Windows that the SEQ reads show formed keep bank 0, and windows whose
  // last round arrives after the completion is seen take bank 1. The block
  // forms a window some cycles after its last round, so the model decodes
  // every other window held while the swap may run on both banks: each must
  // match one of them, and once a window of a context comes back on bank 1
  // no later window of it may come back on bank 0.
  localparam int unsigned SwapGamma = 32'h3030_3030;  // gamma -16/32 for four banks

  task automatic test_swap_race(tb_case test_case, tb_item stream[$]);
    tb_item sent[$];
    longint unsigned total = 0;
    int unsigned status;
    int old_bank;
    int new_bank;
    int either;
    longint unsigned since;

    load_tables(test_case);
    for (int unsigned table_id = 6; table_id < NumTables; table_id++) begin
      table_image_t image;
      case_table(test_case, table_id, image);
      if (table_id == 9 || table_id == 10) foreach (image[entry]) image[entry][0] = 0;
      if (table_id == 6)
        foreach (image[entry]) for (int w = 0; w < 32; w++) image[entry][w] = SwapGamma;
      window_write(table_id, 1, 0, image);
    end
    apply_config(test_case);

    foreach (stream[i]) begin
      tb_item packet;
      if (!stream[i].is_packet()) continue;
      packet = stream[i].copy();
      packet.data[0] = hdr_with_round(packet.data[0], 0) | 64'h18;
      sent.push_back(packet);
    end

    foreach (sent[i]) total += sent[i].data.size();
    stream_running = 1;
    fork
      run_stream(sent);
    join_none
    while (stream_running && syn_beats < total / 3) @(posedge clk);
    for (int ctx = 0; ctx < int'(NumCtx); ctx++) begin
      int unsigned value;
      host.read(ctx_reg(ctx, CtxSeq), value);
      $display("[%0d] context %0d SEQ %h before the swap", control.cycle, ctx, value);
    end
    $display("[%0d] swap pushed after %0d beats", control.cycle, syn_beats);
    desc_push(DescSwap, 0, 1, AllContexts);
    repeat (test_random.range(2000, 5000)) @(posedge clk);
    since = control.cycle;
    forever begin
      read_gstatus(status);
      if (control.stop || lbvm_desc_waiting() == 0) break;
      if (control.cycle - since > stall_cycles) begin
        control.fail("swap_race: the swap never completed");
        $fatal(1, "hang");
      end
    end
    $display("[%0d] swap seen complete after %0d beats", control.cycle, syn_beats);
    wait (!stream_running);
    wait_results("swap race");
    desc_drain("swap race");
    check_registers("after the swap race");

    lbvm_swap_summary(old_bank, new_bank, either);
    $display("swap_race: windows the swap may have met: %0d on bank 0, %0d on bank 1, %0d the same on both",
             old_bank, new_bank, either);
    if (old_bank + new_bank == 0) control.fail("swap_race: no window the swap may have met told the banks apart");
  endtask

  // One load of a structural table over its case entries, with every
  // entry's first word changed
  task automatic spoiled_load(tb_case test_case, int unsigned table_id);
    table_image_t image;
    int unsigned words[$];
    int unsigned first = '1;
    int unsigned last = 0;
    longint unsigned addr;
    case_table(test_case, table_id, image);
    foreach (image[entry]) begin
      if (entry < first) first = entry;
      last = entry;
    end
    image_words(image, table_id, first, last - first + 1, words);
    for (int unsigned k = 0; k < words.size(); k += table_words(table_id)) words[k] ^= 32'h0000_0101;
    dma_load(table_id, 0, first, words, addr);
  endtask

  // STRUCT_UPDATE CLEARED DURING A STRUCTURAL LOAD
  // First the graph records are spoiled by a load and loaded again, that
  // load is held, a spoiled observable list load is pushed behind it, and
  // the request is cleared. The grant holds until the held load ends, and
  // the load behind it starts without the grant and is refused. Then a
  // banked load is held with a spoiled mechanism list load behind it, and
  // the clear ends the grant at once. The stream runs on the tables the
  // specification leaves, so a refused load taken, or a load cut at the
  // clear, shows in the results.
  task automatic test_struct_fall(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    int unsigned words[$];
    longint unsigned addr;
    longint unsigned beats_before;
    int unsigned load_beats;
    int unsigned ctrl;

    memory.set_gaps(70, 70);
    load_tables(test_case);
    apply_config(test_case);
    clear_irq();

    // A structural load running, one waiting
    struct_update_begin();
    case_table(test_case, 0, image);
    image_words(image, 0, 0, NumRecords, words);
    foreach (words[k]) words[k] ^= 32'h5A5A_5A5A;
    dma_load_at(0, 0, 0, words, place(4 * words.size()));
    desc_drain("spoiled graph records");
    image_words(image, 0, 0, NumRecords, words);
    load_beats = (words.size() + 3) / 4;
    beats_before = memory.beats_taken;
    dma_load_at(0, 0, 0, words, place(4 * words.size()));
    hold_load("graph record load", beats_before, load_beats / 4, load_beats);
    spoiled_load(test_case, 4);
    check_held("structural load held, one behind it", 1);
    void'(lbvm_reg_predict(RegCtrl, ctrl));
    host.write(RegCtrl, ctrl & ~32'd2);
    check_held("struct_update cleared during the structural load", 1);
    release_load("graph record load", beats_before, load_beats);
    desc_drain("structural load after the clear");
    check_irq_bit("structural load behind the clear", IrqTableRefused, 1);
    check_registers("after the grant ended with its load");
    clear_irq();

    // A banked load running, a structural one waiting
    struct_update_begin();
    case_table(test_case, 6, image);
    image_words(image, 6, 0, 5, words);
    load_beats = (words.size() + 3) / 4;
    beats_before = memory.beats_taken;
    dma_load_at(6, 1, 0, words, place(4 * words.size()));
    hold_load("leg load", beats_before, 2, load_beats);
    spoiled_load(test_case, 2);
    check_held("banked load held, a structural one behind it", 1);
    void'(lbvm_reg_predict(RegCtrl, ctrl));
    host.write(RegCtrl, ctrl & ~32'd2);
    check_held("struct_update cleared during the banked load", 0);
    release_load("leg load", beats_before, load_beats);
    desc_drain("loads after the clear");
    check_irq_bit("structural load after the clear", IrqTableRefused, 1);
    clear_irq();

    // Outside the grant a structural window write is refused again.
    host.write(RegTblSel, 4);
    host.write(RegTblEntry, 0);
    host.write(RegTblWord, 0);
    host.write(RegTblData, 0);
    check_irq_bit("structural window write after the grant", IrqTableRefused, 1);
    check_registers("before the stream");
    clear_irq();
    run_stream(stream);
  endtask

  // ABORT AGAINST THE HEAD FILL OF A WINDOW STOPPED BY A GRAPH ERROR
  // The first record of the window-start template of context 3 gets a bank
  // entry one round back, so window 1 of every experiment stops before its
  // first group issues. Each placement sends rounds 0 to 5 of an experiment
  // (windows 0 and 1) and writes CMD.abort some cycles after an event of
  // window 0: RECORDS first growing, RECORDS unchanged for 40 cycles, or the
  // first beat of its result. Window 1 reads the detectors of its first
  // rounds only after window 0's carry, so where RECORDS, IDLE_CARRY or
  // IDLE_INGEST still grows after the abort window 1 must come back aborted.
  localparam int unsigned FillCtx = 3;
  localparam int unsigned RegRecords = 'h04C;
  localparam int unsigned RegIdleIngest = 'h05C;
  localparam int unsigned RegIdleCarry = 'h060;

  typedef enum {
    FillGrown,
    FillIssued,
    FillResult
  } fill_event_e;

  task automatic first_group_error(tb_case test_case, int unsigned ctx);
    table_image_t directory;
    table_image_t records;
    table_image_t edited;
    int unsigned posmap = 0;
    int unsigned template_id;
    int unsigned first_record;
    entry_words_t words;
    int bank = -1;

    foreach (test_case.cfg_addr[i])
      if (test_case.cfg_addr[i] == ctx_reg(ctx, CtxPosMap0)) posmap = test_case.cfg_data[i];
    template_id = (posmap >> 12) & 'hF;
    case_table(test_case, 1, directory);
    case_table(test_case, 0, records);
    first_record = directory[template_id][0] & 'h3FF;
    words = records[first_record];
    for (int b = 0; b < 128 && bank < 0; b++)
      if (((words[(11 * b + 10) / 32] >> ((11 * b + 10) % 32)) & 1) != 0) bank = b;
    if (bank < 0) $fatal(1, "abort_fill: record %0d has no valid bank entry", first_record);
    words[(11 * bank + 8) / 32] |= 32'd1 << ((11 * bank + 8) % 32);
    words[(11 * bank + 9) / 32] &= ~(32'd1 << ((11 * bank + 9) % 32));
    edited[first_record] = words;
    struct_update_begin();
    window_write(0, 0, first_record, edited);
    struct_update_end();
    $display("abort_fill: template %0d, record %0d, bank %0d now one round back", template_id,
             first_record, bank);
  endtask

  // Waits for RECORDS to grow, or to stay unchanged for the given cycles
  task automatic wait_records(fill_event_e event_kind, longint unsigned quiet);
    int unsigned earlier;
    int unsigned value;
    longint unsigned since = control.cycle;
    longint unsigned changed = control.cycle;
    host.read(RegRecords, earlier);
    forever begin
      host.read(RegRecords, value);
      if (control.stop) return;
      if (value != earlier) changed = control.cycle;
      if (event_kind == FillGrown && value != earlier) break;
      if (event_kind == FillIssued && control.cycle - changed >= quiet) break;
      earlier = value;
      if (control.cycle - since > stall_cycles) begin
        control.fail("abort_fill: RECORDS never showed the event");
        $fatal(1, "hang");
      end
    end
  endtask

  task automatic test_abort_fill(tb_case test_case, tb_item stream[$]);
    tb_item rounds[$];
    fill_event_e events[$];
    int unsigned delays[$];
    int unsigned strict = 0;
    int unsigned graph_errors = 0;
    int unsigned aborts = 0;

    load_tables(test_case);
    first_group_error(test_case, FillCtx);
    apply_config(test_case);
    foreach (stream[i]) if (stream[i].is_packet() && stream[i].ctx() == FillCtx && rounds.size() < 6)
      rounds.push_back(stream[i]);
    if (rounds.size() < 6 || !rounds[0].first_round() || rounds[5].round() != 5)
      $fatal(1, "abort_fill: context %0d has no experiment of six rounds", FillCtx);

    // Placements
    events = '{FillGrown, FillGrown, FillIssued, FillIssued, FillIssued, FillIssued, FillResult,
               FillResult, FillResult, FillResult, FillResult, FillResult, FillResult, FillResult};
    delays = '{0, 40, 0, 8, 16, 32, 0, 2, 4, 6, 8, 12, 16, 32};

    foreach (events[placement]) begin
      int window_seq;
      int unsigned records_first;
      int unsigned records_now;
      int unsigned idle_first;
      int unsigned ingest_first;
      int unsigned ingest_now;
      bit issued;
      bit waited;
      longint unsigned aborted_before = res_flags[2];
      longint unsigned graph_before = res_flags[3];
      longint unsigned beats_before = res_beats;
      int unsigned idle_carry;
      string outcome;

      run_stream(rounds);
      if (events[placement] == FillResult) wait (res_beats != beats_before || control.stop);
      else wait_records(events[placement], 40);
      repeat (delays[placement]) @(posedge clk);
      if (lbvm_outstanding(FillCtx) != 2 && events[placement] != FillResult)
        $fatal(1, "abort_fill: context %0d holds %0d windows", FillCtx, lbvm_outstanding(FillCtx));
      window_seq = lbvm_ctx_seq(FillCtx) - 1;
      host.write(ctx_reg(FillCtx, CtxCmd), 1);

      // Records issued after the abort are window 0's, so window 0's carry
      // was still to come. IDLE_CARRY or IDLE_INGEST counting after the
      // abort means window 1 still waited for that carry or for its
      // detectors. Either way window 1 had not read them when the abort came.
      host.read(RegRecords, records_first);
      host.read(RegIdleCarry, idle_first);
      host.read(RegIdleIngest, ingest_first);
      issued = 0;
      waited = 0;
      for (int n = 0; n < 8; n++) begin
        host.read(RegRecords, records_now);
        host.read(RegIdleCarry, idle_carry);
        host.read(RegIdleIngest, ingest_now);
        issued |= records_now != records_first;
        waited |= idle_carry != idle_first || ingest_now != ingest_first;
      end
      if (issued || waited) begin
        if (lbvm_abort_unread(FillCtx, window_seq) == 0)
          control.fail($sformatf("abort_fill: the model holds no window %0d of context %0d", window_seq,
                                 FillCtx));
        strict++;
      end
      wait_results($sformatf("abort_fill placement %0d", placement));
      if (res_flags[3] != graph_before) outcome = "graph_error";
      else if (res_flags[2] - aborted_before == 2) outcome = "aborted, window 0 too";
      else if (res_flags[2] != aborted_before) outcome = "aborted";
      else outcome = "neither";
      $display("[%0d] abort_fill: %0d cycles after %s: window 1 %s%s%s, IDLE_CARRY %0d", control.cycle,
               delays[placement], events[placement] == FillGrown ? "RECORDS grew" :
               events[placement] == FillIssued ? "RECORDS stayed 40 cycles" : "window 0's result",
               outcome, issued ? ", RECORDS grew after the abort" : "",
               waited ? ", IDLE_CARRY or IDLE_INGEST grew after the abort" : "", idle_carry);
      aborts += int'(res_flags[2] != aborted_before);
      graph_errors += int'(res_flags[3] - graph_before);
      if (control.stop) break;
    end
    check_registers("after the aborts");
    $display("abort_fill: %0d placements, %0d with window 1 seen unread after the abort, %0d %s, %0d %s",
             events.size(), strict, aborts, "aborted", graph_errors, "graph_error");
    if (strict == 0)
      control.fail("abort_fill: no abort was seen to land before window 1 read its detectors");
  endtask
