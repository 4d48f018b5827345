  // TABLE PARITY
  import "DPI-C" function void lbvm_parity_arm(
    int table_id,
    int bank,
    int unsigned entry,
    int unsigned word
  );
  import "DPI-C" function int lbvm_parity_armed();
  import "DPI-C" function int lbvm_parity_tbl_err(
    int unsigned value,
    output byte message[256]
  );
  import "DPI-C" function void lbvm_parity_summary(
    output int flagged,
    output int count,
    output int candidates
  );
  import "DPI-C" function int lbvm_parity_prior_seen(
    int ctx,
    int windows
  );
  import "DPI-C" function int lbvm_parity_aborted_reads();

  localparam int unsigned IrqParityError = 'h02;

  typedef struct {
    int unsigned table_id;
    int unsigned bank;
    int unsigned entry;
    int unsigned word;
  } parity_flip_t;

  function automatic bit parity_test(string name);
    return name inside {"parity", "parity_clear", "parity_rewrite", "parity_abort"};
  endfunction

  // TABLE BUS
  // Every access to the table bus and to the fields of tbl_wr_t is in this
  // block. A write carries up to four words in lanes.
  localparam int unsigned TblBusLanes = lbv_pkg::TblLanes;
`define TB_TBL_VALID dut.regs_all_tbl_valid
`define TB_TBL_BUS dut.regs_all_tbl

  function automatic bit tbl_lane_valid(logic valid, lbv_pkg::tbl_wr_t bus, int unsigned lane);
    return valid && bus.valid[lane];
  endfunction

  function automatic bit tbl_lane_is(lbv_pkg::tbl_wr_t bus, int unsigned lane, parity_flip_t flip);
    return 32'(bus.table_id) == flip.table_id && (flip.table_id < 6 || 32'(bus.bank) == flip.bank)
        && 32'(bus.lane[lane].entry) == flip.entry && 32'(bus.lane[lane].word) == flip.word;
  endfunction

  function automatic bit tbl_lane_parity(lbv_pkg::tbl_wr_t bus, int unsigned lane);
    return ^bus.lane[lane].data;
  endfunction

  // FLIP HOOK
  // An armed flip takes the first bus write of its word. Only the parity
  // bits of the lanes are forced, from the falling edge before the rising
  // edge that takes the write, so the other fields follow the bus. The
  // simulator keeps a released value until the bus is next assigned, and the
  // force also holds back the assignment at that edge, so the bits stay
  // forced for one more cycle with the even parity of the next write's data
  // and are released with that value in place. A write in the next cycle,
  // such as the next beat of a DMA burst, is therefore taken with good
  // parity unless a flip is armed for it too. Assertions are off for each
  // edge that takes a flipped word, because the registers' checker rejects a
  // bad parity bit on the bus.
  parity_flip_t flips_armed[$];
  int unsigned flips_taken;
  int unsigned flips_followed;  // flips whose write another write followed at once
  bit parity_forced;

  task automatic parity_arm(parity_flip_t flip);
`ifdef TB_NETLIST
    $fatal(1, "%s: parity flips are forced on the table bus inside the RTL, which a netlist does not have",
           test_name);
`endif
    flips_armed.push_back(flip);
    lbvm_parity_arm(int'(flip.table_id), int'(flip.bank), flip.entry, flip.word);
  endtask

