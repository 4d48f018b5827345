package tb_axi_mem_pkg;
  import tb_pkg::*;

  import "DPI-C" function void lbvm_mem_write(
    int unsigned addr,
    int unsigned data
  );
  import "DPI-C" function void lbvm_mem_error(
    int unsigned addr,
    int resp
  );

  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    longint unsigned data_edge;  // first edge that may take its first beat
  } tb_burst;

  // Source range of a pushed load, read in order by its bursts
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    longint unsigned next;  // address the next burst of the load must start at
    bit failed;
    longint unsigned failed_edge;  // edge that took the error beat
  } tb_load_range;

  // AXI4 READ SUBORDINATE
  // Memory for the DMA, run one clock edge at a time. Addresses are taken
  // with random arready, and the data of each burst follows in order, no
  // earlier than latency edges after its address and with random gaps. Every
  // rule the block must keep on m_axi is checked here.
  class tb_axi_subordinate;
    virtual tb_axi_rd_if vif;
    tb_random random;
    tb_control control;

    // Settings. The plusargs +axi_ready, +axi_data, +axi_latency and
    // +axi_no_gaps override what a test sets.
    int unsigned ready_percent = 70;  // arready
    int unsigned data_percent = 70;  // chance of a beat in a cycle
    int unsigned latency = 4;  // edges from the address to the first beat
    bit no_gaps;  // arready always high, beats back to back
    int unsigned queue_limit = 4;  // bursts the subordinate takes ahead of their data
    local bit ready_given;
    local bit data_given;

    bit reads_expected = 0;  // a load has been pushed since the last reset
    logic [127:0] memory[longint unsigned];
    logic [1:0] error_at[longint unsigned];  // response on the beat at this address
    tb_load_range loads[$];

    // Channel state
    tb_burst pending[$];
    int unsigned beat_index;  // next beat of pending[0]
    int unsigned outstanding;  // bursts taken whose last beat is not yet taken
    local bit ar_waiting;
    local logic [44:0] ar_payload;
    local longint unsigned ar_rise_edge;
    local bit beat_error;

    // Statistics
    longint unsigned edges;
    longint unsigned bursts;
    longint unsigned beats_taken;
    longint unsigned beats_since_reset;
    longint unsigned largest_burst;
    longint unsigned crossings_near;  // bursts that end on a 4 KB boundary
    longint unsigned errors_sent;
    longint unsigned last_beat_edge;

    function new(virtual tb_axi_rd_if vif, tb_random random, tb_control control);
      int unsigned value;
      this.vif = vif;
      this.random = random;
      this.control = control;
      if ($value$plusargs("axi_ready=%d", value)) begin
        ready_percent = value;
        ready_given = 1;
      end
      if ($value$plusargs("axi_data=%d", value)) begin
        data_percent = value;
        data_given = 1;
      end
      if ($value$plusargs("axi_latency=%d", value)) latency = value < 1 ? 1 : value;
      no_gaps = $test$plusargs("axi_no_gaps");
    endfunction

    // Gaps a test asks for, unless the command line gave them
    function void set_gaps(int unsigned ready, int unsigned data);
      if (!ready_given) ready_percent = ready;
      if (!data_given) data_percent = data;
    endfunction

    // MEMORY IMAGE
    function logic [127:0] word_at(longint unsigned addr);
      longint unsigned index = addr >> 4;
      if (memory.exists(index)) return memory[index];
      return {4{32'(index) ^ 32'hA5A5_0000}};
    endfunction

    // One 32-bit word, also given to the reference model
    function void store(longint unsigned addr, int unsigned data);
      logic [127:0] beat = word_at(addr);
      beat[32*addr[3:2]+:32] = data;
      memory[addr>>4] = beat;
      lbvm_mem_write(32'(addr), data);
    endfunction

    // A word the block reads and the model does not, to probe what a test
    // would see if the block took it
    function void store_split(longint unsigned addr, int unsigned data, int unsigned model_data);
      logic [127:0] beat = word_at(addr);
      beat[32*addr[3:2]+:32] = data;
      memory[addr>>4] = beat;
      lbvm_mem_write(32'(addr), model_data);
    endfunction

    function void inject_error(longint unsigned addr, logic [1:0] resp);
      error_at[addr>>4] = resp;
      lbvm_mem_error(32'(addr), int'(resp));
    endfunction

    // Error response on beat n of the load that starts at load_addr
    function void fail_beat(longint unsigned load_addr, int unsigned beat, logic [1:0] resp);
      inject_error(load_addr + 16 * longint'(beat), resp);
    endfunction

    function void clear_errors();
      foreach (error_at[index]) lbvm_mem_error(32'(index << 4), 0);
      error_at.delete();
    endfunction

    // LOADS
    // Called at each push of a load. A refused load never reads, so its
    // range simply stays unread.
    function void expect_load(longint unsigned addr, int unsigned words);
      tb_load_range range;
      reads_expected = 1;
      if (words == 0) return;
      range.low = addr;
      range.high = addr + 16 * ((longint'(words) + 3) / 4);
      range.next = addr;
      loads.push_back(range);
    endfunction

    // Loads whose bursts have not all been requested
    function int unsigned loads_unread();
      int unsigned count = 0;
      foreach (loads[i]) if (loads[i].next < loads[i].high && !loads[i].failed) count++;
      return count;
    endfunction

    // A burst must continue a pushed load where its last burst ended, must
    // not run past it, and must not be a new request after an error in it.
    local function void check_load(longint unsigned addr, int unsigned beats);
      for (int i = loads.size() - 1; i >= 0; i--) begin
        if (addr < loads[i].low || addr >= loads[i].high) continue;
        if (loads[i].failed && ar_rise_edge > loads[i].failed_edge) begin
          control.fail($sformatf("m_axi burst at %h requested after an error response in its load",
                                 addr));
          return;
        end
        if (addr != loads[i].next) continue;
        if (addr + 16 * beats > loads[i].high)
          control.fail($sformatf("m_axi burst at %h of %0d beats runs past its load, which ends at %h",
                                 addr, beats, loads[i].high));
        loads[i].next = addr + 16 * beats;
        return;
      end
      control.fail($sformatf("m_axi burst at %h of %0d beats continues no pushed load", addr, beats));
    endfunction

    local function void check_request(longint unsigned addr, int unsigned beats);
      if (!reads_expected) control.fail($sformatf("m_axi read at %h with no load pushed", addr));
      if (vif.arburst != 2'b01) control.fail($sformatf("m_axi burst type %0d", vif.arburst));
      if (vif.arsize != 3'd4) control.fail($sformatf("m_axi burst size %0d", vif.arsize));
      if ($isunknown({vif.araddr, vif.arlen, vif.arsize, vif.arburst}))
        control.fail("m_axi read request unknown while arvalid is high");
      if (addr[3:0] != 0) control.fail($sformatf("m_axi address %h not aligned", addr));
      if ((addr >> 12) != ((addr + 16 * beats - 1) >> 12))
        control.fail($sformatf("m_axi burst at %h of %0d beats crosses 4 KB", addr, beats));
      if (outstanding >= 2)
        control.fail($sformatf("m_axi: a third burst at %h with %0d outstanding", addr, outstanding));
      check_load(addr, beats);
    endfunction

    // A reset drops every burst, and beats still due are not sent
    function void drop();
      reads_expected = 0;
      ar_waiting = 0;
      pending.delete();
      loads.delete();
      beat_index = 0;
      outstanding = 0;
      beats_since_reset = 0;
      vif.arready <= 1'b0;
      vif.rvalid  <= 1'b0;
      vif.rlast   <= 1'b0;
      vif.rresp   <= '0;
    endfunction

    task automatic run();
      drop();
      vif.rdata <= '0;
      forever begin
        @(posedge vif.clk);
        edges++;
        if (control.in_reset) begin
          drop();
          continue;
        end
        sample();
        drive();
      end
    endtask

    // ONE EDGE
    // Everything below sees the values the block drove before this edge.
    local function void sample();
      bit ar_taken = vif.arvalid && vif.arready;
      bit r_taken = vif.rvalid && vif.rready;

      // Request channel
      if (vif.arvalid && !reads_expected) control.fail("m_axi arvalid before the first load after reset");
      if (ar_waiting && !vif.arvalid) control.fail("m_axi arvalid dropped before arready");
      if (ar_waiting && vif.arvalid
          && {vif.araddr, vif.arlen, vif.arsize, vif.arburst} != ar_payload)
        control.fail("m_axi read request changed before it was taken");
      if (vif.arvalid && !ar_waiting) ar_rise_edge = edges;
      if (outstanding > 0 && !vif.rready)
        control.fail($sformatf("m_axi rready low with %0d bursts outstanding", outstanding));

      // Data channel: a burst ending at this edge makes room for a new one
      if (r_taken) begin
        beats_taken++;
        beats_since_reset++;
        last_beat_edge = edges;
        if (beat_error) begin
          longint unsigned addr = pending[0].addr + 16 * beat_index;
          errors_sent++;
          foreach (loads[i])
          if (addr >= loads[i].low && addr < loads[i].high && !loads[i].failed) begin
            loads[i].failed = 1;
            loads[i].failed_edge = edges;
          end
        end
        beat_index++;
        if (beat_index == pending[0].beats) begin
          void'(pending.pop_front());
          beat_index = 0;
          outstanding--;
        end
      end

      if (ar_taken) begin
        tb_burst burst;
        burst.addr = vif.araddr;
        burst.beats = int'(vif.arlen) + 1;
        burst.data_edge = edges + latency;
        check_request(burst.addr, burst.beats);
        if (burst.beats > largest_burst) largest_burst = burst.beats;
        if (((burst.addr + 16 * burst.beats) & 'hFFF) == 0) crossings_near++;
        pending.push_back(burst);
        outstanding++;
        bursts++;
      end
      ar_waiting = vif.arvalid && !vif.arready;
      ar_payload = {vif.araddr, vif.arlen, vif.arsize, vif.arburst};
    endfunction

    // Outputs for the next edge. An offered beat holds until it is taken.
    local function void drive();
      vif.arready <= pending.size() < queue_limit && (no_gaps || random.chance(ready_percent));
      if (vif.rvalid && !vif.rready) return;
      if (pending.size() > 0 && (beat_index > 0 || edges + 1 >= pending[0].data_edge)
          && (no_gaps || random.chance(data_percent))) begin
        longint unsigned addr = pending[0].addr + 16 * beat_index;
        beat_error = error_at.exists(addr >> 4);
        vif.rvalid <= 1'b1;
        vif.rdata  <= word_at(addr);
        vif.rresp  <= beat_error ? error_at[addr>>4] : 2'b00;
        vif.rlast  <= beat_index == pending[0].beats - 1;
      end else begin
        beat_error = 0;
        vif.rvalid <= 1'b0;
        vif.rlast  <= 1'b0;
        vif.rresp  <= 2'b00;
      end
    endfunction
  endclass

endpackage
