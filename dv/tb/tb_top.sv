`ifndef TB_HAS_RELAY
`define TB_HAS_RELAY 1
`endif
`ifndef TB_HAS_HEAT
`define TB_HAS_HEAT 1
`endif
`ifndef TB_HAS_CORR
`define TB_HAS_CORR 1
`endif

module tb_top #(
    parameter bit HasRelay = `TB_HAS_RELAY,
    parameter bit HasHeat  = `TB_HAS_HEAT,
    parameter bit HasCorr  = `TB_HAS_CORR
);
  import tb_pkg::*;

  // BUILD SIZE
  // The full-size build leaves the block's size parameters at their defaults.
`ifdef TB_FULL_SIZE
  localparam int unsigned NumCtx = lbv_pkg::MaxCtx;
  localparam int unsigned SlotWords = lbv_pkg::MaxSlotWords;
  localparam int unsigned CsWords = lbv_pkg::MaxCsWords;
  localparam int unsigned NumRecords = lbv_pkg::MaxRecords;
  localparam int unsigned MechEntries = lbv_pkg::MaxMechEntries;
  localparam int unsigned ObsEntries = lbv_pkg::MaxObsEntries;
  localparam int unsigned BndEntries = lbv_pkg::MaxBndEntries;
`define TB_SIZE_PARAMS
`else
  localparam int unsigned NumCtx = 4;
  localparam int unsigned SlotWords = 24;
  localparam int unsigned CsWords = 64;
  localparam int unsigned NumRecords = 128;
  localparam int unsigned MechEntries = 4096;
  localparam int unsigned ObsEntries = 1024;
  localparam int unsigned BndEntries = 1024;
`define TB_SIZE_PARAMS \
      .NumCtx(NumCtx), \
      .SlotWords(SlotWords), \
      .CsWords(CsWords), \
      .NumRecords(NumRecords), \
      .MechEntries(MechEntries), \
      .ObsEntries(ObsEntries), \
      .BndEntries(BndEntries),
