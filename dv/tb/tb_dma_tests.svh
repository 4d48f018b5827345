  // DMA TESTS
  localparam int unsigned IrqDescDone = 'h40;
  localparam int unsigned PageBeats = 256;  // 4 KB of 16-byte beats
  localparam int unsigned DescQueueDepth = 16;

  function automatic bit dma_test(string name);
    return name inside {"dma_bursts", "dma_rate", "dma_partial", "dma_queue", "dma_reset"};
  endfunction

  task automatic run_dma_test(tb_case test_case, tb_item stream[$]);
    case (test_name)
      "dma_bursts": test_dma_bursts(test_case, stream);
      "dma_rate": test_dma_rate(test_case, stream);
      "dma_partial": test_dma_partial(test_case, stream);
      "dma_queue": test_dma_queue(test_case, stream);
      "dma_reset": test_dma_reset(test_case, stream);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // SOURCE PLACEMENT
  // A load starts at the given beat of a fresh 4 KB page, so a DMA that keeps
  // to the rules splits it there and then reads whole pages.
  function automatic longint unsigned place_in_page(int unsigned bytes, int unsigned page_beat);
    longint unsigned addr = (((mem_cursor >> 12) + 1) << 12) + 16 * longint'(page_beat % PageBeats);
    mem_cursor = (addr + bytes + 15) & ~longint'(15);
    return addr;
  endfunction

  function automatic longint unsigned place_odd(int unsigned bytes);
    return place_in_page(bytes, test_random.range(1, PageBeats - 1));
  endfunction

  task automatic dma_load_at(int unsigned table_id, int unsigned bank, int unsigned first,
                             int unsigned words[$], longint unsigned addr);
    foreach (words[k]) memory.store(addr + 4 * k, words[k]);
    desc_push(DescLoad, table_id, bank, 0, first, words.size() / table_words(table_id), 32'(addr));
  endtask

  // Entries first to first + count - 1 of an image, zero where the image
  // lacks an entry
  function automatic void image_words(table_image_t image, int unsigned table_id,
                                      int unsigned first, int unsigned count,
                                      ref int unsigned words[$]);
    words.delete();
    for (int unsigned entry = first; entry < first + count; entry++) begin
      if (image.exists(entry)) words = {words, image[entry]};
      else for (int unsigned w = 0; w < table_words(table_id); w++) words.push_back(0);
    end
  endfunction

  // Beats still due after an error arrive after the completion, so the
  // count is read once no burst is outstanding.
  task automatic check_dma_beats(string where, bit since_reset = 0);
    int unsigned beats;
    longint unsigned sent;
    longint unsigned since = control.cycle;
    while (memory.outstanding > 0) begin
      @(posedge clk);
      if (control.cycle - since > stall_cycles) begin
        control.fail($sformatf("%s: bursts still outstanding after %0d cycles", where, stall_cycles));
        $fatal(1, "hang");
      end
    end
    sent = since_reset ? memory.beats_since_reset : memory.beats_taken;
    host.read(RegDmaBeats, beats);
    if (beats != 32'(sent))
      control.fail($sformatf("%s: DMA_BEATS %0d, the memory sent %0d beats", where, beats, sent));
  endtask

  task automatic check_loads_read(string where, int unsigned dropped = 0);
    if (memory.loads_unread() != dropped)
      control.fail($sformatf("%s: %0d loads not read to their end, %0d expected", where,
                             memory.loads_unread(), dropped));
  endtask

  // Every table of the case by DMA, each run of entries from an odd place in
  // a page and pushed back to back, with a drain only when the completion
  // queue is full. The schedule table is padded to 4,096 entries, so at
  // least one load spans several pages.
  int unsigned odd_pushed;

  task automatic odd_load(int unsigned table_id, int unsigned bank, int unsigned first,
                          int unsigned words[$]);
    dma_load_at(table_id, bank, first, words, place_odd(4 * words.size()));
    if (++odd_pushed % DescQueueDepth == 0) desc_drain("odd loads");
  endtask

  task automatic dma_load_case_odd(tb_case test_case, int unsigned bank);
    table_image_t image;
    odd_pushed = 0;
    struct_update_begin();
    for (int unsigned table_id = 0; table_id < NumTables; table_id++) begin
      int unsigned words[$];
      int unsigned first = 0;
      int unsigned next = '1;
      case_table(test_case, table_id, image);
      if (table_id == 7) begin
        image_words(image, 7, 0, 4096, words);
        odd_load(7, bank, 0, words);
        continue;
      end
      foreach (image[entry]) begin
        if (words.size() > 0 && entry != next) begin
          odd_load(table_id, bank, first, words);
          words.delete();
        end
        if (words.size() == 0) first = entry;
        words = {words, image[entry]};
        next = entry + 1;
      end
      if (words.size() > 0) odd_load(table_id, bank, first, words);
    end
    desc_drain("odd loads");
    struct_update_end();
    $display("[%0d] %0d loads from odd places: %0d bursts, largest %0d beats, %0d ending on a page",
             control.cycle, odd_pushed, memory.bursts, memory.largest_burst, memory.crossings_near);
  endtask

  // BURSTS
  task automatic test_dma_bursts(tb_case test_case, tb_item stream[$]);
    memory.set_gaps(50, 50);
    dma_load_case_odd(test_case, 0);
    check_loads_read("after the loads");
    check_dma_beats("after the loads");
    if (memory.crossings_near == 0) control.fail("no burst ended on a 4 KB boundary");
    check_registers("after the loads");
    apply_config(test_case);
    run_stream(stream);
  endtask

  // RATE
  // Cycles from the first arvalid of a load to irq, both sampled at the same
  // edges, with only desc_done enabled.
  bit rate_armed;
  bit rate_request_seen;
  bit rate_done_seen;
  longint unsigned rate_edges;
  longint unsigned rate_request_edge;
  longint unsigned rate_done_edge;

  always @(posedge clk) begin
    rate_edges++;
    if (rate_armed && !rate_request_seen && axi_if.arvalid) begin
      rate_request_seen = 1;
      rate_request_edge = rate_edges;
    end
    if (rate_armed && rate_request_seen && !rate_done_seen && irq) begin
      rate_done_seen = 1;
      rate_done_edge = rate_edges;
    end
  end

  task automatic timed_load(string what, int unsigned table_id, int unsigned bank,
                            int unsigned words[$]);
    longint unsigned beats = (words.size() + 3) / 4;
    longint unsigned limit = beats + 8 + memory.latency;
    longint unsigned taken_before = memory.beats_taken;
    longint unsigned since = control.cycle;
    longint unsigned addr = place_odd(4 * words.size());
    int unsigned counted;
    int unsigned after;

    host.read(RegDmaBeats, counted);
    host.write(RegIrqStatus, 'hFF);
    rate_request_seen = 0;
    rate_done_seen = 0;
    rate_armed = 1;
    dma_load_at(table_id, bank, 0, words, addr);
    while (!rate_done_seen) begin
      @(posedge clk);
      if (control.cycle - since > stall_cycles) begin
        control.fail($sformatf("%s: no completion within %0d cycles", what, stall_cycles));
        $fatal(1, "hang");
      end
    end
    rate_armed = 0;
    desc_drain(what);
    $display("[%0d] %s: %0d beats from %h, completion %0d cycles after the first arvalid (limit %0d)",
             control.cycle, what, beats, addr, rate_done_edge - rate_request_edge, limit);
    if (rate_done_edge - rate_request_edge > limit)
      control.fail($sformatf("%s: %0d beats completed %0d cycles after the first arvalid, limit %0d",
                             what, beats, rate_done_edge - rate_request_edge, limit));
    if (memory.beats_taken - taken_before != beats)
      control.fail($sformatf("%s: the memory sent %0d beats for a load of %0d", what,
                             memory.beats_taken - taken_before, beats));
    host.read(RegDmaBeats, after);
    if (after - counted != 32'(beats))
      control.fail($sformatf("%s: DMA_BEATS grew by %0d for a load of %0d beats", what,
                             after - counted, beats));
  endtask

  task automatic test_dma_rate(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    int unsigned words[$];
    memory.no_gaps = 1;
    load_tables(test_case);
    host.write(RegIrqEnable, IrqDescDone);

    struct_update_begin();
    case_table(test_case, 0, image);
    image_words(image, 0, 0, NumRecords, words);
    timed_load("graph records", 0, 0, words);
    struct_update_end();

    case_table(test_case, 7, image);
    image_words(image, 7, 0, 16384, words);
    timed_load("schedule table", 7, 0, words);

    host.write(RegIrqStatus, 'hFF);
    host.write(RegIrqEnable, 0);
    check_loads_read("after the timed loads");
    check_registers("after the timed loads");
    apply_config(test_case);
    run_stream(stream);
  endtask

  // TABLES AFTER FAILED LOADS
  // Bank 1 gets the case's banked tables with every schedule moved up by
  // ScheduleShift entries. A load of changed schedules then fails on the
  // middle beat of a 4 KB page, at a beat that splits the moved schedules,
  // and a load of changed heating LLRs fails on its last beat. The changed
  // schedules set 253 transports (past the heating load's error) wherever
  // the case moves ions, while the unchanged ones keep counts below it. A
  // clean leg table load then clears the bank's failed mark, the swap is
  // taken, and a mechanism list load that fails halfway under the grant
  // completes the mix. Every window decodes on tables that hold exactly the
  // beats before each error.
  localparam int unsigned ScheduleShift = 1024;

  // With +partial_clean each failing load is replaced by a clean load of the
  // entries its error leaves written, so the same tables are reached without
  // an error response. The swaps behind them are then taken. Adding
  // +partial_probe=<table> makes that table's load one beat longer for the
  // block while the model reads the old words there, so the test fails
  // unless no window depends on the words of the error beat.
  task automatic partial_load(int unsigned table_id, int unsigned first, int unsigned words[$],
                              int unsigned old_words[$], longint unsigned addr,
                              int unsigned error_beat, logic [1:0] resp);
    int unsigned probe = NumTables;
    int unsigned kept = 4 * error_beat;
    int unsigned loaded;
    if (!$test$plusargs("partial_clean")) begin
      memory.fail_beat(addr, error_beat, resp);
      dma_load_at(table_id, 1, first, words, addr);
      return;
    end
    void'($value$plusargs("partial_probe=%d", probe));
    loaded = probe == table_id ? kept + 4 : kept;
    if (loaded > words.size()) loaded = words.size();
    kept -= kept % table_words(table_id);
    loaded -= loaded % table_words(table_id);
    for (int unsigned k = 0; k < loaded; k++)
      if (k < kept) memory.store(addr + 4 * k, words[k]);
      else memory.store_split(addr + 4 * k, words[k], old_words[k]);
    desc_push(DescLoad, table_id, 1, 0, first, loaded / table_words(table_id), 32'(addr));
  endtask

  function automatic bit beat_unchanged(int unsigned words[$], int unsigned old_words[$],
                                        int unsigned beat);
    for (int unsigned k = 4 * beat; k < 4 * beat + 4 && k < words.size(); k++)
      if (words[k] != old_words[k]) return 0;
    return 1;
  endfunction

  task automatic test_dma_partial(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    table_image_t schedules;
    int unsigned words[$];
    int unsigned old_words[$];
    longint unsigned addr;
    int unsigned total;
    int unsigned split_entry;
    int unsigned error_beat;
    int unsigned mech_first;
    int unsigned mech_last;

    memory.set_gaps(60, 60);
    load_tables(test_case);

    // Clean bank 1 with the schedules moved
    case_table(test_case, 8, image);
    foreach (image[entry]) image[entry][0] = image[entry][0] + ScheduleShift;
    dma_load_image(8, 1, image);
    case_table(test_case, 7, schedules);
    total = 0;
    foreach (schedules[entry]) if (entry + 1 > total) total = entry + 1;
    image_words(schedules, 7, 0, total, words);
    dma_load_at(7, 1, ScheduleShift, words, place_odd(4 * words.size()));
    for (int unsigned table_id = 9; table_id <= 10; table_id++) begin
      case_table(test_case, table_id, image);
      dma_load_image(table_id, 1, image);
    end
    case_table(test_case, 6, image);
    dma_load_image(6, 1, image);
    desc_drain("clean bank 1");

    // Changed schedules, failing in the middle of a page burst. The split
    // falls inside the moved schedules, rounded to a beat.
    split_entry = (ScheduleShift + total / 2) & ~32'd3;
    error_beat = split_entry / 4;
    words.delete();
    old_words.delete();
    for (int unsigned entry = 0; entry < ScheduleShift + 2 * total; entry++) begin
      int unsigned case_entry = entry - ScheduleShift;
      int unsigned value = 32'(test_random.next()) & 'hFF_FFFF;
      int unsigned old_value = 0;
      if (entry >= ScheduleShift && schedules.exists(case_entry)) begin
        int unsigned ticks = schedules[case_entry][0] & 'hFFFF;
        int unsigned moves = (schedules[case_entry][0] >> 16) & 'hFF;
        value = ((ticks * 3 + 500) & 'hFFFF) | ((moves != 0 ? 253 : 0) << 16);
        old_value = schedules[case_entry][0];
      end
      words.push_back(value);
      old_words.push_back(old_value);
    end
    if (words.size() / 4 < error_beat + PageBeats / 2)
      $fatal(1, "dma_partial: the schedule load is too short for its error beat");
    addr = place_in_page(4 * words.size(), PageBeats / 2 - error_beat % PageBeats + PageBeats);
    partial_load(7, 0, words, old_words, addr, error_beat, 2'b10);
    desc_push(DescSwap, 0, 1, AllContexts);
    desc_drain("schedules failing in mid-burst");
    check_registers("after the failed schedule load and its swap");
    clear_irq();

    // Changed heating LLRs, failing on the last beat
    case_table(test_case, 10, image);
    image_words(image, 10, 0, 256, words);
    old_words = words;
    foreach (words[k]) words[k] ^= 32'h0000_0058;
    addr = place_odd(4 * words.size());
    partial_load(10, 0, words, old_words, addr, words.size() / 4 - 1, 2'b11);
    desc_push(DescSwap, 0, 1, AllContexts);
    desc_drain("heating failing on the last beat");
    check_registers("after the failed heating load and its swap");
    clear_irq();

    // A clean load clears the mark, and the swap is taken
    case_table(test_case, 6, image);
    dma_load_image(6, 1, image);
    desc_push(DescSwap, 0, 1, AllContexts);
    desc_drain("swap after a clean load");

    // Mechanism lists with idle and transport swapped, failing halfway on a
    // beat that the swap changes
    struct_update_begin();
    case_table(test_case, 2, image);
    mech_first = '1;
    mech_last = 0;
    foreach (image[entry]) begin
      if (entry < mech_first) mech_first = entry;
      mech_last = entry;
    end
    image_words(image, 2, mech_first, mech_last - mech_first + 1, words);
    old_words = words;
    for (int k = 0; k + 1 < words.size(); k += 2) begin
      logic [63:0] entry_bits = {words[k+1], words[k]};
      for (int m = 0; m < 4; m++) if (entry_bits[10*m+9]) entry_bits[10*m+8] ^= 1'b1;
      words[k] = entry_bits[31:0];
      words[k+1] = entry_bits[63:32];
    end
    addr = place_odd(4 * words.size());
    error_beat = words.size() / 8;
    while (error_beat + 1 < words.size() / 4 && beat_unchanged(words, old_words, error_beat))
      error_beat++;
    partial_load(2, mech_first, words, old_words, addr, error_beat, 2'b10);
    desc_drain("mechanism lists failing halfway");
    struct_update_end();
    memory.clear_errors();

    check_dma_beats("after the failed loads");
    check_registers("before the stream on the partly loaded tables");
    apply_config(test_case);
    run_stream(stream);
  endtask

  // QUEUE
  // Sixteen loads fill the completion queue, sixteen more wait behind them,
  // a load pushed into the full queue is dropped, and the swap goes in behind
  // the waiting loads once one of them starts. The loads carry bank 1's
  // changed tables in 32 pieces, and the dropped one would spoil the PWL
  // table if it were taken.
  task automatic test_dma_queue(tb_case test_case, tb_item stream[$]);
    int unsigned piece_table[$];
    int unsigned piece_first[$];
    int unsigned piece_count[$];
    table_image_t images[int unsigned];

    memory.set_gaps(50, 50);
    load_tables(test_case);
    apply_config(test_case);

    // Pieces: one per table, then the largest split until there are 32
    for (int unsigned table_id = 6; table_id < NumTables; table_id++) begin
      int unsigned first = '1;
      int unsigned last = 0;
      table_image_t image;
      case_table(test_case, table_id, image);
      if (table_id == 9 || table_id == 10)
        foreach (image[entry]) image[entry][0] = image[entry][0] ^ 32'h0000_0018;
      if (table_id == 6)
        foreach (image[entry]) for (int w = 0; w < 32; w++) image[entry][w] ^= 32'h0101_0101;
      images[table_id] = image;
      foreach (image[entry]) begin
        if (entry < first) first = entry;
        last = entry;
      end
      piece_table.push_back(table_id);
      piece_first.push_back(first);
      piece_count.push_back(last - first + 1);
    end
    while (piece_table.size() < 2 * DescQueueDepth) begin
      int largest = 0;
      int unsigned half;
      foreach (piece_count[i]) if (piece_count[i] > piece_count[largest]) largest = i;
      if (piece_count[largest] < 2) $fatal(1, "dma_queue: the case's banked tables are too small");
      half = piece_count[largest] / 2;
      piece_table.push_back(piece_table[largest]);
      piece_first.push_back(piece_first[largest] + half);
      piece_count.push_back(piece_count[largest] - half);
      piece_count[largest] = half;
    end

    for (int piece = 0; piece < 2 * DescQueueDepth; piece++) begin
      int unsigned words[$];
      image_words(images[piece_table[piece]], piece_table[piece], piece_first[piece],
                  piece_count[piece], words);
      dma_load_at(piece_table[piece], 1, piece_first[piece], words, place_odd(4 * words.size()));
      if (piece == DescQueueDepth - 1) desc_settle("sixteen completions");
    end
    desc_settle("sixteen loads waiting");
    check_registers("queue full of loads");

    begin
      int unsigned words[$];
      for (int k = 0; k < 64; k++) words.push_back(32'(test_random.next()));
      dma_load_at(9, 1, 0, words, place_odd(4 * words.size()));
    end
    desc_settle("push into a full queue");
    check_registers("after a load pushed into the full queue");

    begin
      int unsigned expected;
      int unsigned value;
      longint unsigned since;
      void'(lbvm_desc_done_pop(expected));
      host.read(RegDescDone, value);
      if (value != expected)
        control.fail($sformatf("first completion: DESC_DONE reads %h, model %h", value, expected));

      // The swap goes in once the oldest waiting load is seen to start, so
      // the queue has room for it.
      since = control.cycle;
      while (lbvm_desc_waiting() >= DescQueueDepth && !control.stop) begin
        @(posedge clk);
        if (control.cycle - since > stall_cycles) begin
          control.fail("dma_queue: no waiting load started after a completion was read");
          $fatal(1, "hang");
        end
      end
    end
    desc_push(DescSwap, 0, 1, AllContexts);
    desc_drain("loads and the swap behind them");
    check_loads_read("after the queue drained", 1);
    check_dma_beats("after the queue drained");
    check_registers("after the swap behind its loads");
    run_stream(stream);
  endtask

  // RESET IN A BURST
  // The reset lands inside a burst with beats still due, after a few hundred
  // beats of a long load. The first-cycle accesses follow, then every table
  // by DMA again and DMA_BEATS against the beats sent since the reset.
  task automatic test_dma_reset(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    int unsigned words[$];
    longint unsigned since = control.cycle;
    int unsigned wanted = test_random.range(200, 600);

    memory.set_gaps(70, 60);
    struct_update_begin();
    case_table(test_case, 0, image);
    image_words(image, 0, 0, NumRecords, words);
    dma_load_at(0, 0, 0, words, place_odd(4 * words.size()));
    while (!(memory.beats_since_reset >= wanted && memory.beat_index > 0
             && memory.pending.size() > 0 && memory.pending[0].beats - memory.beat_index > 1)) begin
      @(posedge clk);
      if (control.cycle - since > stall_cycles) begin
        control.fail("dma_reset: no burst in progress after the wanted beats");
        $fatal(1, "hang");
      end
    end
    $display("[%0d] reset %0d beats into a burst of %0d, %0d bursts outstanding, %0d beats sent",
             control.cycle, memory.beat_index, memory.pending[0].beats, memory.outstanding,
             memory.beats_since_reset);
    reset_block(test_random.range(1, 8), 1);
    repeat (200) @(posedge clk);
    check_registers("after the reset in a burst");
    check_dma_beats("after the reset in a burst", 1);

    dma_load_case_odd(test_case, 0);
    check_loads_read("after the loads again");
    check_dma_beats("after the loads again", 1);
    check_registers("after the loads again");
    apply_config(test_case);
    run_stream(stream);
  endtask