`ifndef TB_NETLIST
  task automatic force_parity(logic [TblBusLanes-1:0] value);
    force `TB_TBL_BUS.lane[0].parity = value[0];
    force `TB_TBL_BUS.lane[1].parity = value[1];
    force `TB_TBL_BUS.lane[2].parity = value[2];
    force `TB_TBL_BUS.lane[3].parity = value[3];
  endtask

  task automatic release_parity();
    release `TB_TBL_BUS.lane[0].parity;
    release `TB_TBL_BUS.lane[1].parity;
    release `TB_TBL_BUS.lane[2].parity;
    release `TB_TBL_BUS.lane[3].parity;
  endtask

  always @(negedge clk) begin
    if (!block_in_reset && (flips_armed.size() > 0 || parity_forced)) begin
      lbv_pkg::tbl_wr_t bus;
      logic [TblBusLanes-1:0] value;
      bit hit;
      bus = `TB_TBL_BUS;
      hit = 0;
      if (parity_forced && `TB_TBL_VALID) flips_followed++;
      for (int unsigned lane = 0; lane < TblBusLanes; lane++) begin
        value[lane] = tbl_lane_parity(bus, lane);
        if (!parity_forced && tbl_lane_valid(`TB_TBL_VALID, bus, lane) && bus.lane[lane].parity != value[lane])
          control.fail($sformatf("parity hook: lane %0d of the table bus carries odd parity", lane));
        if (!tbl_lane_valid(`TB_TBL_VALID, bus, lane)) continue;
        foreach (flips_armed[i]) begin
          if (tbl_lane_is(bus, lane, flips_armed[i])) begin
            value[lane] = !value[lane];
            flips_armed.delete(i);
            flips_taken++;
            hit = 1;
            break;
          end
        end
      end
      if (hit) begin
        $assertoff;
        force_parity(value);
        parity_forced = 1;
        @(posedge clk);
        #1 $asserton;
      end else begin
        force_parity(value);
        release_parity();
        parity_forced = 0;
      end
    end
  end
`endif

`undef TB_TBL_VALID
`undef TB_TBL_BUS

  // PLUSARGS
  // +flip<n>=<table>,<bank>,<entry>,<word> arms flips for the table load,
  // +later_flip<n> those for the rewrite in the middle of parity_clear.
  function automatic void parity_plusargs(string prefix, ref parity_flip_t flips[$]);
    for (int n = 0; n < 8; n++) begin
      string text;
      parity_flip_t flip;
      if (!$value$plusargs($sformatf("%s%0d=%%s", prefix, n), text)) continue;
      if ($sscanf(text, "%d,%d,%d,%d", flip.table_id, flip.bank, flip.entry, flip.word) != 4)
        $fatal(1, "+%s%0d=%s: expected table,bank,entry,word", prefix, n, text);
      flips.push_back(flip);
    end
  endfunction

  function automatic bit banked_table(int unsigned table_id);
    return table_id >= 6;
  endfunction

  // Writes one entry again through the window, from the case's own words
  task automatic parity_rewrite_entry(tb_case test_case, parity_flip_t flip);
    int unsigned words = 0;
    host.write(RegTblSel, flip.table_id | (banked_table(flip.table_id) ? flip.bank << 8 : 0));
    host.write(RegTblEntry, flip.entry);
    host.write(RegTblWord, 0);
    foreach (test_case.tbl_id[i]) begin
      if (test_case.tbl_id[i] != flip.table_id || test_case.tbl_entry[i] != flip.entry) continue;
      host.write(RegTblData, test_case.tbl_data[i]);
      words++;
    end
    if (words != table_words(flip.table_id))
      control.fail($sformatf("parity: the case holds %0d of the %0d words of table %0d entry %0d",
                             words, table_words(flip.table_id), flip.table_id, flip.entry));
  endtask

  task automatic parity_rewrite_all(tb_case test_case, parity_flip_t rewrites[$],
                                    parity_flip_t flips[$]);
    bit structural = 0;
    foreach (rewrites[i]) structural |= !banked_table(rewrites[i].table_id);
    foreach (flips[i]) structural |= !banked_table(flips[i].table_id);
    if (structural) struct_update_begin();
    foreach (flips[i]) parity_arm(flips[i]);
    foreach (rewrites[i]) parity_rewrite_entry(test_case, rewrites[i]);
    foreach (flips[i]) parity_rewrite_entry(test_case, flips[i]);
    if (structural) struct_update_end();
    parity_flips_taken("rewrite");
  endtask

  task automatic parity_flips_taken(string when);
    if (flips_armed.size() != 0 || lbvm_parity_armed() != 0)
      control.fail($sformatf("parity: %0d flips not taken by the bus and %0d by the model after the %s",
                             flips_armed.size(), lbvm_parity_armed(), when));
  endtask

  // CHECKS
  // TBL_ERR is read once every result is in. Its count must equal the
  // model's, and its capture must be the model's first error or, where the
  // order of first errors is not fixed, one of its candidates. IRQ_STATUS
  // and irq must match the model's prediction.
  task automatic parity_check(string when, string expect_reads, int expect_count);
    byte text[256];
    int unsigned value;
    int unsigned status;
    int unsigned expected;
    int unsigned enable;
    int verdict;
    int flagged;
    int count;
    int candidates;
    wait_results(when);
    host.read(RegTblErr, value);
    verdict = lbvm_parity_tbl_err(value, text);
    $display("[%0d] %s: %s", control.cycle, when, model_text(text));
    if (verdict != 0)
      control.fail($sformatf("%s: %s%s", when, verdict == 2 ? "not predicted: " : "", model_text(text)));
    lbvm_parity_summary(flagged, count, candidates);
    $display("[%0d] %s: %0d windows flagged, count %0d, %0d candidates for the first error",
             control.cycle, when, flagged, count, candidates);

    host.read(RegIrqStatus, status);
    if (lbvm_reg_predict(RegIrqStatus, expected) == 0 || lbvm_reg_predict(RegIrqEnable, enable) == 0)
      control.fail($sformatf("%s: IRQ_STATUS or IRQ_ENABLE not predicted", when));
    else begin
      if (status != expected)
        control.fail($sformatf("%s: IRQ_STATUS %h, model %h", when, status, expected));
      if (irq !== ((expected & enable) != 0))
        control.fail($sformatf("%s: irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", when, irq, expected, enable));
    end

    case (expect_reads)
      "flagged":
      if (flagged == 0)
        control.fail($sformatf("%s: the model flags no window, so the test checks nothing", when));
      "counted":
      if (flagged != 0 || count == 0)
        control.fail($sformatf("%s: the model expects %0d flagged windows and count %0d, a count without flags wanted",
                               when, flagged, count));
      "none":
      if (flagged != 0 || count != 0)
        control.fail($sformatf("%s: the model expects %0d flagged windows and count %0d, none wanted",
                               when, flagged, count));
      default: control.fail($sformatf("%s: unknown expectation '%s'", when, expect_reads));
    endcase
    if (expect_count >= 0 && count != expect_count)
      control.fail($sformatf("%s: the model counts %0d, the test was made for %0d", when, count,
                             expect_count));
  endtask

  task automatic parity_clear_err();
    int unsigned value;
    int unsigned expected;
    host.write(RegTblErr, 0);
    host.write(RegIrqStatus, IrqParityError);
    host.read(RegTblErr, value);
    if (lbvm_reg_predict(RegTblErr, expected) == 0) control.fail("parity: TBL_ERR not predicted after its clear");
    else if (value != expected)
      control.fail($sformatf("parity: TBL_ERR reads %h after its clear, model %h", value, expected));
    check_irq();
  endtask

  // ABORT AFTER PRIOR GENERATION
  // The stream runs up to the packet +abort_packet, TBL_ERR is read until its
  // count reaches +abort_seen, so the prior generator of that many windows
  // has read a bad word, and the context of that packet is aborted. Those
  // windows, if they come back aborted, have read the prior tables.
  task automatic parity_abort_run(tb_item stream[$]);
    tb_item head[$];
    tb_item tail[$];
    int unsigned abort_packet = 0;
    int unsigned seen = 1;
    int unsigned packets = 0;
    int unsigned ctx = 0;
    int unsigned value = 0;
    int held;
    longint unsigned since;
    if (!$value$plusargs("abort_packet=%d", abort_packet)) $fatal(1, "%s: no +abort_packet given", test_name);
    void'($value$plusargs("abort_seen=%d", seen));
    foreach (stream[i]) begin
      if (stream[i].is_packet() && packets++ == abort_packet) ctx = stream[i].ctx();
      if (packets <= abort_packet) head.push_back(stream[i]);
      else tail.push_back(stream[i]);
    end
    if (packets <= abort_packet) $fatal(1, "%s: the stream has %0d packets", test_name, packets);
    fork
      run_stream(head);
    join_none
    since = control.cycle;
    while (value[15:8] < seen) begin
      host.read(RegTblErr, value);
      if (control.cycle - since > stall_cycles) begin
        control.fail($sformatf("parity_abort: TBL_ERR %h after %0d cycles, count %0d wanted", value,
                               stall_cycles, seen));
        $fatal(1, "hang");
      end
    end
    held = lbvm_parity_prior_seen(int'(ctx), int'(seen));
    $display("[%0d] TBL_ERR %h, abort of context %0d with %0d windows holding bad prior reads", control.cycle,
             value, ctx, held);
    if (held < int'(seen))
      control.fail($sformatf("parity_abort: TBL_ERR counts %0d, the model holds %0d windows with bad prior reads",
                             value[15:8], held));
    host.write(ctx_reg(ctx, CtxCmd), 1);
    wait (!stream_running);
    run_stream(tail);
  endtask

  // TESTS
  task automatic run_parity_test(tb_case test_case, tb_item stream[$]);
    parity_flip_t flips[$];
    parity_flip_t later[$];
    parity_flip_t none[$];
    string expect_reads = "flagged";
    string later_reads = "flagged";
    int expect_count = -1;
    int later_count = -1;
    int unsigned enable;
    bit by_dma = $test$plusargs("parity_dma");
    void'($value$plusargs("parity_expect=%s", expect_reads));
    void'($value$plusargs("later_expect=%s", later_reads));
    void'($value$plusargs("parity_count=%d", expect_count));
    void'($value$plusargs("later_count=%d", later_count));
    parity_plusargs("flip", flips);
    parity_plusargs("later_flip", later);
    if (flips.size() == 0) $fatal(1, "%s: no +flip0 given", test_name);

    foreach (flips[i]) parity_arm(flips[i]);
    if (by_dma) dma_load_case(test_case, 1, 1, 0);
    else load_tables(test_case);
    parity_flips_taken("table load");
    if (by_dma) begin
      $display("[%0d] %0d of %0d flips met a write in the next cycle", control.cycle, flips_followed,
               flips_taken);
      if (flips_followed == 0)
        control.fail("parity: no flipped DMA write was followed at once by another, so the test checks nothing new");
    end
    host.read(RegIrqEnable, enable);
    host.write(RegIrqEnable, enable | IrqParityError);

    case (test_name)
      "parity": begin
        apply_config(test_case);
        run_stream(stream);
        parity_check("end of stream", expect_reads, expect_count);
      end

      "parity_abort": begin
        apply_config(test_case);
        parity_abort_run(stream);
        parity_check("end of stream", expect_reads, expect_count);
        if (lbvm_parity_aborted_reads() == 0)
          control.fail("parity_abort: no aborted window read the prior tables, so the test checks nothing");
        else $display("[%0d] %0d aborted windows counted their prior reads", control.cycle,
                      lbvm_parity_aborted_reads());
      end

      // Every flipped entry is written again with good parity before any
      // context is enabled, so no window sees a bad word.
      "parity_rewrite": begin
        parity_rewrite_all(test_case, flips, none);
        apply_config(test_case);
        run_stream(stream);
        parity_check("end of stream", "none", 0);
      end

      // The first half of the stream runs on the first bad words, TBL_ERR is
      // cleared, those entries are written again with good parity and the
      // later flips are stored under the grant, then the second half runs.
      "parity_clear": begin
        tb_item first_half[$];
        tb_item second_half[$];
        if (later.size() == 0) $fatal(1, "%s: no +later_flip0 given", test_name);
        foreach (stream[i])
        if (i < stream.size() / 2) first_half.push_back(stream[i]);
        else second_half.push_back(stream[i]);
        apply_config(test_case);
        run_stream(first_half);
        parity_check("first half", expect_reads, expect_count);
        parity_clear_err();
        parity_rewrite_all(test_case, flips, later);
        run_stream(second_half);
        parity_check("second half", later_reads, later_count);
      end
      default: ;
    endcase
  endtask
