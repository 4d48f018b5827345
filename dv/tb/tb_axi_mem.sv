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
  } tb_burst;

  // AXI4 READ SUBORDINATE
  // Memory for the DMA. Addresses are taken with random arready and held in
  // a queue; the data of each burst follows in order with random gaps.
  class tb_axi_subordinate;
    virtual tb_axi_rd_if vif;
    tb_random random;
    tb_control control;
    bit reads_expected = 0;  // a load has been pushed since the last reset
    int unsigned ready_percent = 70;  // arready
    int unsigned data_percent = 70;  // chance of a beat in a cycle
    int unsigned queue_limit = 4;  // bursts the subordinate takes ahead of their data
    longint unsigned watch_low;
    longint unsigned watch_high;
    bit watch_closed;
    longint unsigned closed_at;  // cycle of the error response
    longint unsigned request_start;  // cycle arvalid rose for the request in progress
    bit request_waiting;
    logic [127:0] memory[longint unsigned];
    logic [1:0] error_at[longint unsigned];  // response on the beat at this address
    tb_burst pending[$];
    int unsigned outstanding;  // bursts taken whose last beat is not yet taken
    longint unsigned bursts;
    longint unsigned beats_taken;
    longint unsigned largest_burst;
    longint unsigned crossings_near;  // bursts that end on a 4 KB boundary
    longint unsigned errors_sent;

    function new(virtual tb_axi_rd_if vif, tb_random random, tb_control control);
      this.vif = vif;
      this.random = random;
      this.control = control;
    endfunction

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

    function void inject_error(longint unsigned addr, logic [1:0] resp);
      error_at[addr>>4] = resp;
      lbvm_mem_error(32'(addr), int'(resp));
    endfunction

    function void clear_errors();
      foreach (error_at[index]) lbvm_mem_error(32'(index << 4), 0);
      error_at.delete();
    endfunction

    // A reset drops every burst; beats still due are not sent
    function void drop();
      reads_expected = 0;
      request_waiting = 0;
      pending.delete();
      outstanding = 0;
      vif.arready <= 1'b0;
      vif.rvalid  <= 1'b0;
      vif.rlast   <= 1'b0;
      vif.rresp   <= '0;
    endfunction

    local function void check_request(longint unsigned addr, int unsigned beats);
      if (!reads_expected) control.fail($sformatf("m_axi read at %h with no load pushed", addr));
      if (vif.arburst != 2'b01) control.fail($sformatf("m_axi burst type %0d", vif.arburst));
      if (vif.arsize != 3'd4) control.fail($sformatf("m_axi burst size %0d", vif.arsize));
      if (addr[3:0] != 0) control.fail($sformatf("m_axi address %h not aligned", addr));
      if ((addr >> 12) != ((addr + 16 * beats - 1) >> 12))
        control.fail($sformatf("m_axi burst at %h of %0d beats crosses 4 KB", addr, beats));
      if (watch_closed && request_start > closed_at && addr >= watch_low && addr < watch_high)
        control.fail($sformatf("m_axi burst at %h requested after an error response in its load",
                               addr));
    endfunction

    // A load whose bursts must stop after an error response
    function void watch_load(longint unsigned low, longint unsigned high);
      watch_low = low;
      watch_high = high;
      watch_closed = 0;
    endfunction

    task automatic run();
      drop();
      vif.rdata <= '0;
      fork
        address_channel();
        data_channel();
      join
    endtask

    local task automatic address_channel();
      forever begin
        vif.arready <= !control.in_reset && pending.size() < queue_limit
            && random.chance(ready_percent);
        @(posedge vif.clk);
        if (control.in_reset) begin
          drop();
          continue;
        end
        if (vif.arvalid && !request_waiting) request_start = control.cycle;
        request_waiting = vif.arvalid && !vif.arready;
        if (vif.arvalid && vif.arready) begin
          tb_burst burst;
          burst.addr = vif.araddr;
          burst.beats = int'(vif.arlen) + 1;
          check_request(burst.addr, burst.beats);
          if (burst.beats > largest_burst) largest_burst = burst.beats;
          if (((burst.addr + 16 * burst.beats) & 'hFFF) == 0) crossings_near++;
          pending.push_back(burst);
          outstanding++;
          bursts++;
        end
      end
    endtask

    local task automatic data_channel();
      forever begin
        tb_burst burst;
        @(posedge vif.clk);
        if (control.in_reset || pending.size() == 0) continue;
        burst = pending[0];
        for (int unsigned beat = 0; beat < burst.beats; beat++) begin
          longint unsigned addr = burst.addr + 16 * beat;
          while (!random.chance(data_percent) && !control.in_reset) @(posedge vif.clk);
          if (control.in_reset) break;
          vif.rvalid <= 1'b1;
          vif.rdata  <= word_at(addr);
          vif.rresp  <= error_at.exists(addr >> 4) ? error_at[addr>>4] : 2'b00;
          vif.rlast  <= beat == burst.beats - 1;
          do @(posedge vif.clk); while (!vif.rready && !control.in_reset);
          if (control.in_reset) break;
          beats_taken++;
          if (error_at.exists(addr >> 4)) begin
            errors_sent++;
            if (addr >= watch_low && addr < watch_high && !watch_closed) begin
              watch_closed = 1;
              closed_at = control.cycle;
            end
          end
          vif.rvalid <= 1'b0;
          vif.rlast  <= 1'b0;
          vif.rresp  <= 2'b00;
        end
        if (control.in_reset) begin
          drop();
          continue;
        end
        void'(pending.pop_front());
        outstanding--;
      end
    endtask
  endclass

endpackage
