  // HOST SIDE OF THE MODEL
  import "DPI-C" function int lbvm_desc_done_pop(output int unsigned value);
  import "DPI-C" function void lbvm_desc_expect(
    output int waiting,
    output int completions
  );
  import "DPI-C" function void lbvm_desc_settled();
  import "DPI-C" function int lbvm_desc_waiting();
  import "DPI-C" function void lbvm_gstatus_seen(int unsigned value);
  import "DPI-C" function void lbvm_dma_request(int unsigned addr);
  import "DPI-C" function void lbvm_dma_beat(
    int resp,
    int last
  );
  import "DPI-C" function int lbvm_ctx_seq(int ctx);

  localparam int unsigned RegDmaBeats = 'h078;
  localparam int unsigned RegDesc0 = 'h080;
  localparam int unsigned RegDesc1 = 'h084;
  localparam int unsigned RegDesc2 = 'h088;
  localparam int unsigned RegDescPush = 'h08C;
  localparam int unsigned RegDescDone = 'h090;
  localparam int unsigned IrqTableRefused = 'h08;
  localparam int unsigned DescLoad = 1;
  localparam int unsigned DescSwap = 2;
  localparam int unsigned AllContexts = 'hFF;
  localparam int unsigned MemBase = 'h1000_0000;
  localparam int unsigned MaxCtxTb = 8;

  `include "tb_deadline.svh"

  // DESCRIPTOR TURNS
  // The model runs a load when its first burst is requested and follows its
  // beats, so it knows when a load certainly runs.
  always @(posedge clk) begin
    if (!block_in_reset) begin
      if (axi_if.arvalid && axi_if.arready) lbvm_dma_request(axi_if.araddr);
      if (axi_if.rvalid && axi_if.rready) lbvm_dma_beat(int'(axi_if.rresp), int'(axi_if.rlast));
    end
  end

  task automatic read_gstatus(output int unsigned status);
    host.read(RegGstatus, status);
    if (!control.stop) lbvm_gstatus_seen(status);
  endtask

  function automatic bit host_test(string name);
    if (dma_test(name) || race_test(name)) return 1;
    case (name)
      "dma_tables", "dma_errors", "desc_queue", "table_rewrite", "bank_share", "idle_swap",
          "struct_update", "schedules", "reset_dma", "reset_swap", "reset_update", "deadline",
          "desc_refused", "deadline_order", "deadline_tie":
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit structural_table(int unsigned table_id);
    return table_id <= 5;
  endfunction

  // DESCRIPTORS
  task automatic desc_push(int unsigned kind, int unsigned table_id, int unsigned bank,
                           int unsigned ctx_set, int unsigned first = 0, int unsigned count = 0,
                           int unsigned addr = 0);
    host.write(RegDesc0, kind | (table_id << 8) | (bank << 16) | (ctx_set << 24));
    host.write(RegDesc1, (first & 'hFFFF) | (count << 16));
    host.write(RegDesc2, addr);
    if (kind == DescLoad) memory.expect_load(addr, count * table_words(table_id));
    host.write(RegDescPush, 0);
  endtask

  // Waits until the block's queue shows what the model expects once every
  // descriptor that can run has run.
  task automatic desc_settle(string where);
    int waiting;
    int completions;
    int unsigned status;
    longint unsigned since = control.cycle;
    lbvm_desc_expect(waiting, completions);
    forever begin
      read_gstatus(status);
      if (control.stop) return;
      if (!status[1] && status[12:8] == waiting && status[20:16] == completions) break;
      if (control.cycle - since > stall_cycles) begin
        control.fail($sformatf(
                     "%s: GSTATUS %h after %0d cycles, model expects none running, %0d waiting, %0d completions",
                     where, status, stall_cycles, waiting, completions));
        $fatal(1, "hang");
      end
    end
    lbvm_desc_settled();
  endtask

  // Reads every completion and compares it with the model
  task automatic desc_drain(string where);
    int waiting;
    int completions;
    forever begin
      desc_settle(where);
      lbvm_desc_expect(waiting, completions);
      if (completions == 0) break;
      while (completions > 0) begin
        int unsigned expected;
        int unsigned value;
        void'(lbvm_desc_done_pop(expected));
        host.read(RegDescDone, value);
        if (value != expected)
          control.fail($sformatf("%s: DESC_DONE reads %h, model %h", where, value, expected));
        completions--;
      end
    end
    begin
      int unsigned value;
      host.read(RegDescDone, value);
      if (value != 0) control.fail($sformatf("%s: DESC_DONE reads %h with no completion", where, value));
    end
  endtask

  // MEMORY IMAGES
  // Loads are placed one after another with random gaps, and every third one
  // starts a few beats below a 4 KB boundary so its bursts must split there.
  longint unsigned mem_cursor = MemBase;
  int unsigned placed;

  function automatic longint unsigned place(int unsigned bytes);
    longint unsigned addr;
    mem_cursor += 16 * longint'(test_random.range(0, 40));
    if (placed++ % 3 == 0) begin
      longint unsigned boundary = ((mem_cursor >> 12) + 1) << 12;
      if (boundary - mem_cursor < 16 * 12) boundary += 4096;
      mem_cursor = boundary - 16 * longint'(test_random.range(1, 12));
    end
    addr = mem_cursor;
    mem_cursor = (mem_cursor + bytes + 15) & ~longint'(15);
    return addr;
  endfunction

  // Returns the source address of the load
  task automatic dma_load(int unsigned table_id, int unsigned bank, int unsigned first,
                          int unsigned words[$], output longint unsigned addr);
    int unsigned count = words.size() / table_words(table_id);
    addr = place(4 * words.size());
    foreach (words[k]) memory.store(addr + 4 * k, words[k]);
    desc_push(DescLoad, table_id, bank, 0, first, count, 32'(addr));
  endtask

  // Entries of the case's tables, complete entries only, as the window path
  // stores them
  typedef int unsigned entry_words_t[$];
  typedef entry_words_t table_image_t[int unsigned];

  function automatic void case_table(tb_case test_case, int unsigned table_id,
                                     ref table_image_t image);
    entry_words_t staged;
    int unsigned entry = '1;
    image.delete();
    foreach (test_case.tbl_id[i]) begin
      if (test_case.tbl_id[i] != table_id) continue;
      if (test_case.tbl_word[i] == 0) begin
        staged.delete();
        entry = test_case.tbl_entry[i];
      end
      if (test_case.tbl_entry[i] != entry || test_case.tbl_word[i] != staged.size()) continue;
      staged.push_back(test_case.tbl_data[i]);
      if (staged.size() == table_words(table_id)) image[entry] = staged;
    end
  endfunction

  // One load per run of consecutive entries. Completions are read after
  // every eight loads, so the queue never fills.
  int unsigned loads_pushed;

  task automatic dma_load_image(int unsigned table_id, int unsigned bank, table_image_t image);
    int unsigned first = 0;
    int unsigned words[$];
    int unsigned next = '1;
    longint unsigned addr;
    foreach (image[entry]) begin
      if (words.size() > 0 && entry != next) begin
        dma_load(table_id, bank, first, words, addr);
        if (++loads_pushed % 8 == 0) desc_drain($sformatf("loads of table %0d", table_id));
        words.delete();
      end
      if (words.size() == 0) first = entry;
      words = {words, image[entry]};
      next = entry + 1;
    end
    if (words.size() > 0) begin
      dma_load(table_id, bank, first, words, addr);
      if (++loads_pushed % 8 == 0) desc_drain($sformatf("loads of table %0d", table_id));
    end
  endtask

  // Every table of the case by DMA, structural ones inside the grant
  task automatic dma_load_case(tb_case test_case, bit structural, bit banked, int unsigned bank);
    table_image_t image;
    if (structural) struct_update_begin();
    for (int unsigned table_id = 0; table_id < NumTables; table_id++) begin
      if (structural_table(table_id) ? !structural : !banked) continue;
      case_table(test_case, table_id, image);
      dma_load_image(table_id, bank, image);
    end
    desc_drain("case loads");
    if (structural) struct_update_end();
    $display("[%0d] case tables loaded by DMA into bank %0d: %0d loads, %0d bursts, largest %0d beats",
             control.cycle, bank, loads_pushed, memory.bursts, memory.largest_burst);
  endtask

  // The case's structural words through the window, inside the grant
  task automatic write_structural(tb_case test_case);
    struct_update_begin();
    foreach (test_case.tbl_id[i]) begin
      if (control.stop) break;
      if (!structural_table(test_case.tbl_id[i])) continue;
      host.write(RegTblSel, test_case.tbl_id[i]);
      host.write(RegTblEntry, test_case.tbl_entry[i]);
      host.write(RegTblWord, test_case.tbl_word[i]);
      host.write(RegTblData, test_case.tbl_data[i]);
    end
    struct_update_end();
  endtask

  // SYNCHRONIZATION
  // Waits until the block has assigned every window sequence number the
  // model has, so a swap or an update meets no window being formed.
  task automatic wait_seq(string where);
    longint unsigned since = control.cycle;
    for (int ctx = 0; ctx < int'(NumCtx); ctx++) begin
      int unsigned value;
      forever begin
        host.read(ctx_reg(ctx, CtxSeq), value);
        if (value[15:0] == 16'(lbvm_ctx_seq(ctx))) break;
        if (control.cycle - since > stall_cycles) begin
          control.fail($sformatf("%s: context %0d SEQ %h, model %h", where, ctx, value[15:0],
                                 lbvm_ctx_seq(ctx)));
          $fatal(1, "hang");
        end
      end
    end
  endtask

  task automatic check_irq_bit(string where, int unsigned bit_mask, bit expected);
    int unsigned status;
    host.read(RegIrqStatus, status);
    if (((status & bit_mask) != 0) != expected)
      control.fail($sformatf("%s: IRQ_STATUS %h, bit mask %h expected %0d", where, status, bit_mask,
                             expected));
  endtask

  task automatic clear_irq();
    host.write(RegIrqStatus, 'hFF);
  endtask

  // Banked tables of the case with every PWL and heating LLR and every
  // gamma moved, so windows decoded from them differ from bank 0's. The window path writes
  // the entries in order, so TBL_ENTRY and TBL_WORD are set once per run.
  task automatic load_changed_bank(tb_case test_case, int unsigned bank, bit by_dma = 1);
    table_image_t image;
    for (int unsigned table_id = 6; table_id < NumTables; table_id++) begin
      int unsigned next = '1;
      case_table(test_case, table_id, image);
      if (table_id == 9 || table_id == 10)
        foreach (image[entry]) image[entry][0] = image[entry][0] ^ 32'h0000_0018;
      if (table_id == 6)
        foreach (image[entry]) for (int w = 0; w < 32; w++) image[entry][w] ^= 32'h0101_0101;
      if (by_dma) begin
        dma_load_image(table_id, bank, image);
        continue;
      end
      host.write(RegTblSel, table_id | (bank << 8));
      foreach (image[entry]) begin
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
    end
    if (by_dma) desc_drain("changed bank loads");
  endtask

  // Splits the stream after about the given share of its packets
  function automatic void split_stream(tb_item stream[$], int unsigned percent,
                                       ref tb_item head[$], ref tb_item tail[$]);
    int unsigned packets = 0;
    int unsigned cut;
    foreach (stream[i]) if (stream[i].is_packet()) packets++;
    cut = packets * percent / 100;
    head.delete();
    tail.delete();
    packets = 0;
    foreach (stream[i]) begin
      if (packets < cut) head.push_back(stream[i]);
      else tail.push_back(stream[i]);
      if (stream[i].is_packet()) packets++;
    end
  endfunction

  // TESTS
  task automatic test_dma_tables(tb_case test_case, tb_item stream[$]);
    int unsigned beats;
    memory.set_gaps(40, 60);
    dma_load_case(test_case, 1, 1, 0);
    check_registers("after the DMA loads");
    host.read(RegDmaBeats, beats);
    if (beats != memory.beats_taken)
      control.fail($sformatf("DMA_BEATS %0d, the memory sent %0d beats", beats, memory.beats_taken));
    if (memory.crossings_near == 0) control.fail("no burst ended on a 4 KB boundary");
    apply_config(test_case);
    run_stream(stream);
  endtask

  task automatic test_dma_errors(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    int unsigned words[$];
    longint unsigned addr;

    load_tables(test_case);

    // Bank 1: an error in the middle of a burst, then a swap to it
    case_table(test_case, 7, image);
    words.delete();
    for (int unsigned k = 0; k < 4096; k++) words.push_back(32'(test_random.next()) & 'h00FF_FFFF);
    addr = place(4 * words.size());
    foreach (words[k]) memory.store(addr + 4 * k, words[k]);
    memory.inject_error(addr + 16 * 517, 2'b10);
    desc_push(DescLoad, 7, 1, 0, 0, words.size(), 32'(addr));
    desc_push(DescSwap, 0, 1, AllContexts);
    desc_drain("error in mid-burst");
    check_registers("after an error in mid-burst and a swap to the failed bank");

    // Error on the last beat of a load
    clear_irq();
    words.delete();
    for (int unsigned k = 0; k < 64; k++) words.push_back(32'(test_random.next()) & 'hFFFF);
    addr = place(4 * words.size());
    foreach (words[k]) memory.store(addr + 4 * k, words[k]);
    memory.inject_error(addr + 4 * 60, 2'b11);
    desc_push(DescLoad, 9, 1, 0, 0, 64, 32'(addr));
    desc_push(DescSwap, 0, 1, AllContexts);
    desc_drain("error on the last beat");
    check_registers("after an error on the last beat");

    // A clean load clears the failed mark
    clear_irq();
    load_changed_bank(test_case, 1);
    desc_push(DescSwap, 0, 1, AllContexts);
    desc_drain("swap after a clean load");

    // Structural table: error, then loaded again
    struct_update_begin();
    case_table(test_case, 0, image);
    words.delete();
    foreach (image[entry]) words = {words, image[entry]};
    addr = place(4 * words.size());
    foreach (words[k]) memory.store(addr + 4 * k, words[k]);
    memory.inject_error(addr + 16 * (words.size() / 8), 2'b10);
    desc_push(DescLoad, 0, 0, 0, 0, words.size() / table_words(0), 32'(addr));
    desc_drain("structural load with an error");
    memory.clear_errors();
    dma_load_image(0, 0, image);
    desc_drain("structural load again");
    struct_update_end();
    check_registers("after the loads again");

    apply_config(test_case);
    run_stream(stream);
  endtask

  task automatic test_desc_queue(tb_case test_case, tb_item stream[$]);
    longint unsigned addr = place(1024);
    load_tables(test_case);
    apply_config(test_case);

    // Refused loads
    desc_push(3, 7, 1, 0, 0, 1, 32'(addr));
    desc_push(0, 7, 1, 0, 0, 1, 32'(addr));
    desc_push(DescLoad, 11, 1, 0, 0, 1, 32'(addr));
    desc_push(DescLoad, 7, 1, 0, 0, 0, 32'(addr));
    desc_push(DescLoad, 7, 1, 0, 0, 1, 32'(addr) + 4);
    desc_push(DescLoad, 9, 1, 0, 60, 5, 32'(addr));
    desc_push(DescLoad, 6, 0, 0, 0, 1, 32'(addr));
    desc_push(DescLoad, 4, 0, 0, 0, 1, 32'(addr));
    desc_drain("refused loads");
    check_registers("after refused loads");
    clear_irq();

    // Full queue: sixteen completions unread hold sixteen descriptors back
    for (int n = 0; n < 16; n++) desc_push(DescSwap, 0, 0, 0);
    desc_settle("sixteen completions");
    for (int n = 0; n < 16; n++) desc_push(DescSwap, 0, 0, 0);
    desc_settle("sixteen waiting");
    check_registers("queue full");
    desc_push(DescSwap, 0, 1, AllContexts);
    desc_settle("push into a full queue");
    check_registers("after a push into a full queue");
    desc_drain("full queue");
    clear_irq();

    // Loads back to back with the swap behind them
    begin
      table_image_t image;
      for (int unsigned table_id = 6; table_id < NumTables; table_id++) begin
        case_table(test_case, table_id, image);
        dma_load_image(table_id, 1, image);
      end
    end
    desc_push(DescSwap, 0, 1, AllContexts);
    desc_drain("loads and a swap");
    check_registers("after the swap behind its loads");
    run_stream(stream);
  endtask

  // Windows formed before the swap keep bank 0, later ones take bank 1.
  // Bank 1 is written while the first part's windows decode, and the swap
  // is pushed as soon as the second part's windows are formed, so both meet
  // windows in flight.
  task automatic test_table_rewrite(tb_case test_case, tb_item stream[$]);
    tb_item first[$];
    tb_item rest[$];
    tb_item second[$];
    tb_item third[$];
    load_tables(test_case);
    apply_config(test_case);
    split_stream(stream, 40, first, rest);
    split_stream(rest, 35, second, third);
    run_stream(first);
    wait_seq("before the rewrite");
    $display("[%0d] rewrite with %0d results outstanding", control.cycle, lbvm_outstanding(-1));
    load_changed_bank(test_case, 1, 0);
    run_stream(second);
    wait_seq("before the swap");
    $display("[%0d] swap with %0d results outstanding", control.cycle, lbvm_outstanding(-1));
    desc_push(DescSwap, 0, 1, AllContexts);
    desc_drain("swap under traffic");
    run_stream(third);
  endtask

  // Two contexts on bank 0, one swaps away, and bank 0 stays in use
  task automatic test_bank_share(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    load_tables(test_case);
    load_changed_bank(test_case, 1, 0);
    apply_config(test_case);
    desc_push(DescSwap, 0, 1, 1);
    desc_drain("swap of context 0");
    check_registers("context 0 on bank 1");
    case_table(test_case, 6, image);
    dma_load_image(6, 0, image);
    desc_drain("load into the shared bank");
    check_irq_bit("load into the shared bank", IrqTableRefused, 1);
    clear_irq();
    host.write(RegTblSel, 9 | (1 << 8));
    host.write(RegTblEntry, 0);
    host.write(RegTblWord, 0);
    host.write(RegTblData, 0);
    host.write(RegTblSel, 9);
    host.write(RegTblData, 0);
    check_registers("after window writes to banks in use");
    run_stream(stream);
  endtask

  // An idle context swaps at once; a swap to a bank whose load failed is refused
  task automatic test_idle_swap(tb_case test_case, tb_item stream[$]);
    int unsigned words[$];
    longint unsigned addr;
    load_tables(test_case);
    load_changed_bank(test_case, 1, 0);
    apply_config(test_case);
    desc_push(DescSwap, 0, 1, AllContexts);
    desc_drain("idle swap");
    check_registers("after the idle swap");
    run_stream(stream);
    wait_results("stream on bank 1");

    for (int unsigned k = 0; k < 256; k++) words.push_back(32'(test_random.next()) & 'hFF);
    addr = place(4 * words.size());
    foreach (words[k]) memory.store(addr + 4 * k, words[k]);
    memory.inject_error(addr + 16 * 20, 2'b10);
    desc_push(DescLoad, 10, 0, 0, 0, 256, 32'(addr));
    desc_push(DescSwap, 0, 0, AllContexts);
    desc_drain("swap after a failed load");
  endtask

  // A structural write without the grant is refused; an update requested
  // under traffic waits for the windows in flight
  task automatic test_struct_update(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    longint unsigned total = 0;
    longint unsigned addr;
    load_tables(test_case);
    apply_config(test_case);
    host.write(RegTblSel, 1);
    host.write(RegTblEntry, 0);
    host.write(RegTblWord, 0);
    host.write(RegTblData, 32'h0000_0000);
    case_table(test_case, 4, image);
    dma_load_image(4, 0, image);
    desc_drain("structural load without the grant");
    check_registers("after structural writes without the grant");
    clear_irq();

    foreach (stream[i]) if (stream[i].is_packet()) total += stream[i].data.size();
    stream_running = 1;
    fork
      run_stream(stream);
    join_none
    while (stream_running && syn_beats < total / 3) @(posedge clk);
    $display("[%0d] update requested with %0d results outstanding", control.cycle,
             lbvm_outstanding(-1));
    write_structural(test_case);
    $display("[%0d] update ended", control.cycle);
    begin
      int unsigned status;
      host.read(RegGstatus, status);
      if (status[0]) control.fail($sformatf("GSTATUS %h: grant still set after the update", status));
    end
    wait (!stream_running);
  endtask

  // Every schedule directory entry and the whole schedule table loaded, with
  // the stream's schedule IDs mirrored so the highest one is used
  task automatic test_schedules(tb_case test_case, tb_item stream[$]);
    table_image_t directory;
    table_image_t schedule;
    int unsigned words[$];
    longint unsigned addr;
    bit used_top = 0;

    load_tables(test_case);
    case_table(test_case, 8, directory);
    case_table(test_case, 7, schedule);
    words.delete();
    for (int unsigned id = 0; id < NumSchedules; id++) begin
      int unsigned source = NumSchedules - 1 - id;
      words.push_back(directory.exists(source) ? directory[source][0] : 0);
    end
    dma_load(8, 0, 0, words, addr);
    // A descriptor holds at most 65,535 entries, so the table takes four loads
    for (int unsigned first = 0; first < SchedEntries; first += SchedEntries / 4) begin
      words.delete();
      for (int unsigned entry = first; entry < first + SchedEntries / 4; entry++)
        words.push_back(schedule.exists(entry) ? schedule[entry][0] : 32'(test_random.next()) & 'hFF_FFFF);
      dma_load(7, 0, first, words, addr);
    end
    desc_drain("all schedules");
    if (memory.beats_taken < SchedEntries / 4)
      control.fail($sformatf("the schedule loads took only %0d beats", memory.beats_taken));
    check_registers("after the schedule loads");

    foreach (stream[i]) begin
      if (!stream[i].is_packet()) continue;
      stream[i] = stream[i].copy();
      stream[i].data[0][15:8] = 8'(NumSchedules - 1) - stream[i].data[0][15:8];
      if (stream[i].data[0][15:8] == 8'(NumSchedules - 1)) used_top = 1;
    end
    if (!used_top) control.fail("no round uses the highest schedule ID");
    apply_config(test_case);
    run_stream(stream);
  endtask

  // Reset with bursts outstanding and beats still due
  task automatic test_reset_dma(tb_case test_case, tb_item stream[$]);
    table_image_t image;
    longint unsigned since = control.cycle;
    memory.data_percent = 30;
    struct_update_begin();
    case_table(test_case, 0, image);
    dma_load_image(0, 0, image);
    while (!(memory.beats_taken > 8 && memory.outstanding > 0)) begin
      @(posedge clk);
      if (control.cycle - since > stall_cycles) begin
        control.fail("reset_dma: the DMA never had a burst outstanding");
        $fatal(1, "hang");
      end
    end
    $display("[%0d] reset with %0d bursts outstanding after %0d beats", control.cycle,
             memory.outstanding, memory.beats_taken);
    reset_block(test_random.range(1, 8), 1);
    check_registers("after the reset in mid-burst");
    memory.data_percent = 70;
    load_tables(test_case);
    apply_config(test_case);
    run_stream(stream);
  endtask

  task automatic test_reset_swap(tb_case test_case, tb_item stream[$]);
    load_tables(test_case);
    apply_config(test_case);
    desc_push(DescSwap, 0, 1, AllContexts);
    repeat (test_random.range(0, 4)) @(posedge clk);
    reset_block(test_random.range(1, 8), 1);
    check_registers("after the reset in mid-swap");
    load_tables(test_case);
    apply_config(test_case);
    run_stream(stream);
  endtask

  // Reset while the update is requested under traffic, in the grant wait or
  // in the middle of the structural writes
  bit reset_over;

  task automatic test_reset_update(tb_case test_case, tb_item stream[$]);
    longint unsigned total = 0;
    int unsigned delay = test_random.range(0, 3000);
    load_tables(test_case);
    apply_config(test_case);
    foreach (stream[i]) if (stream[i].is_packet()) total += stream[i].data.size();
    stream_running = 1;
    fork
      run_stream(stream);
    join_none
    while (stream_running && syn_beats < total / 4) @(posedge clk);
    reset_over = 0;
    fork
      begin
        repeat (delay) @(posedge clk);
        $display("[%0d] reset %0d cycles into the update", control.cycle, delay);
        reset_block(test_random.range(1, 8), 1);
        reset_over = 1;
      end
    join_none
    write_structural(test_case);
    wait (reset_over);
    check_registers("after the reset in mid-update");
    load_tables(test_case);
    apply_config(test_case);
    run_stream(stream);
  endtask

  // DEADLINE ORDER
  // Admission is held by the structural update while every context forms
  // its first window, and the first results of the contexts must then leave
  // in the order of those windows' deadlines, ties going to the lower
  // context. A context's later windows wait for their carry, so they cannot
  // come between.
  int unsigned first_result_rank[MaxCtxTb];
  int unsigned results_ranked;

  // Headers are found with a flag of this block's own, so the order of the
  // monitors in a time step does not matter.
  bit rank_mid_packet;

  always @(posedge clk) begin
    if (!rst_n) rank_mid_packet <= 1'b0;
    else if (res_if.tvalid && res_if.tready) begin
      if (!rank_mid_packet) begin
        automatic int unsigned ctx = int'(res_if.tdata[2:0]);
        if (first_result_rank[ctx] == 0) first_result_rank[ctx] = ++results_ranked;
      end
      rank_mid_packet <= !res_if.tlast;
    end
  end

  function automatic int unsigned count_set(bit flags[MaxCtxTb]);
    int unsigned count = 0;
    foreach (flags[i]) count += flags[i];
    return count;
  endfunction

  task automatic test_deadline(tb_case test_case, tb_item stream[$]);
    int unsigned budget[MaxCtxTb];
    bit formed[MaxCtxTb];
    pick_window_t first[MaxCtxTb];
    int unsigned contexts[$];
    longint unsigned since;

    load_tables(test_case);
    foreach (test_case.cfg_addr[i]) begin
      for (int ctx = 0; ctx < int'(NumCtx); ctx++)
        if (test_case.cfg_addr[i] == ctx_reg(ctx, CtxBudget)) begin
          // Context 0's budget is negative modulo 2^32, so its deadline is
          // already past and it must go first. The others tighten with the
          // context number.
          budget[ctx] = ctx == 0 ? 32'hFFF0_0000 : 200_000 - 60_000 * (ctx - 1);
          test_case.cfg_data[i] = budget[ctx];
        end
    end
    apply_config(test_case);
    for (int ctx = 0; ctx < int'(NumCtx); ctx++) if (test_case.enabled(ctx)) contexts.push_back(ctx);

    struct_update_begin();
    stream_running = 1;
    fork
      run_stream(stream);
    join_none
    since = control.cycle;
    while (count_set(formed) < contexts.size()) begin
      foreach (contexts[k]) begin
        int unsigned ctx = contexts[k];
        int unsigned value;
        if (formed[ctx]) continue;
        host.read(ctx_reg(ctx, CtxSeq), value);
        if (value[15:0] != 0) formed[ctx] = 1;
      end
      if (control.cycle - since > stall_cycles) begin
        control.fail("deadline: not every context formed a window while admission was held");
        $fatal(1, "hang");
      end
    end
    repeat (200) @(posedge clk);
    if (results_ranked != 0) control.fail("a result left while admission was held");
    struct_update_end();
    wait (!stream_running);
    wait_results("deadline");

    foreach (contexts[k]) begin
      int unsigned ctx = contexts[k];
      first[ctx].ctx = ctx;
      first[ctx].seq = 0;
      first[ctx].deadline = window_deadline(ctx, 0, budget[ctx]);
      first[ctx].rank = first_result_rank[ctx];
      $display("context %0d: budget %h, window 0 tlast in cycle %0d, deadline %h, first result rank %0d", ctx,
               budget[ctx], window_tlast[window_key(ctx, 0)], first[ctx].deadline, first[ctx].rank);
      if (first[ctx].rank == 0) control.fail($sformatf("deadline: no result of context %0d", ctx));
    end
    foreach (contexts[a]) begin
      foreach (contexts[b]) begin
        pick_window_t x = first[contexts[a]];
        pick_window_t y = first[contexts[b]];
        if (a == b) continue;
        if (picked_before(x, y) && x.rank > y.rank)
          control.fail($sformatf("deadline: context %0d (deadline %h) left after context %0d (deadline %h)",
                                 x.ctx, x.deadline, y.ctx, y.deadline));
      end
    end
  endtask

  // A refused swap (+refuse=swap, after a load error into its bank) or a
  // descriptor of an unknown kind (+refuse=kind, kinds 0 and 3) raises
  // IRQ_STATUS.table_refused besides its refused completion. Each is pushed
  // alone after a clear, so the bit has no other cause.
  task automatic test_desc_refused(tb_case test_case, tb_item stream[$]);
    string refuse = "";
    void'($value$plusargs("refuse=%s", refuse));
    load_tables(test_case);
    apply_config(test_case);
    case (refuse)
      "swap": begin
        int unsigned words[$];
        longint unsigned addr;
        for (int unsigned k = 0; k < 64; k++) words.push_back(32'(test_random.next()) & 'hFFFF);
        addr = place(4 * words.size());
        foreach (words[k]) memory.store(addr + 4 * k, words[k]);
        memory.inject_error(addr + 16 * 5, 2'b10);
        desc_push(DescLoad, 9, 1, 0, 0, 64, 32'(addr));
        desc_drain("PWL load with an error");
        check_irq_bit("after the load error", IrqTableRefused, 0);
        check_registers("after the load error");
        clear_irq();
        desc_push(DescSwap, 0, 1, AllContexts);
        desc_drain("swap to the failed bank");
        check_irq_bit("after the refused swap", IrqTableRefused, 1);
        check_registers("after the refused swap");
        clear_irq();
      end
      "kind": begin
        int unsigned kinds[2] = '{0, 3};
        foreach (kinds[k]) begin
          int unsigned kind = kinds[k];
          desc_push(kind, 7, 1, 0, 0, 1, MemBase);
          desc_drain($sformatf("descriptor of kind %0d", kind));
          check_irq_bit($sformatf("after the descriptor of kind %0d", kind), IrqTableRefused, 1);
          check_registers($sformatf("after the descriptor of kind %0d", kind));
          clear_irq();
        end
      end
      default: $fatal(1, "desc_refused: +refuse=swap or +refuse=kind wanted");
    endcase
    run_stream(stream);
  endtask

  // DEADLINE ORDER OF EVERY WINDOW
  // Every round packet of the case is sent as a one-round experiment, so no
  // window waits for a carry. In each batch every context forms two windows
  // while admission is held (a third first round would hold the stream).
  // Once admission resumes, the scheduler picks among the contexts' oldest
  // windows by deadline, so the results must leave in the order that the
  // earliest-deadline rule gives from the tlast cycles, ties to the lower
  // context. The budgets are drawn so that the contexts' deadlines
  // interleave. +budget<n>=<hex> fixes context n's budget instead, and
  // +per_batch=<n> and +batches=<n> set the windows per context and batch
  // and the number of batches. With fixed budgets at least one pick must
  // find no earliest deadline among the heads.
  task automatic test_deadline_order(tb_case test_case, tb_item stream[$]);
    int unsigned budget[MaxCtxTb];
    tb_item queue[MaxCtxTb][$];
    int unsigned contexts[$];
    int unsigned per_batch = 2;
    int unsigned batches = '1;
    int unsigned batch_limit;
    bit fixed = 1'b0;

    void'($value$plusargs("per_batch=%d", per_batch));
    load_tables(test_case);
    foreach (test_case.cfg_addr[i]) begin
      for (int ctx = 0; ctx < int'(NumCtx); ctx++)
        if (test_case.cfg_addr[i] == ctx_reg(ctx, CtxBudget)) begin
          budget[ctx] = 50_000 + test_random.range(0, 160);
          if ($value$plusargs($sformatf("budget%0d=%%h", ctx), budget[ctx])) fixed = 1'b1;
          test_case.cfg_data[i] = budget[ctx];
        end
    end
    apply_config(test_case);
    for (int ctx = 0; ctx < int'(NumCtx); ctx++) if (test_case.enabled(ctx)) contexts.push_back(ctx);
    if (contexts.size() < 2) $fatal(1, "deadline_order: the case enables fewer than two contexts");

    // One-round experiments
    foreach (stream[i]) begin
      tb_item packet;
      if (!stream[i].is_packet()) continue;
      packet = stream[i].copy();
      packet.data[0] = hdr_with_round(packet.data[0], 0) | 64'h18;
      queue[packet.ctx()].push_back(packet);
    end
    foreach (contexts[k]) begin
      int unsigned ctx = contexts[k];
      if (queue[ctx].size() / per_batch < batches) batches = queue[ctx].size() / per_batch;
      $display("context %0d: budget %0d (%h)", ctx, budget[ctx], budget[ctx]);
    end
    if ($value$plusargs("batches=%d", batch_limit) && batch_limit < batches) batches = batch_limit;

    for (int unsigned batch = 0; batch < batches; batch++) begin
      tb_item sent[$];
      pick_window_t windows[$];
      int unsigned seq[MaxCtxTb];
      int unsigned first_seq[MaxCtxTb];
      int unsigned target[MaxCtxTb];
      int unsigned first_header = relay_headers.size();
      int unsigned done;
      longint unsigned since;
      string where = $sformatf("deadline_order batch %0d", batch);

      for (int unsigned k = 0; k < per_batch; k++)
        foreach (contexts[c]) sent.push_back(queue[contexts[c]][batch * per_batch + k]);
      struct_update_begin();
      foreach (contexts[c]) begin
        int unsigned value;
        host.read(ctx_reg(contexts[c], CtxSeq), value);
        seq[contexts[c]] = value[15:0];
        first_seq[contexts[c]] = value[15:0];
        target[contexts[c]] = (value[15:0] + per_batch) & 'hFFFF;
      end
      stream_running = 1;
      fork
        run_stream(sent);
      join_none
      since = control.cycle;
      done = 0;
      while (done < contexts.size()) begin
        done = 0;
        foreach (contexts[c]) begin
          int unsigned ctx = contexts[c];
          int unsigned value;
          if (seq[ctx] == target[ctx]) begin
            done++;
            continue;
          end
          host.read(ctx_reg(ctx, CtxSeq), value);
          seq[ctx] = value[15:0];
        end
        if (control.cycle - since > stall_cycles) begin
          control.fail("deadline_order: the batch's windows were not formed while admission was held");
          $fatal(1, "hang");
        end
      end
      wait (!stream_running);
      repeat (100) @(posedge clk);
      if (relay_headers.size() != first_header) control.fail("deadline_order: a result left while admission was held");
      struct_update_end();
      wait_results($sformatf("deadline batch %0d", batch));

      foreach (contexts[c]) begin
        int unsigned ctx = contexts[c];
        for (int unsigned k = 0; k < per_batch; k++) begin
          pick_window_t window;
          window.ctx = ctx;
          window.seq = (first_seq[ctx] + k) & 'hFFFF;
          window.deadline = window_deadline(ctx, window.seq, budget[ctx]);
          window.carry_from = -1;
          windows.push_back(window);
        end
      end
      rank_results(where, windows, first_header);
      show_picks(where, windows);
      check_pick_order(where, windows);
    end
    show_order_counts("deadline_order");
    if (fixed) begin
      if (order_no_earliest == 0) control.fail("deadline_order: every pick had an earliest deadline");
    end else begin
      if (order_compared == 0) control.fail("deadline_order: no pick had another context's window beside it");
      if (order_against_context == 0)
        control.fail("deadline_order: no higher context's window was due before a lower one's");
    end
  endtask

  task automatic run_host_test(tb_case test_case, tb_item stream[$]);
    case (test_name)
      "dma_tables": test_dma_tables(test_case, stream);
      "dma_errors": test_dma_errors(test_case, stream);
      "desc_queue": test_desc_queue(test_case, stream);
      "table_rewrite": test_table_rewrite(test_case, stream);
      "bank_share": test_bank_share(test_case, stream);
      "idle_swap": test_idle_swap(test_case, stream);
      "struct_update": test_struct_update(test_case, stream);
      "schedules": test_schedules(test_case, stream);
      "reset_dma": test_reset_dma(test_case, stream);
      "reset_swap": test_reset_swap(test_case, stream);
      "reset_update": test_reset_update(test_case, stream);
      "deadline": test_deadline(test_case, stream);
      "desc_refused": test_desc_refused(test_case, stream);
      "deadline_order": test_deadline_order(test_case, stream);
      "deadline_tie": test_deadline_tie(test_case, stream);
      default:
      if (dma_test(test_name)) run_dma_test(test_case, stream);
      else if (race_test(test_name)) run_race_test(test_case, stream);
      else $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  `include "tb_dma_tests.svh"
  `include "tb_race_tests.svh"