`endif
  localparam int unsigned SchedEntries = 65536;
  localparam int unsigned NumSchedules = 256;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // rst_n falls just after time 0, so asynchronous resets see an edge.
  initial #1 rst_n = 1'b0;

  // The block leaves reset on the second rising edge after rst_n rises.
  int unsigned release_edges = 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_edges <= 0;
    else if (release_edges < 2) release_edges <= release_edges + 1;
  end
  wire block_in_reset = !rst_n || release_edges < 2;

  // DESIGN UNDER TEST
  tb_axis_if syn_if (.clk(clk));
  tb_axis_if res_if (.clk(clk));
  tb_axil_if axil_if (.clk(clk));
  tb_axi_rd_if axi_if (.clk(clk));
  logic irq;

  // A netlist has its sizes and options built in.
  lbv_top
`ifndef TB_NETLIST
  #(
      `TB_SIZE_PARAMS
      .SchedEntries(SchedEntries),
      .NumSchedules(NumSchedules),
      .HasRelay(HasRelay),
      .HasHeat(HasHeat),
      .HasCorr(HasCorr)
  )
`endif
  dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_syn_tvalid(syn_if.tvalid),
      .s_axis_syn_tready(syn_if.tready),
      .s_axis_syn_tdata(syn_if.tdata),
      .s_axis_syn_tlast(syn_if.tlast),
      .m_axis_res_tvalid(res_if.tvalid),
      .m_axis_res_tready(res_if.tready),
      .m_axis_res_tdata(res_if.tdata),
      .m_axis_res_tlast(res_if.tlast),
      .s_axil_awaddr(axil_if.awaddr),
      .s_axil_awvalid(axil_if.awvalid),
      .s_axil_awready(axil_if.awready),
      .s_axil_wdata(axil_if.wdata),
      .s_axil_wstrb(axil_if.wstrb),
      .s_axil_wvalid(axil_if.wvalid),
      .s_axil_wready(axil_if.wready),
      .s_axil_bresp(axil_if.bresp),
      .s_axil_bvalid(axil_if.bvalid),
      .s_axil_bready(axil_if.bready),
      .s_axil_araddr(axil_if.araddr),
      .s_axil_arvalid(axil_if.arvalid),
      .s_axil_arready(axil_if.arready),
      .s_axil_rdata(axil_if.rdata),
      .s_axil_rresp(axil_if.rresp),
      .s_axil_rvalid(axil_if.rvalid),
      .s_axil_rready(axil_if.rready),
      .m_axi_araddr(axi_if.araddr),
      .m_axi_arlen(axi_if.arlen),
      .m_axi_arsize(axi_if.arsize),
      .m_axi_arburst(axi_if.arburst),
      .m_axi_arvalid(axi_if.arvalid),
      .m_axi_arready(axi_if.arready),
      .m_axi_rdata(axi_if.rdata),
      .m_axi_rresp(axi_if.rresp),
      .m_axi_rlast(axi_if.rlast),
      .m_axi_rvalid(axi_if.rvalid),
      .m_axi_rready(axi_if.rready),
      .irq(irq)
  );

  // COMPONENTS
  tb_control control = new();
  tb_axis_driver syn_driver;
  tb_axis_sink res_sink;
  tb_axil_manager host;
  tb_axi_mem_pkg::tb_axi_subordinate memory;
  tb_stream_edit edit;
  tb_random test_random;

  string test_name = "case";
  string case_dir = "dv/tb/smoke";
  int unsigned seed = 1;
  longint unsigned max_cycles = 20_000_000;
  longint unsigned stall_cycles = 400_000;  // no result for this long with results due

  initial begin
    syn_if.tvalid = 1'b0;
    syn_if.tdata = '0;
    syn_if.tlast = 1'b0;
    res_if.tready = 1'b0;
    axil_if.awvalid = 1'b0;
    axil_if.awaddr = '0;
    axil_if.wvalid = 1'b0;
    axil_if.wdata = '0;
    axil_if.wstrb = '0;
    axil_if.bready = 1'b0;
    axil_if.arvalid = 1'b0;
    axil_if.araddr = '0;
    axil_if.rready = 1'b0;
    axi_if.arready = 1'b0;
    axi_if.rvalid = 1'b0;
    axi_if.rdata = '0;
    axi_if.rresp = '0;
    axi_if.rlast = 1'b0;
  end

  // WATCHDOG
  always @(posedge clk) begin
    control.cycle++;
    if (control.cycle > max_cycles)
      $fatal(1, "watchdog: test %s ran past %0d cycles", test_name, max_cycles);
  end

  // MONITORS
  // Every transfer the block accepts or sends goes to the reference model in
  // the cycle it happens. A register write counts once both its address and
  // data are taken.
  int unsigned write_addr[$];
  int unsigned write_data[$];
  longint unsigned syn_beats;
  longint unsigned res_beats;
  longint unsigned res_packets;
  int unsigned res_packet_beats;
  logic [63:0] res_header;
  byte message[256];
  bit violation_seen;
  longint unsigned res_flags[5];  // converged, truncated, aborted, graph and parity error

  bit syn_in_packet;  // a round's header is taken and its tlast not yet
  int unsigned syn_ctx;  // context of the round being taken
  bit beat_first;

  function automatic bit closes_context(int unsigned addr, int unsigned data, int unsigned ctx);
    addr &= 'hFFFC;
    if (ctx >= NumCtx) return 0;
    return (addr == ctx_reg(ctx, CtxCmd) && data[0]) || (addr == ctx_reg(ctx, CtxCfg0) && !data[0]);
  endfunction

  function automatic void syn_beat_taken();
    stamp_windows(1'b0);
    if (!syn_in_packet) syn_ctx = hdr_ctx(syn_if.tdata);
    lbvm_beat(syn_if.tdata, int'(syn_if.tlast));
    if (syn_if.tlast) stamp_windows(1'b1);
    syn_in_packet = !syn_if.tlast;
    syn_beats++;
  endfunction

  // With +abort_hold the round port must stay low for the three cycles after
  // each CMD.abort write of a built context.
  bit abort_hold_check;
  int unsigned abort_hold_left;
  int unsigned abort_holds;

  function automatic bit is_abort(int unsigned addr, int unsigned data);
    addr &= 'hFFFC;
    return addr >= CtxBase && addr < CtxBase + CtxStride * NumCtx && addr % CtxStride == CtxCmd && data[0];
  endfunction

  // A SEQ read tells the model which windows the block has formed, so a
  // read that returns before a swap is pushed shows they keep their bank.
  int unsigned read_addr[$];
  bit trace_registers;

  always @(posedge clk) begin
    if (rst_n) begin
      if (axil_if.arvalid && axil_if.arready) read_addr.push_back(axil_if.araddr);
      if (axil_if.rvalid && axil_if.rready && read_addr.size() > 0) begin
        int unsigned addr;
        addr = read_addr.pop_front() & 'hFFFC;
        if (addr >= CtxBase && addr < CtxBase + CtxStride * NumCtx && addr % CtxStride == CtxSeq)
          lbvm_seq_seen(int'((addr - CtxBase) / CtxStride), axil_if.rdata);
        if (trace_registers) $display("[%0d] register read %h: %h", control.cycle, addr, axil_if.rdata);
      end

      if (axil_if.awvalid && axil_if.awready) write_addr.push_back(axil_if.awaddr);
      if (axil_if.wvalid && axil_if.wready) write_data.push_back(axil_if.wdata);

      // A round beat taken in the cycle of a write that closes its context
      // belongs to the experiment the write ends, so the model takes it first.
      // A tlast taken there completes its round and may form a window.
      beat_first = 0;
      if (syn_if.tvalid && syn_if.tready) begin
        int unsigned beat_ctx;
        beat_ctx = syn_in_packet ? syn_ctx : hdr_ctx(syn_if.tdata);
        for (int k = 0; k < write_addr.size() && k < write_data.size(); k++)
          if (closes_context(write_addr[k], write_data[k], beat_ctx)) beat_first = 1;
      end
      if (beat_first) syn_beat_taken();

      // Round port held after an abort
      if (abort_hold_left > 0) begin
        if (syn_if.tready)
          control.fail($sformatf("s_axis_syn_tready high %0d cycles after a CMD.abort write",
                                 4 - abort_hold_left));
        abort_hold_left--;
      end

      while (write_addr.size() > 0 && write_data.size() > 0) begin
        if (trace_registers)
          $display("[%0d] register write %h: %h", control.cycle, write_addr[0], write_data[0]);
        if (abort_hold_check && is_abort(write_addr[0], write_data[0])) begin
          abort_hold_left = 3;
          abort_holds++;
        end
        lbvm_reg_write(write_addr.pop_front(), write_data.pop_front());
      end

      if (syn_if.tvalid && syn_if.tready && !beat_first) syn_beat_taken();

      if (res_if.tvalid && res_if.tready) begin
        lbvm_res_beat(res_if.tdata, int'(res_if.tlast));
        if (res_packet_beats == 0) begin
          res_header = res_if.tdata;
          for (int flag = 0; flag < 5; flag++) res_flags[flag] += longint'(res_if.tdata[3+flag]);
        end
        res_beats++;
        res_packet_beats++;
        if (res_if.tlast) begin
          res_packets++;
          if (lbvm_res_check(message) != 0) begin
            string text;
            text = model_text(message);
            control.fail($sformatf(
                         "result %0d (%0d beats, header %h): %s",
                         res_packets,
                         res_packet_beats,
                         res_header,
                         text
                         ));
          end
          res_packet_beats = 0;
          if (!violation_seen && lbvm_violations(message) != 0) begin
            string text;
            text = model_text(message);
            violation_seen = 1;
            control.fail($sformatf("model invariant after result %0d: %s", res_packets, text));
          end
        end
      end
    end else begin
      abort_hold_left = 0;
    end
  end

  // PORT RULES
  // While the block is in reset every ready, valid and irq output is low.
  function automatic bit outputs_quiet();
    return !syn_if.tready && !res_if.tvalid && !axil_if.awready && !axil_if.wready
        && !axil_if.arready && !axil_if.bvalid && !axil_if.rvalid && !axi_if.arvalid && !irq;
  endfunction

  // At power-on the flops start random and the reset has no edge to act on
  // until the first clock edge, so the check starts one edge later there.
  bit powered = 0;
  int unsigned edges_in_reset = 0;
  always @(posedge clk) edges_in_reset <= rst_n ? 0 : edges_in_reset + 1;

  always @(posedge clk) begin
    if (block_in_reset && (powered || edges_in_reset > 0) && !outputs_quiet())
      control.fail($sformatf(
                   "an output is active in reset: syn tready %b res tvalid %b awready %b wready %b arready %b bvalid %b rvalid %b m_axi arvalid %b irq %b",
                   syn_if.tready,
                   res_if.tvalid,
                   axil_if.awready,
                   axil_if.wready,
                   axil_if.arready,
                   axil_if.bvalid,
                   axil_if.rvalid,
                   axi_if.arvalid,
                   irq
                   ));
  end

  always @(negedge rst_n) begin
    #1;
    if (powered && !rst_n && !outputs_quiet())
      control.fail("an output stays active after rst_n falls");
  end

  // Control outputs are never unknown once the block is out of reset, and a
  // payload is known while its valid is high.
  property known(logic signal);
    @(posedge clk) disable iff (block_in_reset) !$isunknown(
        signal
    );
  endproperty

  property known_when(logic valid, logic [127:0] payload);
    @(posedge clk) disable iff (block_in_reset) valid |-> !$isunknown(
        payload
    );
  endproperty

  syn_tready_known :
  assert property (known(syn_if.tready))
  else control.fail("s_axis_syn_tready unknown");
  res_tvalid_known :
  assert property (known(res_if.tvalid))
  else control.fail("m_axis_res_tvalid unknown");
  res_payload_known :
  assert property (known_when(res_if.tvalid, {res_if.tlast, res_if.tdata}))
  else control.fail("m_axis_res_tdata or tlast unknown while valid");
  irq_known :
  assert property (known(irq))
  else control.fail("irq unknown");
  awready_known :
  assert property (known(axil_if.awready))
  else control.fail("s_axil_awready unknown");
  wready_known :
  assert property (known(axil_if.wready))
  else control.fail("s_axil_wready unknown");
  bvalid_known :
  assert property (known(axil_if.bvalid))
  else control.fail("s_axil_bvalid unknown");
  bresp_known :
  assert property (known_when(axil_if.bvalid, 128'(axil_if.bresp)))
  else control.fail("s_axil_bresp unknown while valid");
  arready_known :
  assert property (known(axil_if.arready))
  else control.fail("s_axil_arready unknown");
  rvalid_known :
  assert property (known(axil_if.rvalid))
  else control.fail("s_axil_rvalid unknown");
  rdata_known :
  assert property (known_when(axil_if.rvalid, {axil_if.rresp, axil_if.rdata}))
  else control.fail("s_axil_rdata or rresp unknown while valid");
  m_arvalid_known :
  assert property (known(axi_if.arvalid))
  else control.fail("m_axi_arvalid unknown");
  m_rready_known :
  assert property (known(axi_if.rready))
  else control.fail("m_axi_rready unknown");

  // A valid output holds with its payload until taken.
  property held(logic valid, logic ready, logic [127:0] payload);
    @(posedge clk) disable iff (block_in_reset) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  res_held :
  assert property (held(res_if.tvalid, res_if.tready, {res_if.tlast, res_if.tdata}))
  else control.fail("m_axis_res beat changed or dropped before it was taken");
  b_held :
  assert property (held(axil_if.bvalid, axil_if.bready, 128'(axil_if.bresp)))
  else control.fail("s_axil write response changed or dropped before it was taken");
  r_held :
  assert property (held(axil_if.rvalid, axil_if.rready, {axil_if.rresp, axil_if.rdata}))
  else control.fail("s_axil read data changed or dropped before it was taken");
  m_ar_held :
  assert property (held(
      axi_if.arvalid, axi_if.arready, {axi_if.arburst, axi_if.arsize, axi_if.arlen, axi_if.araddr}
  ))
  else control.fail("m_axi read request changed or dropped before it was taken");

  // A response only answers a request: count requests taken against responses.
  int write_pending;
  int read_pending;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending <= 0;
      read_pending  <= 0;
    end else begin
      write_pending <= write_pending + int'(axil_if.awvalid && axil_if.awready)
          - int'(axil_if.bvalid && axil_if.bready);
      read_pending <= read_pending + int'(axil_if.arvalid && axil_if.arready)
          - int'(axil_if.rvalid && axil_if.rready);
    end
  end
  b_after_aw :
  assert property (@(posedge clk) disable iff (block_in_reset)
    axil_if.bvalid |-> write_pending > 0 || (axil_if.awvalid && axil_if.awready))
  else control.fail("s_axil write response without a request");
  r_after_ar :
  assert property (@(posedge clk) disable iff (block_in_reset)
    axil_if.rvalid |-> read_pending > 0 || (axil_if.arvalid && axil_if.arready))
  else control.fail("s_axil read data without a request");

  // The interrupt follows the model's status and enable whenever both are known.
  task automatic check_irq();
    int unsigned status;
    int unsigned enable;
    if (lbvm_reg_predict(
            RegIrqStatus, status
        ) != 0 && lbvm_reg_predict(
            RegIrqEnable, enable
        ) != 0) begin
      if (irq !== ((status & enable) != 0))
        control.fail($sformatf("irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", irq, status, enable));
    end
  endtask

  // RESET
  // rst_n falls between clock edges and the model takes the same reset. The
  // drivers drop their transfers at the next edge, and the stream thread
  // ends before the release.
  bit stream_running;

  task automatic reset_block(int unsigned cycles, bit probe);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    control.stop = 1;
    control.in_reset = 1;
    lbvm_reset();
    stamp_reset();
    write_addr.delete();
    write_data.delete();
    read_addr.delete();
    res_packet_beats = 0;
    syn_in_packet = 0;
    repeat (cycles) @(posedge clk);
    wait (!stream_running);
    @(posedge clk);
    syn_driver.idle();
    host.idle();
    control.stop = 0;
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    control.in_reset = 0;
    powered = 1;
    if (probe) first_cycle_probe();
  endtask

  // In the first cycle after the release a round header, a register write,
  // a register read and result backpressure are all offered, and the block
  // must take the three requests in that very cycle. The round goes to a
  // context that reset has disabled, so it is a bad packet.
  task automatic first_cycle_probe();
    int unsigned expected;
    bit syn_taken;
    bit aw_taken;
    bit w_taken;
    bit ar_taken;
    res_sink.always_ready = 1;
    res_if.tready <= 1'b1;
    syn_if.tvalid <= 1'b1;
    syn_if.tdata <= 64'h0000_0000_0000_0008;  // context 0, first round, round 0
    syn_if.tlast <= 1'b0;
    axil_if.awvalid <= 1'b1;
    axil_if.awaddr <= 16'(RegIrqEnable);
    axil_if.wvalid <= 1'b1;
    axil_if.wdata <= 32'h0000_003F;
    axil_if.wstrb <= 4'hF;
    axil_if.bready <= 1'b1;
    axil_if.arvalid <= 1'b1;
    axil_if.araddr <= 16'(RegId);
    axil_if.rready <= 1'b1;
    @(posedge clk);
    syn_taken = syn_if.tready;
    aw_taken  = axil_if.awready;
    w_taken   = axil_if.wready;
    ar_taken  = axil_if.arready;
    if (!(syn_taken && aw_taken && w_taken && ar_taken))
      control.fail($sformatf(
                   "first cycle after reset: s_axis_syn tready %b awready %b wready %b arready %b",
                   syn_taken,
                   aw_taken,
                   w_taken,
                   ar_taken
                   ));
    if (aw_taken) axil_if.awvalid <= 1'b0;
    if (w_taken) axil_if.wvalid <= 1'b0;
    if (ar_taken) axil_if.arvalid <= 1'b0;
    if (syn_taken) begin
      syn_if.tdata <= 64'h0000_0000_0000_00A5;
      syn_if.tlast <= 1'b1;
    end
    res_sink.always_ready = 0;

    // Finish every transfer
    fork
      begin
        if (syn_taken) begin
          do @(posedge clk); while (!syn_if.tready);
        end else begin
          do @(posedge clk); while (!syn_if.tready);
          syn_if.tdata <= 64'h0000_0000_0000_00A5;
          syn_if.tlast <= 1'b1;
          do @(posedge clk); while (!syn_if.tready);
        end
        syn_driver.idle();
      end
      begin
        while (!(axil_if.awvalid == 1'b0 && axil_if.wvalid == 1'b0)) begin
          @(posedge clk);
          if (axil_if.awready) axil_if.awvalid <= 1'b0;
          if (axil_if.wready) axil_if.wvalid <= 1'b0;
        end
        while (!(axil_if.bvalid && axil_if.bready)) @(posedge clk);
        axil_if.bready <= 1'b0;
      end
      begin
        while (axil_if.arvalid) begin
          @(posedge clk);
          if (axil_if.arready) axil_if.arvalid <= 1'b0;
        end
        while (!(axil_if.rvalid && axil_if.rready)) @(posedge clk);
        axil_if.rready <= 1'b0;
        if (lbvm_reg_predict(RegId, expected) == 0) control.fail("model does not predict ID");
        else if (axil_if.rdata != expected)
          control.fail(
              $sformatf(
              "ID read in the first cycle after reset: %h, model %h", axil_if.rdata, expected));
      end
    join
    repeat (4) @(posedge clk);
    check_irq();
  endtask

  // TABLES AND CONFIGURATION
  // Table words go through the indirect window. Selection, entry and word are
  // written only where the window's own increment does not already point at
  // the next word.
  task automatic load_tables(tb_case test_case);
    int unsigned table_id = '1;
    int unsigned entry = '1;
    int unsigned word = '1;
    int unsigned delay_percent = host.delay_percent;
    // Table loads run without host delays, except under the backpressure test
    if (test_name != "backpressure") host.delay_percent = 0;
    struct_update_begin();
    foreach (test_case.tbl_id[i]) begin
      if (test_case.tbl_id[i] != table_id) begin
        table_id = test_case.tbl_id[i];
        host.write(RegTblSel, table_id);
        entry = '1;
        word  = '1;
      end
      if (test_case.tbl_entry[i] != entry) begin
        entry = test_case.tbl_entry[i];
        host.write(RegTblEntry, entry);
      end
      if (test_case.tbl_word[i] != word) begin
        word = test_case.tbl_word[i];
        host.write(RegTblWord, word);
      end
      host.write(RegTblData, test_case.tbl_data[i]);
      word++;
      if (word == table_words(table_id)) begin
        word = 0;
        entry++;
      end
      if (control.stop) break;
    end
    struct_update_end();
    host.delay_percent = delay_percent;
    $display("[%0d] %0d table words written", control.cycle, test_case.tbl_id.size());
  endtask

  // Structural tables are written only inside the grant
  task automatic struct_update_begin();
    int unsigned ctrl;
    int unsigned status = 0;
    longint unsigned since = control.cycle;
    void'(lbvm_reg_predict(RegCtrl, ctrl));
    host.write(RegCtrl, ctrl | 2);
    while (!status[0] && !control.stop) begin
      host.read(RegGstatus, status);
      if (control.cycle - since > stall_cycles) begin
        control.fail($sformatf("GSTATUS.struct_grant still clear %0d cycles after CTRL.struct_update",
                               stall_cycles));
        $fatal(1, "hang");
      end
    end
    if (!control.stop) lbvm_struct_granted();
  endtask

  task automatic struct_update_end();
    int unsigned ctrl;
    void'(lbvm_reg_predict(RegCtrl, ctrl));
    if (!control.stop) host.write(RegCtrl, ctrl & ~32'd2);
  endtask

  // A RELAY value given on the command line follows the case's own, so a
  // case can also run with the relay controller off.
  bit relay_override;
  int unsigned relay_value;

  task automatic apply_config(tb_case test_case);
    foreach (test_case.cfg_addr[i]) host.write(test_case.cfg_addr[i], test_case.cfg_data[i]);
    if (relay_override) host.write(RegRelay, relay_value);
    if (osd_override) host.write(RegOsd, osd_value);
    decode_rules_writes();
  endtask

  // STREAM
  // Returns when the stream is sent or a stop request comes.
  task automatic run_stream(tb_item stream[$]);
    stream_running = 1;
    foreach (stream[i]) begin
      if (control.stop) break;
      case (stream[i].kind)
        ItemPacket: syn_driver.send_packet(stream[i]);
        ItemWait:
        for (int unsigned n = 0; n < stream[i].value && !control.stop; n++) @(posedge clk);
        ItemWrite: host.write(stream[i].addr, stream[i].value);
        ItemQuiesce: wait_results($sformatf("stream item %0d", i));
        default: ;
      endcase
    end
    stream_running = 0;
  endtask

  // Waits until the model has no result outstanding. The wait fails when no
  // result beat arrives for stall_cycles while results are due.
  task automatic wait_results(string where);
    longint unsigned quiet_since = control.cycle;
    longint unsigned beats_seen = res_beats;
    while (lbvm_outstanding(
        -1
    ) > 0 && !control.stop) begin
      @(posedge clk);
      if (res_beats != beats_seen) begin
        beats_seen  = res_beats;
        quiet_since = control.cycle;
      end
      if (control.cycle - quiet_since > stall_cycles) begin
        string counts = "";
        for (int ctx = 0; ctx < int'(NumCtx); ctx++)
        counts = {counts, $sformatf(" ctx%0d:%0d", ctx, lbvm_outstanding(ctx))};
        control.fail(
            $sformatf(
            "hang at %s: no result for %0d cycles, outstanding%s", where, stall_cycles, counts));
        $fatal(1, "hang");
      end
    end
  endtask

  // REGISTER CHECK
  // Reads every address whose value the model predicts. Only called while
  // nothing is in flight.
  int unsigned check_addr[$];

  // LEGS and UNCONVERGED read zero until those counters are built, so only the
  // relay tests compare them (relay_end).
  initial begin
    for (int unsigned addr = 0; addr < CtxBase; addr += 4)
    if (!(addr inside {'h070, 'h074})) check_addr.push_back(addr);
    for (int unsigned ctx = 0; ctx < CtxLimit; ctx++)
    for (int unsigned offset = 0; offset < CtxStride; offset += 4)
    check_addr.push_back(ctx_reg(ctx, offset));
    check_addr.push_back('h0400);
    check_addr.push_back('h1000);
    check_addr.push_back('h8000);
    check_addr.push_back('hFFFC);
  end

  task automatic check_registers(string when);
    int unsigned predicted = 0;
    foreach (check_addr[i]) begin
      int unsigned expected;
      int unsigned value;
      if (lbvm_reg_predict(check_addr[i], expected) == 0) continue;
      host.read(check_addr[i], value);
      predicted++;
      if (value != expected)
        control.fail($sformatf(
                     "%s: register %h reads %h, model %h", when, check_addr[i], value, expected));
    end
    if (predicted == 0) control.fail($sformatf("%s: the model predicts no register", when));
    check_irq();
    $display("[%0d] %s: %0d registers checked", control.cycle, when, predicted);
  endtask

  // Random writes to every writable register except the table data port,
  // which would change tables, with reads after each round. Context enables
  // are drawn too, so some configurations are refused and some taken.
  task automatic register_walk();
    int unsigned writable[$];
    writable.push_back(RegCtrl);
    writable.push_back(RegAlphaBeta);
    writable.push_back(RegIrqStatus);
    writable.push_back(RegIrqEnable);
    writable.push_back(RegRelay);
    writable.push_back(RegPwlShift);
    writable.push_back(RegTblSel);
    writable.push_back(RegTblEntry);
    writable.push_back(RegTblWord);
    writable.push_back(RegTblErr);
    writable.push_back('h03C);  // OSD
    writable.push_back('h080);  // DESC0
    writable.push_back('h084);  // DESC1
    writable.push_back('h088);  // DESC2
    writable.push_back(RegId);
    writable.push_back(RegBuild);
    writable.push_back(RegVersion);
    writable.push_back('h040);
    writable.push_back('h0F0);
    for (int unsigned ctx = 0; ctx < CtxLimit; ctx++) begin
      writable.push_back(ctx_reg(ctx, CtxCfg0));
      writable.push_back(ctx_reg(ctx, CtxCfg1));
      writable.push_back(ctx_reg(ctx, CtxBudget));
      writable.push_back(ctx_reg(ctx, CtxPosMap0));
      writable.push_back(ctx_reg(ctx, CtxPosMap1));
      writable.push_back(ctx_reg(ctx, CtxPosMap2));
      writable.push_back(ctx_reg(ctx, CtxCmd));
      writable.push_back(ctx_reg(ctx, CtxStatus));
      writable.push_back(ctx_reg(ctx, CtxSeq));
    end

    for (int round = 0; round < 4; round++) begin
      writable.shuffle();
      foreach (writable[i]) begin
        int unsigned data = 32'(test_random.next());
        // Half of the configurations are drawn inside the legal ranges
        if ((writable[i] & (CtxStride - 1)) == CtxCfg0 && writable[i] >= CtxBase && test_random.chance(
                50
            ))
          data = 32'(test_random.range(
              0, 1
          )) | (32'(test_random.range(
              1, 32
          )) << 8) | (32'(test_random.range(
              1, 32
          )) << 16) | (32'(test_random.range(
              1, 3
          )) << 24);
        if ((writable[i] & (CtxStride - 1)) == CtxCfg1 && writable[i] >= CtxBase && test_random.chance(
                50
            ))
          data = 32'(test_random.range(1, 512)) | (32'(test_random.range(0, 20)) << 16);
        host.write(writable[i], data);
      end
      check_registers($sformatf("register walk %0d", round));
    end
  endtask

  // END OF TEST
  task automatic finish_test();
    int unsigned settle = 2000;
    wait_results("end of stream");
    repeat (settle) @(posedge clk);
    if (lbvm_outstanding(-1) != 0) control.fail("results outstanding at the end");
    check_registers("end of test");
    if (!violation_seen && lbvm_violations(message) != 0)
      control.fail($sformatf("model invariant: %s", model_text(message)));
    $display("[%0d] %0d beats in, %0d result packets out", control.cycle, syn_beats, res_packets);
    $display(
        "results: %0d converged, %0d truncated, %0d aborted, %0d graph error, %0d parity error",
        res_flags[0], res_flags[1], res_flags[2], res_flags[3], res_flags[4]);
    report_counters();
    if (abort_hold_check) begin
      $display("round port held after %0d CMD.abort writes", abort_holds);
      if (abort_holds == 0) control.fail("+abort_hold: no CMD.abort write was made");
    end
    osd_end();
    decode_rules_end();
    report_leg_gaps();
    if ($test$plusargs("perf")) report_perf();
    if (control.errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, control.errors);
    $display("PASS %s", test_name);
    $finish;
  endtask

  // Performance counters, printed for the measurement targets
  task automatic report_counters();
    string names[11] = '{
        "DECODE_CYCLES",
        "RECORDS",
        "EDGES",
        "STALLS",
        "IDLE_PRIOR",
        "IDLE_INGEST",
        "IDLE_CARRY",
        "FIRST_PRIOR",
        "WINDOWS",
        "ITERATIONS",
        "RESULTS"
    };
    int unsigned addrs[11] = '{
        'h048,
        'h04C,
        'h050,
        'h054,
        'h058,
        'h05C,
        'h060,
        'h064,
        'h068,
        'h06C,
        'h040
    };
    int unsigned value[11];
    foreach (addrs[i]) begin
      host.read(addrs[i], value[i]);
      $display("counter %s %0d", names[i], value[i]);
    end
    if (value[0] != 0)
      $display(
          "edge utilization %0.1f%% over %0d decode cycles",
          100.0 * real'(value[2]) / (128.0 * real'(value[0])),
          value[0]
      );
    if (value[9] != 0)
      $display("decode cycles per iteration %0.1f", real'(value[0]) / real'(value[9]));
  endtask

  `include "tb_perf.svh"

  // STREAM CHANGES PER TEST
  task automatic inject_bad_packets(tb_case test_case, ref tb_item stream[$]);
    int unsigned contexts[$];
    int unsigned disabled = CtxLimit;
    tb_item inserted[$];

    tb_stream_edit::busy_contexts(stream, 2, contexts);
    if (contexts.size() == 0) begin
      control.fail("bad_packets: the case has no context with two rounds");
      return;
    end

    // Context disabled: the first implemented context the case leaves off
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      if (!test_case.enabled(ctx)) begin
        disabled = ctx;
        break;
      end
    end
    if (disabled == CtxLimit) disabled = NumCtx;
    begin
      int positions[$];
      tb_item packet;
      tb_stream_edit::packets_of(stream, contexts[0], positions);
      packet = stream[positions[test_random.range(0, positions.size()-1)]].copy();
      packet.data[0][2:0] = 3'(disabled);
      packet.injected = 1;
      inserted = {packet};
      edit.insert_and_replay(stream, test_random.range(0, stream.size() - 1), inserted, 0);
    end

    // Closed context: a header without first_round, then a first round that
    // is not round 0, both before the experiment opens
    begin
      int positions[$];
      int unsigned ctx = contexts[test_random.range(0, contexts.size()-1)];
      tb_item no_first;
      tb_item late_first;
      tb_stream_edit::packets_of(stream, ctx, positions);
      foreach (positions[k]) begin
        if (stream[positions[k]].first_round()) begin
          no_first = stream[positions[k]].copy();
          no_first.data[0][3] = 1'b0;
          no_first.data[0][4] = 1'b0;
          no_first.injected = 1;
          late_first = stream[positions[k]].copy();
          late_first.data[0] = hdr_with_round(late_first.data[0], 5);
          late_first.injected = 1;
          inserted = {no_first, late_first};
          edit.insert_and_replay(stream, positions[k], inserted, 0);
          break;
        end
      end
      if (no_first == null)
        control.fail($sformatf("bad_packets: context %0d has no first round", ctx));
    end

    // Packets that truncate an open experiment, each followed by a replay
    for (int kind = 0; kind < 4; kind++) begin
      int unsigned ctx = contexts[test_random.range(0, contexts.size()-1)];
      int position = edit.pick_mid_experiment(stream, ctx);
      tb_item bad;
      if (position < 0) begin
        control.fail($sformatf("bad_packets: context %0d has no round inside an experiment", ctx));
        continue;
      end
      bad = stream[position].copy();
      inserted = {bad};
      case (kind)
        0: bad.data[0] = hdr_with_round(bad.data[0], bad.round() + 2);
        1: begin
          // tlast early
          void'(bad.data.pop_back());
          void'(bad.last.pop_back());
          bad.last[bad.last.size()-1] = 1'b1;
        end
        2: begin
          // tlast missing on the last payload beat: the packet runs on to
          // the next beat with tlast, which follows at once
          tb_item tail = new(ItemPacket);
          bad.last[bad.last.size()-1] = 1'b0;
          tail.add_beat(64'h0123_4567_89AB_CDEF, 1'b1);
          tail.injected = 1;
          inserted.push_back(tail);
        end
        default: begin
          // first_round on an open context
          bad = stream[tb_stream_edit::experiment_start(stream, position)].copy();
          inserted = {bad};
        end
      endcase
      bad.injected = 1;
      edit.insert_and_replay(stream, position, inserted, 1);
    end
  endtask

  // One abort in every context that has an experiment, each followed by a
  // replay of that experiment
  task automatic inject_aborts(ref tb_item stream[$]);
    int unsigned contexts[$];
    tb_stream_edit::busy_contexts(stream, 2, contexts);
    if (contexts.size() == 0) begin
      control.fail("abort: the case has no context with two rounds");
      return;
    end
    foreach (contexts[k]) begin
      int position = edit.pick_mid_experiment(stream, contexts[k]);
      tb_item abort = new(ItemWrite);
      tb_item inserted[$];
      if (position < 0) begin
        control.fail($sformatf("abort: context %0d has no round inside an experiment", contexts[k]
                     ));
        continue;
      end
      abort.addr = ctx_reg(contexts[k], CtxCmd);
      abort.value = 1;
      abort.injected = 1;
      inserted = {abort};
      edit.insert_and_replay(stream, position, inserted, 1);
    end
  endtask

  task automatic show_stream(tb_item stream[$]);
    foreach (stream[i]) begin
      case (stream[i].kind)
        ItemPacket: begin
          string beats = "";
          foreach (stream[i].data[b])
          beats = {beats, $sformatf(" %h%s", stream[i].data[b], stream[i].last[b] ? "L" : "")};
          $display("stream %0d: ctx %0d round %0d%s%s%s:%s", i, stream[i].ctx(), stream[i].round(),
                   stream[i].first_round() ? " first" : "", stream[i].final_round() ? " final" : "",
                   stream[i].injected ? " injected" : "", beats);
        end
        ItemWait:  $display("stream %0d: wait %0d", i, stream[i].value);
        ItemWrite: $display("stream %0d: write %h to %h", i, stream[i].value, stream[i].addr);
        default:   $display("stream %0d: wait for results", i);
      endcase
    end
  endtask

  `include "tb_relay_tests.svh"
  `include "tb_host_tests.svh"
  `include "tb_parity.svh"
  `include "tb_decode_count.svh"
  `include "tb_carry_release.svh"
  `include "tb_prior_tests.svh"
  `include "tb_ring_tests.svh"
  `include "tb_osd.svh"
  `include "tb_decode_rules.svh"
  `include "tb_spec_tests.svh"
  `include "tb_abort_held.svh"
  `include "tb_abort_close.svh"

  // MAIN
  initial begin : main
    tb_case test_case;
    tb_item stream[$];
    tb_random random;
    longint unsigned plus_value;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("case=%s", case_dir));
    void'($value$plusargs("seed=%d", seed));
    if ($value$plusargs("max_cycles=%d", plus_value)) max_cycles = plus_value;
    if ($value$plusargs("stall_cycles=%d", plus_value)) stall_cycles = plus_value;
    control.stall_limit = stall_cycles;
    if ($value$plusargs("relay=%h", relay_value)) relay_override = 1;
    if ($value$plusargs("osd=%h", osd_value)) osd_override = 1;
    trace_registers = $test$plusargs("trace_registers");
    abort_hold_check = $test$plusargs("abort_hold");
    $display("test %s case %s seed %0d build relay %0d heat %0d corr %0d", test_name, case_dir,
             seed, HasRelay, HasHeat, HasCorr);

    lbvm_init(NumCtx, SlotWords, CsWords, NumRecords, HasRelay, HasHeat, HasCorr);
    lbvm_host_init(MechEntries, ObsEntries, BndEntries, SchedEntries, NumSchedules);
    test_random = new(seed, 1);
    random = new(seed, 2);
    syn_driver = new(syn_if, random, control);
    random = new(seed, 3);
    res_sink = new(res_if, random);
    random = new(seed, 4);
    host = new(axil_if, random, control);
    random = new(seed, 5);
    memory = new(axi_if, random, control);
    random = new(seed, 6);
    edit = new(random);

    case (test_name)
      "backpressure": begin
        syn_driver.gap_percent = 50;
        syn_driver.gap_max = 12;
        res_sink.ready_percent = 30;
        res_sink.stall_percent = 10;
        res_sink.stall_max = 400;
        host.delay_percent = 50;
        host.delay_max = 6;
        memory.ready_percent = 30;
      end
      "case", "reset", "rand_init", "bad_packets", "abort", "zero_syndrome", "registers": ;
      "relay", "relay_reset", "relay_abort": ;
      default:
      if (!host_test(test_name) && !parity_test(test_name) && !decode_count_test(test_name) &&
          !carry_release_test(test_name) && !prior_test(test_name) && !ring_test(test_name) &&
          !osd_test(test_name) && !decode_rules_test(test_name) && !spec_test(test_name) &&
          !abort_held_test(test_name) && !abort_close_test(test_name))
        $fatal(1, "unknown test %s", test_name);
    endcase

    if ($test$plusargs("results_ready")) res_sink.always_ready = 1;

    fork
      res_sink.run();
      memory.run();
    join_none

    // Power-on reset
    repeat (3) @(posedge clk);
    reset_block(5, 1);
    check_registers("after reset");

    if (test_name == "registers") begin
      register_walk();
      reset_block(3, 1);
      check_registers("after the second reset");
    end

    test_case = new(control);
    test_case.load(case_dir);
    if (control.errors != 0) $fatal(1, "cannot load case %s", case_dir);
    decode_rules_edit_case(test_case);
    stream = test_case.stream;

    case (test_name)
      "bad_packets": inject_bad_packets(test_case, stream);
      "abort": inject_aborts(stream);
      "zero_syndrome": tb_stream_edit::zero_syndrome(stream);
      default: ;
    endcase

    if ($test$plusargs("show_stream")) show_stream(stream);
    osd_graph_setup(case_dir, stream);

    if (host_test(test_name)) begin
      run_host_test(test_case, stream);
      finish_test();
    end

    if (parity_test(test_name)) begin
      run_parity_test(test_case, stream);
      finish_test();
    end

    if (decode_count_test(test_name)) begin
      test_decode_hold(test_case, stream);
      finish_test();
    end

    if (carry_release_test(test_name)) begin
      run_carry_release_test(test_case, stream);
      finish_test();
    end

    if (prior_test(test_name)) begin
      run_prior_test(test_case, stream);
      finish_test();
    end

    if (ring_test(test_name)) begin
      run_ring_test(test_case, stream);
      finish_test();
    end

    if (osd_test(test_name)) begin
      run_osd_test(test_case, stream);
      finish_test();
    end

    if (spec_test(test_name)) begin
      run_spec_test(test_case, stream);
      finish_test();
    end

    if (abort_held_test(test_name)) begin
      run_abort_held_test(test_case, stream);
      finish_test();
    end

    if (abort_close_test(test_name)) begin
      run_abort_close_test(test_case, stream);
      finish_test();
    end

    load_tables(test_case);
    apply_config(test_case);

    if (test_name == "reset") begin
      // Reset at a random beat in the middle of the stream, then run the
      // whole case again
      longint unsigned total;
      longint unsigned stop_at;
      total = 0;
      foreach (stream[i]) if (stream[i].is_packet()) total += stream[i].data.size();
      stop_at = syn_beats + longint'(test_random.range(int'(total / 5), int'(total * 4 / 5)));
      stream_running = 1;
      fork
        run_stream(stream);
      join_none
      while (stream_running && syn_beats < stop_at) @(posedge clk);
      repeat (test_random.range(0, 20)) @(posedge clk);
      $display("[%0d] reset after %0d beats, %0d results outstanding", control.cycle, syn_beats,
               lbvm_outstanding(-1));
      reset_block(test_random.range(1, 8), 1);
      check_registers("after the reset in traffic");
      load_tables(test_case);
      apply_config(test_case);
    end

    if (test_name inside {"relay_reset", "relay_abort"}) relay_mid_leg(test_case, stream);
    if (decode_rules_test(test_name)) run_decode_rules_test(test_case, stream);

    run_stream(stream);
    $display("[%0d] stream sent, %0d results outstanding", control.cycle, lbvm_outstanding(-1));
    if (relay_test()) relay_end();
    finish_test();
  end

endmodule
