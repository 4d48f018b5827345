package tb_pkg;

  // REFERENCE MODEL
  import "DPI-C" function void lbvm_init(
    int num_ctx,
    int slot_words,
    int cs_words,
    int num_records,
    int has_relay,
    int has_heat,
    int has_corr
  );
  import "DPI-C" function void lbvm_reset();
  import "DPI-C" function void lbvm_reg_write(
    int unsigned addr,
    int unsigned data
  );
  import "DPI-C" function int lbvm_reg_predict(
    int unsigned addr,
    output int unsigned data
  );
  import "DPI-C" function void lbvm_beat(
    longint unsigned data,
    int last
  );
  import "DPI-C" function void lbvm_res_beat(
    longint unsigned data,
    int last
  );
  import "DPI-C" function int lbvm_res_check(output byte message[256]);
  import "DPI-C" function int lbvm_outstanding(int ctx);
  import "DPI-C" function int lbvm_most_iterations();
  import "DPI-C" function int lbvm_violations(output byte message[256]);
  import "DPI-C" function void lbvm_host_init(
    int mech_entries,
    int obs_entries,
    int bnd_entries,
    int sched_entries,
    int schedules
  );
  import "DPI-C" function void lbvm_struct_granted();
  import "DPI-C" function void lbvm_seq_seen(
    int ctx,
    int unsigned value
  );

  // The model writes a C string into a 256-byte buffer
  function automatic string model_text(byte message[256]);
    string result = "";
    foreach (message[i]) begin
      if (message[i] == 0) break;
      result = {result, string'(message[i])};
    end
    return result;
  endfunction

  // REGISTER MAP
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegBuild = 'h004;
  localparam int unsigned RegCtrl = 'h008;
  localparam int unsigned RegAlphaBeta = 'h00C;
  localparam int unsigned RegIrqStatus = 'h010;
  localparam int unsigned RegIrqEnable = 'h014;
  localparam int unsigned RegRelay = 'h018;
  localparam int unsigned RegPwlShift = 'h01C;
  localparam int unsigned RegTblSel = 'h020;
  localparam int unsigned RegTblEntry = 'h024;
  localparam int unsigned RegTblWord = 'h028;
  localparam int unsigned RegTblData = 'h02C;
  localparam int unsigned RegTblErr = 'h030;
  localparam int unsigned RegGstatus = 'h034;
  localparam int unsigned RegVersion = 'h038;
  localparam int unsigned RegCountersEnd = 'h06C;
  localparam int unsigned RegOsd = 'h03C;
  localparam int unsigned RegOsdWindows = 'h0A0;
  localparam int unsigned RegOsdSolved = 'h0A4;
  localparam int unsigned RegOsdOverflow = 'h0A8;
  localparam int unsigned RegOsdFailed = 'h0AC;
  localparam int unsigned RegOsdCycles = 'h0B0;
  localparam int unsigned CtxBase = 'h100;
  localparam int unsigned CtxStride = 'h40;
  localparam int unsigned CtxCfg0 = 'h00;
  localparam int unsigned CtxCfg1 = 'h04;
  localparam int unsigned CtxBudget = 'h08;
  localparam int unsigned CtxPosMap0 = 'h0C;
  localparam int unsigned CtxPosMap1 = 'h10;
  localparam int unsigned CtxPosMap2 = 'h14;
  localparam int unsigned CtxCmd = 'h18;
  localparam int unsigned CtxStatus = 'h1C;
  localparam int unsigned CtxSeq = 'h20;
  localparam int unsigned CtxLimit = 8;  // context numbers a header can name

  localparam int unsigned NumTables = 11;

  function automatic int unsigned ctx_reg(int unsigned ctx, int unsigned offset);
    return CtxBase + CtxStride * ctx + offset;
  endfunction

  function automatic int unsigned table_words(int unsigned table_id);
    case (table_id)
      0: return lbv_pkg::GraphRecWords;
      1, 2: return 2;
      6: return 33;
      default: return 1;
    endcase
  endfunction

  // ROUND HEADER FIELDS
  function automatic int unsigned hdr_ctx(logic [63:0] beat);
    return int'(beat[2:0]);
  endfunction

  function automatic bit hdr_first(logic [63:0] beat);
    return beat[3];
  endfunction

  function automatic bit hdr_final(logic [63:0] beat);
    return beat[4];
  endfunction

  function automatic int unsigned hdr_round(logic [63:0] beat);
    return int'(beat[31:16]);
  endfunction

  function automatic logic [63:0] hdr_with_round(logic [63:0] beat, int unsigned round);
    logic [63:0] result = beat;
    result[31:16] = 16'(round);
    return result;
  endfunction

  // RANDOM NUMBERS
  // Each component draws from its own xorshift generator, so a seed gives the
  // same stimulus in every simulator and whatever the other components draw.
  class tb_random;
    local longint unsigned state;

    function new(int unsigned seed, int unsigned stream);
      state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 20) ^ longint'(stream);
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    // Uniform in [low, high]
    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + int'(next() % longint'(high - low + 1));
    endfunction

    // True with the given chance in percent
    function bit chance(int unsigned percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // RUN CONTROL
  // Shared by every component: the error count, the stop request used at a
  // reset in mid-traffic, and the cycle count.
  class tb_control;
    int unsigned errors;
    int unsigned max_errors = 10;
    bit stop;  // drivers leave their transfers
    bit in_reset;  // subordinate models drop their transfers
    longint unsigned cycle;
    longint unsigned stall_limit = 400_000;  // longest wait for a handshake

    function void fail(string message);
      errors++;
      $error("%s", message);
      if (errors >= max_errors) $fatal(1, "too many errors");
    endfunction

    // Ends the test when a handshake has waited past the limit
    function void check_wait(longint unsigned since, string what);
      if (cycle - since > stall_limit) begin
        fail($sformatf("%s: no handshake for %0d cycles", what, stall_limit));
        $fatal(1, "hang");
      end
    endfunction
  endclass

  // STREAM ITEMS
  typedef enum {
    ItemPacket,
    ItemWait,
    ItemWrite,
    ItemQuiesce
  } item_kind_e;

  // One packet is the beats up to and including a beat with tlast, or the
  // beats left at the end of the stream.
  class tb_item;
    item_kind_e kind;
    logic [63:0] data[$];
    bit last[$];
    int unsigned value;  // wait cycles or register data
    int unsigned addr;
    bit injected;  // added by a test, left alone by later edits

    function new(item_kind_e kind = ItemPacket);
      this.kind = kind;
    endfunction

    function tb_item copy();
      tb_item result = new(kind);
      result.data = data;
      result.last = last;
      result.value = value;
      result.addr = addr;
      result.injected = injected;
      return result;
    endfunction

    function bit is_packet();
      return kind == ItemPacket && data.size() > 0;
    endfunction

    function int unsigned ctx();
      return hdr_ctx(data[0]);
    endfunction

    function bit first_round();
      return hdr_first(data[0]);
    endfunction

    function bit final_round();
      return hdr_final(data[0]);
    endfunction

    function int unsigned round();
      return hdr_round(data[0]);
    endfunction

    function void add_beat(logic [63:0] beat, bit beat_last);
      data.push_back(beat);
      last.push_back(beat_last);
    endfunction
  endclass

  // WINDOW GRAPHS OF A CASE (graph.txt)
  // Rows of one window shape as lists of window slots, and the boundary
  // entries of its slots as a target round inside the window and a detector.
  class tb_osd_shape;
    int unsigned row_round[$];
    int unsigned row_det[$];
    int unsigned row_start[$];
    int unsigned row_len[$];
    int unsigned slots[$];
    int unsigned bnd_slot[$];
    int unsigned bnd_round[$];
    int unsigned bnd_det[$];
  endclass

  // Detectors of one experiment of a context, from its round packets, and
  // the carries that the committed decisions of its windows send
  class tb_osd_experiment;
    logic [511:0] det[$];
    logic [511:0] carry[$];
    bit broken;  // a window without decisions at the ports: carries unknown
  endclass

  // CASE FOLDER
  class tb_case;
    string dir;
    int unsigned cfg_addr[$];
    int unsigned cfg_data[$];
    int unsigned tbl_id[$];
    int unsigned tbl_entry[$];
    int unsigned tbl_word[$];
    int unsigned tbl_data[$];
    tb_item stream[$];
    tb_control control;

    function new(tb_control control);
      this.control = control;
    endfunction

    local function int open_file(string name);
      int fd = $fopen({dir, "/", name}, "r");
      if (fd == 0) control.fail($sformatf("cannot open %s/%s", dir, name));
      return fd;
    endfunction

    local function bit blank_line(string line);
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "#") return 1;
        if (line[i] != " " && line[i] != "\t" && line[i] != "\n" && line[i] != 8'd13) return 0;
      end
      return 1;
    endfunction

    function void load(string case_dir);
      int fd;
      string line;
      dir = case_dir;

      // Register writes
      fd  = open_file("config.txt");
      if (fd == 0) return;
      while ($fgets(
          line, fd
      )) begin
        int unsigned addr;
        int unsigned data;
        if (blank_line(line)) continue;
        if ($sscanf(line, "%h %h", addr, data) != 2) begin
          control.fail($sformatf("config.txt: bad line '%s'", line));
          continue;
        end
        cfg_addr.push_back(addr);
        cfg_data.push_back(data);
      end
      $fclose(fd);

      // Table words
      fd = open_file("tables.txt");
      if (fd == 0) return;
      while ($fgets(
          line, fd
      )) begin
        int unsigned id;
        int unsigned entry;
        int unsigned word;
        int unsigned data;
        if (blank_line(line)) continue;
        if ($sscanf(line, "%h %h %h %h", id, entry, word, data) != 4) begin
          control.fail($sformatf("tables.txt: bad line '%s'", line));
          continue;
        end
        tbl_id.push_back(id);
        tbl_entry.push_back(entry);
        tbl_word.push_back(word);
        tbl_data.push_back(data);
      end
      $fclose(fd);

      // Input stream
      fd = open_file("stream.txt");
      if (fd == 0) return;
      begin
        tb_item packet;
        while ($fgets(
            line, fd
        )) begin
          string  tag;
          tb_item item;
          if (blank_line(line)) continue;
          void'($sscanf(line, "%s", tag));
          case (tag)
            "B": begin
              int unsigned beat_last;
              logic [63:0] beat;
              if ($sscanf(line, "B %d %h", beat_last, beat) != 2) begin
                control.fail($sformatf("stream.txt: bad line '%s'", line));
                continue;
              end
              if (packet == null) begin
                packet = new(ItemPacket);
                stream.push_back(packet);
              end
              packet.add_beat(beat, beat_last != 0);
              if (beat_last != 0) packet = null;
            end
            "W": begin
              item = new(ItemWait);
              void'($sscanf(line, "W %d", item.value));
              stream.push_back(item);
            end
            "X": begin
              item = new(ItemWrite);
              if ($sscanf(line, "X %h %h", item.addr, item.value) != 2)
                control.fail($sformatf("stream.txt: bad line '%s'", line));
              stream.push_back(item);
            end
            "Q": begin
              item = new(ItemQuiesce);
              stream.push_back(item);
            end
            default: control.fail($sformatf("stream.txt: bad line '%s'", line));
          endcase
        end
      end
      $fclose(fd);
      if (stream.size() == 0) control.fail($sformatf("%s: empty stream", dir));
    endfunction

    // Contexts enabled by the case's configuration
    function bit enabled(int unsigned ctx);
      bit result = 0;
      foreach (cfg_addr[i]) if (cfg_addr[i] == ctx_reg(ctx, CtxCfg0)) result = cfg_data[i][0];
      return result;
    endfunction
  endclass

  // STREAM EDITS
  // Used by the tests that change a case's stream: bad packets, aborts and
  // an all-zero syndrome. Packets are located by their position in the list.
  class tb_stream_edit;
    tb_random random;

    function new(tb_random random);
      this.random = random;
    endfunction

    // Positions of the packets of one context, in order
    static function void packets_of(ref tb_item stream[$], input int unsigned ctx,
                                    ref int positions[$]);
      positions.delete();
      foreach (stream[i]) begin
        if (stream[i].is_packet() && !stream[i].injected && stream[i].ctx() == ctx)
          positions.push_back(i);
      end
    endfunction

    // Contexts that have at least the given number of packets
    static function void busy_contexts(ref tb_item stream[$], input int unsigned min_packets,
                                       ref int unsigned contexts[$]);
      int positions[$];
      contexts.delete();
      for (int unsigned ctx = 0; ctx < CtxLimit; ctx++) begin
        packets_of(stream, ctx, positions);
        if (positions.size() >= min_packets) contexts.push_back(ctx);
      end
    endfunction

    // Every payload beat cleared, so every detector is zero
    static function void zero_syndrome(ref tb_item stream[$]);
      foreach (stream[i]) begin
        if (!stream[i].is_packet()) continue;
        for (int b = 1; b < stream[i].data.size(); b++) stream[i].data[b] = '0;
      end
    endfunction

    // Picks a packet of ctx that is neither the first round of its experiment
    // nor before it. Returns the list index, or -1.
    function int pick_mid_experiment(ref tb_item stream[$], input int unsigned ctx);
      int positions [$];
      int candidates[$];
      bit open = 0;
      packets_of(stream, ctx, positions);
      foreach (positions[k]) begin
        tb_item packet = stream[positions[k]];
        if (packet.first_round()) begin
          open = !packet.final_round();
          continue;
        end
        if (open) candidates.push_back(positions[k]);
        if (packet.final_round()) open = 0;
      end
      if (candidates.size() == 0) return -1;
      return candidates[random.range(0, candidates.size()-1)];
    endfunction

    // List index of the first-round packet that opened the experiment holding
    // the packet at position, or -1
    static function int experiment_start(ref tb_item stream[$], input int position);
      int unsigned ctx = stream[position].ctx();
      for (int i = position; i >= 0; i--) begin
        if (stream[i].is_packet() && !stream[i].injected && stream[i].ctx() == ctx
            && stream[i].first_round())
          return i;
      end
      return -1;
    endfunction

    // Inserts items before position. After a context is closed at position,
    // its experiment is sent again from the first round: the remaining slots
    // of the context take the replayed packets in order and the rest go to
    // the end of the stream.
    function void insert_and_replay(ref tb_item stream[$], input int position,
                                    input tb_item inserted[$], input bit replay);
      tb_item result[$];
      tb_item replayed[$];
      int unsigned ctx = 0;

      if (replay) begin
        int start;
        ctx   = stream[position].ctx();
        start = experiment_start(stream, position);
        if (start < 0) start = position;
        for (int i = start; i < stream.size(); i++) begin
          if (stream[i].is_packet() && !stream[i].injected && stream[i].ctx() == ctx)
            replayed.push_back(stream[i].copy());
        end
      end

      for (int i = 0; i < stream.size(); i++) begin
        if (i == position) foreach (inserted[k]) result.push_back(inserted[k]);
        if (replay && i >= position && stream[i].is_packet() && !stream[i].injected
            && stream[i].ctx() == ctx) begin
          if (replayed.size() > 0) result.push_back(replayed.pop_front());
        end else begin
          result.push_back(stream[i]);
        end
      end
      foreach (replayed[k]) result.push_back(replayed[k]);
      stream = result;
    endfunction
  endclass

  // AXI4-STREAM DRIVER
  class tb_axis_driver;
    virtual tb_axis_if vif;
    tb_random random;
    tb_control control;
    int unsigned gap_percent = 10;  // chance of idle cycles before a beat
    int unsigned gap_max = 3;
    longint unsigned beats_sent;

    function new(virtual tb_axis_if vif, tb_random random, tb_control control);
      this.vif = vif;
      this.random = random;
      this.control = control;
    endfunction

    function void idle();
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      vif.tlast  <= 1'b0;
    endfunction

    // Returns 0 when a stop request ended the wait
    task automatic send_beat(logic [63:0] data, bit last);
      longint unsigned since;
      if (gap_percent > 0 && random.chance(gap_percent)) begin
        repeat (random.range(
            1, gap_max
        )) begin
          @(posedge vif.clk);
          if (control.stop) return;
        end
      end
      vif.tvalid <= 1'b1;
      vif.tdata  <= data;
      vif.tlast  <= last;
      since = control.cycle;
      do begin
        @(posedge vif.clk);
        if (control.stop) begin
          idle();
          return;
        end
        control.check_wait(since, "s_axis_syn tready");
      end while (!vif.tready);
      beats_sent++;
      idle();
    endtask

    task automatic send_packet(tb_item packet);
      foreach (packet.data[b]) begin
        if (control.stop) return;
        send_beat(packet.data[b], packet.last[b]);
      end
    endtask
  endclass

  // AXI4-STREAM SINK
  // Draws tready every cycle; the monitor in the top module reports the
  // beats taken.
  class tb_axis_sink;
    virtual tb_axis_if vif;
    tb_random random;
    int unsigned ready_percent = 80;
    int unsigned stall_percent = 0;  // chance per packet end of a long stall
    int unsigned stall_max = 0;
    bit always_ready;  // tready held high, as in the first cycle after reset

    function new(virtual tb_axis_if vif, tb_random random);
      this.vif = vif;
      this.random = random;
    endfunction

    task automatic run();
      vif.tready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (vif.tvalid && vif.tready && vif.tlast && stall_percent > 0 && random.chance(
                stall_percent
            )) begin
          vif.tready <= 1'b0;
          repeat (random.range(1, stall_max)) @(posedge vif.clk);
        end
        vif.tready <= always_ready || random.chance(ready_percent);
      end
    endtask
  endclass

  // AXI4-LITE MANAGER
  class tb_axil_manager;
    virtual tb_axil_if vif;
    tb_random random;
    tb_control control;
    int unsigned delay_percent = 20;  // chance of a random delay on each channel
    int unsigned delay_max = 3;

    function new(virtual tb_axil_if vif, tb_random random, tb_control control);
      this.vif = vif;
      this.random = random;
      this.control = control;
    endfunction

    function void idle();
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.bready  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.rready  <= 1'b0;
      vif.awaddr  <= '0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.araddr  <= '0;
    endfunction

    local task automatic delay();
      if (delay_percent > 0 && random.chance(delay_percent))
        repeat (random.range(1, delay_max)) @(posedge vif.clk);
    endtask

    // A stop request in mid-transfer drops it: the reset that follows
    // clears both sides.
    task automatic write(int unsigned addr, int unsigned data, bit check_resp = 1, logic [3:0] strobe = 4'hF);
      bit aw_done = 0;
      bit w_done = 0;
      int unsigned aw_delay = 0;
      int unsigned w_delay = 0;
      longint unsigned since;
      if (delay_percent > 0 && random.chance(delay_percent)) aw_delay = random.range(1, delay_max);
      if (delay_percent > 0 && random.chance(delay_percent)) w_delay = random.range(1, delay_max);
      vif.awaddr  <= 16'(addr);
      vif.wdata   <= data;
      vif.wstrb   <= strobe;
      vif.awvalid <= aw_delay == 0;
      vif.wvalid  <= w_delay == 0;
      since = control.cycle;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        control.check_wait(since, "s_axil awready and wready");
        if (control.stop) begin
          idle();
          return;
        end
        if (vif.awvalid && vif.awready) aw_done = 1;
        if (vif.wvalid && vif.wready) w_done = 1;
        if (aw_delay > 0) aw_delay--;
        if (w_delay > 0) w_delay--;
        vif.awvalid <= !aw_done && aw_delay == 0;
        vif.wvalid  <= !w_done && w_delay == 0;
      end
      delay();
      vif.bready <= 1'b1;
      since = control.cycle;
      do begin
        @(posedge vif.clk);
        if (control.stop) begin
          idle();
          return;
        end
        control.check_wait(since, "s_axil bvalid");
      end while (!vif.bvalid);
      if (check_resp && vif.bresp != 2'b00)
        control.fail($sformatf("write of %h to %h: response %0d", data, addr, vif.bresp));
      vif.bready <= 1'b0;
    endtask

    task automatic read(int unsigned addr, output int unsigned data, input bit check_resp = 1);
      longint unsigned since;
      data = 0;
      vif.araddr  <= 16'(addr);
      vif.arvalid <= 1'b1;
      since = control.cycle;
      do begin
        @(posedge vif.clk);
        if (control.stop) begin
          idle();
          return;
        end
        control.check_wait(since, "s_axil arready");
      end while (!vif.arready);
      vif.arvalid <= 1'b0;
      delay();
      vif.rready <= 1'b1;
      since = control.cycle;
      do begin
        @(posedge vif.clk);
        if (control.stop) begin
          idle();
          return;
        end
        control.check_wait(since, "s_axil rvalid");
      end while (!vif.rvalid);
      data = vif.rdata;
      if (check_resp && vif.rresp != 2'b00)
        control.fail($sformatf("read of %h: response %0d", addr, vif.rresp));
      vif.rready <= 1'b0;
    endtask
  endclass

endpackage
