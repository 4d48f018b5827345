module tb_hazard_sb;
  import lbv_pkg::*;

  localparam int unsigned SlotWords = 24;
  localparam int unsigned Banks = NumBanks;
  localparam int unsigned Latency = LatPipe;
  localparam int unsigned NumSlots = Banks * SlotWords;
  localparam int unsigned MaxCycles = 200000;

  typedef bank_addr_t [Banks-1:0] record_t;

  typedef struct {
    record_t record[2];
    bit two;
    int gap;  // idle cycles before the group is offered
    int expect_after;  // required cycles from the previous group's issue, or -1
  } group_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic gs_sb_ahead_valid;
  bank_addr_t [1:0][Banks-1:0] gs_sb_ahead_addr;
  logic gs_sb_next_valid;
  bank_addr_t [Banks-1:0] gs_sb_next_addr;
  logic gs_sb_check_valid;
  logic sb_gs_clear;
  logic gs_sb_issue_valid;
  bank_addr_t [Banks-1:0] gs_sb_issue_addr;
  logic eng_sb_wr_valid;
  bank_addr_t [Banks-1:0] eng_sb_wr_addr;
  logic [1:0] eng_sb_ahead_valid;
  bank_addr_t [1:0][Banks-1:0] eng_sb_ahead_addr;

  lbv_hazard_sb #(
      .SlotWords(SlotWords),
      .Banks    (Banks),
      .Latency  (Latency)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .gs_sb_ahead_valid (gs_sb_ahead_valid),
      .gs_sb_ahead_addr  (gs_sb_ahead_addr),
      .gs_sb_next_valid  (gs_sb_next_valid),
      .gs_sb_next_addr   (gs_sb_next_addr),
      .gs_sb_check_valid (gs_sb_check_valid),
      .sb_gs_clear       (sb_gs_clear),
      .gs_sb_issue_valid (gs_sb_issue_valid),
      .gs_sb_issue_addr  (gs_sb_issue_addr),
      .eng_sb_wr_valid   (eng_sb_wr_valid),
      .eng_sb_wr_addr    (eng_sb_wr_addr),
      .eng_sb_ahead_valid(eng_sb_ahead_valid),
      .eng_sb_ahead_addr (eng_sb_ahead_addr)
  );

  always #5 clk = ~clk;

  // STIMULUS QUEUE
  group_t groups[$];
  int errors = 0;

  function automatic record_t empty_record();
    record_t record;
    for (int b = 0; b < Banks; b++) begin
      record[b].valid = 1'b0;
      record[b].word  = '0;
    end
    return record;
  endfunction

  function automatic group_t make_group(input record_t first, input record_t second, input bit two,
                                        input int gap, input int expect_after);
    group_t group;
    group.record[0] = first;
    group.record[1] = two ? second : empty_record();
    group.two = two;
    group.gap = gap;
    group.expect_after = expect_after;
    return group;
  endfunction

  // Random record over the first word_span words, density in percent.
  function automatic record_t random_record(input int word_span, input int density);
    record_t record;
    record = empty_record();
    for (int b = 0; b < Banks; b++) begin
      if ($urandom_range(99) < density) begin
        record[b].valid = 1'b1;
        record[b].word  = WordW'($urandom_range(word_span - 1));
      end
    end
    return record;
  endfunction

  // Drop the banks of the second record that repeat a slot of the first.
  function automatic record_t disjoint(input record_t first, input record_t second);
    record_t record;
    record = second;
    for (int b = 0; b < Banks; b++) begin
      if (first[b].valid && record[b].valid && (first[b].word == record[b].word)) begin
        record[b].valid = 1'b0;
      end
    end
    return record;
  endfunction

  function automatic record_t one_slot(input int bank, input int word);
    record_t record;
    record = empty_record();
    record[bank].valid = 1'b1;
    record[bank].word = WordW'(word);
    return record;
  endfunction

  function automatic record_t full_word(input int word);
    record_t record;
    for (int b = 0; b < Banks; b++) begin
      record[b].valid = 1'b1;
      record[b].word  = WordW'(word);
    end
    return record;
  endfunction

  // REFERENCE MODEL
  // Every slot remembers the cycle its latest write reaches the bank. A group may put its
  // first record on the issue register in cycle c + 1 only if every slot of both records
  // is written by c + 1; a write in c + 1 itself is forwarded by the banks.
  int write_at[NumSlots];
  int touches[NumSlots];
  int memory[NumSlots];
  int cycle = 0;

  typedef struct {
    bit valid;
    record_t record;
    int read_value[Banks];
  } flight_t;

  flight_t flight[Latency + 1];  // flight[k]: record issued k cycles ago

  function automatic int slot_of(input int bank, input bank_addr_t entry);
    return int'(entry.word) * Banks + bank;
  endfunction

  function automatic bit model_clear(input group_t group, input int now);
    bit clear;
    clear = 1'b1;
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < Banks; b++) begin
        if (group.record[r][b].valid && (write_at[slot_of(b, group.record[r][b])] > now + 1)) begin
          clear = 1'b0;
        end
      end
    end
    return clear;
  endfunction

  // ISSUE AND WRITE-STAGE DRIVER
  // The head group and the group after it are both visible to the look-ahead, as in the
  // FIFO of the graph store. A group put straight into an empty head was not looked up in
  // the cycle before and must wait one cycle.
  group_t head;
  bit head_valid = 1'b0;
  bit head_seen = 1'b0;
  bit second_next = 1'b0;
  group_t follow;
  bit follow_valid = 1'b0;
  int gap_left = 0;
  int lookup_misses = 0;

  // copies of the driver state for the look-ahead, which depends on this cycle's clear
  logic drive_second;
  logic drive_head_valid;
  logic drive_head_two;
  record_t [1:0] drive_head_addr;
  logic drive_follow_valid;
  record_t [1:0] drive_follow_addr;
  logic drive_pop;

  always_comb begin
    drive_pop = drive_second || (gs_sb_check_valid && sb_gs_clear);
    gs_sb_next_valid = drive_pop;
    gs_sb_next_addr = drive_second ? drive_head_addr[1] : drive_head_addr[0];
    if (drive_pop) begin
      gs_sb_ahead_valid = drive_follow_valid && (drive_second || !drive_head_two);
      gs_sb_ahead_addr  = drive_follow_addr;
    end else begin
      gs_sb_ahead_valid = drive_head_valid;
      gs_sb_ahead_addr  = drive_head_addr;
    end
  end
  int waited = 0;
  int issued_groups = 0;
  int issued_records = 0;
  int stall_cycles = 0;
  int max_wait = 0;
  int last_issue = 0;
  int timing_checks = 0;

  task automatic fail(input string message);
    $error("%s (cycle %0d)", message, cycle);
    errors++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      bit issue_now;
      record_t issue_record;
      flight_t written;

      // check this cycle's decision against the model
      if (gs_sb_check_valid) begin
        bit expected;
        expected = model_clear(head, cycle);
        if (expected && !head_seen) begin
          expected = 1'b0;
          lookup_misses++;
        end
        if (sb_gs_clear !== expected) begin
          fail($sformatf("clear %0b, model expects %0b", sb_gs_clear, expected));
        end
      end else if (sb_gs_clear !== 1'b0) begin
        fail("clear without a group");
      end

      // pick the record for the next cycle
      issue_now = 1'b0;
      issue_record = empty_record();
      if (second_next) begin
        issue_now = 1'b1;
        issue_record = head.record[1];
        second_next = 1'b0;
        head_valid = 1'b0;
      end else if (gs_sb_check_valid && sb_gs_clear) begin
        issue_now = 1'b1;
        issue_record = head.record[0];
        if (head.expect_after >= 0) begin
          timing_checks++;
          if (cycle + 1 - last_issue != head.expect_after) begin
            fail($sformatf(
                 "group issued %0d cycles after the one before, expected %0d",
                 cycle + 1 - last_issue,
                 head.expect_after
                 ));
          end
        end
        last_issue = cycle + 1;
        if (waited > max_wait) max_wait = waited;
        waited = 0;
        issued_groups++;
        if (head.two) second_next = 1'b1;
        else head_valid = 1'b0;
      end else if (gs_sb_check_valid) begin
        waited++;
        stall_cycles++;
        if (waited >= Latency) fail("group waits for more than Latency - 1 cycles");
      end

      // advance the flight line; the oldest entry writes in the next cycle
      for (int k = Latency; k > 0; k--) flight[k] = flight[k-1];
      flight[0].valid = issue_now;
      flight[0].record = issue_record;
      written = flight[Latency];

      // bank model for the next cycle: the write lands first and is forwarded to the read
      if (written.valid) begin
        for (int b = 0; b < Banks; b++) begin
          if (written.record[b].valid) begin
            memory[slot_of(b, written.record[b])] = written.read_value[b] + 1;
          end
        end
      end
      if (issue_now) begin
        issued_records++;
        for (int b = 0; b < Banks; b++) begin
          if (issue_record[b].valid) begin
            int slot;
            slot = slot_of(b, issue_record[b]);
            if (memory[slot] != touches[slot]) begin
              fail($sformatf(
                   "slot %0d read %0d, %0d earlier records wrote it",
                   slot,
                   memory[slot],
                   touches[slot]
                   ));
            end
            flight[0].read_value[b] = memory[slot];
            touches[slot]++;
            write_at[slot] = cycle + 1 + Latency;
          end
        end
      end

      // next group
      head_seen = head_valid;
      if (!head_valid && follow_valid) begin
        head = follow;
        head_valid = 1'b1;
        head_seen = 1'b1;
        follow_valid = 1'b0;
      end
      if (!follow_valid && (groups.size() != 0)) begin
        if (gap_left == 0) gap_left = groups[0].gap + 1;
        gap_left--;
        if (gap_left == 0) begin
          if (!head_valid) begin
            head = groups.pop_front();
            head_valid = 1'b1;
            head_seen = 1'b0;
          end else begin
            follow = groups.pop_front();
            follow_valid = 1'b1;
          end
        end
      end

      gs_sb_issue_valid <= issue_now;
      gs_sb_issue_addr <= issue_record;
      eng_sb_wr_valid <= written.valid;
      eng_sb_wr_addr <= written.valid ? written.record : empty_record();
      for (int k = 0; k < 2; k++) begin
        eng_sb_ahead_valid[k] <= flight[Latency-1-k].valid;
        eng_sb_ahead_addr[k] <= flight[Latency-1-k].valid ? flight[Latency-1-k].record :
            empty_record();
      end
      gs_sb_check_valid <= head_valid && !second_next;
      drive_second <= second_next;
      drive_head_valid <= head_valid;
      drive_head_two <= head.two;
      drive_head_addr[0] <= head.record[0];
      drive_head_addr[1] <= head.record[1];
      drive_follow_valid <= follow_valid;
      drive_follow_addr[0] <= follow.record[0];
      drive_follow_addr[1] <= follow.record[1];
      cycle++;
    end
  end

  // PATTERNS
  task automatic add_random(input int count, input int word_span, input int density,
                            input int two_percent, input int gap_percent);
    for (int i = 0; i < count; i++) begin
      record_t first;
      record_t second;
      bit two;
      first = random_record(word_span, density);
      two = ($urandom_range(99) < two_percent);
      second = disjoint(first, random_record(word_span, density));
      groups.push_back(
          make_group(
          first, second, two, ($urandom_range(99) < gap_percent) ? $urandom_range(4) : 0, -1));
    end
  endtask

  task automatic wait_drained();
    int guard;
    guard = 0;
    while ((groups.size() != 0) || head_valid || follow_valid || second_next) begin
      @(posedge clk);
      guard++;
      if (guard > MaxCycles) begin
        $error("stimulus does not drain");
        $fatal(1, "FAIL tb_hazard_sb");
      end
    end
    repeat (Latency + 4) @(posedge clk);
  endtask

  // Directed: a group that waits on one write leaves issue in that write's cycle.
  task automatic directed_release();
    wait_drained();
    groups.push_back(make_group(one_slot(7, 3), empty_record(), 1'b0, 0, -1));
    groups.push_back(make_group(one_slot(7, 3), empty_record(), 1'b0, 0, Latency));
    groups.push_back(make_group(one_slot(8, 3), empty_record(), 1'b0, 0, 1));
    // waits on the slot of the second group through its own second record
    groups.push_back(make_group(one_slot(9, 1), one_slot(7, 3), 1'b1, 0, Latency - 1));
    wait_drained();
  endtask

  // Directed: the record on the issue register blocks the group checked in its cycle.
  task automatic directed_issue_cycle();
    wait_drained();
    groups.push_back(make_group(one_slot(0, 0), one_slot(1, 5), 1'b1, 0, -1));
    groups.push_back(make_group(one_slot(1, 5), empty_record(), 1'b0, 0, Latency + 1));
    groups.push_back(make_group(one_slot(2, 0), empty_record(), 1'b0, 0, -1));
    groups.push_back(make_group(one_slot(2, 0), one_slot(3, 0), 1'b1, 0, Latency));
    wait_drained();
  endtask

  // Directed: consecutive groups sharing every variable.
  task automatic directed_shared(input int count, input bit two);
    wait_drained();
    for (int i = 0; i < count; i++) begin
      groups.push_back(
          make_group(
          full_word(2), full_word(3), two, 0, (i == 0) ? -1 : (two ? Latency + 1 : Latency)));
    end
    wait_drained();
  endtask

  // Directed: back-to-back groups on one column.
  task automatic directed_column(input int count);
    wait_drained();
    for (int i = 0; i < count; i++) begin
      groups.push_back(make_group(
                       one_slot(100, 17), empty_record(), 1'b0, 0, (i == 0) ? -1 : Latency));
    end
    wait_drained();
  endtask

  // Directed: groups that share nothing stream without a stall.
  task automatic directed_stream();
    wait_drained();
    for (int i = 0; i < 2 * SlotWords; i++) begin
      groups.push_back(make_group(
                       full_word(i % SlotWords), empty_record(), 1'b0, 0, (i == 0) ? -1 : 1));
    end
    for (int i = 0; i < SlotWords; i++) begin
      groups.push_back(make_group(
                       full_word(
                           (2 * i) % SlotWords
                       ),
                       full_word(
                           (2 * i + 1) % SlotWords
                       ),
                       1'b1,
                       0,
                       (i == 0) ? 1 : 2
                       ));
    end
    wait_drained();
  endtask

  // WATCHDOG
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $error("watchdog: %0d cycles", MaxCycles);
    $fatal(1, "FAIL tb_hazard_sb");
  end

  initial begin
    gs_sb_check_valid = 1'b0;
    gs_sb_issue_valid = 1'b0;
    gs_sb_issue_addr = '0;
    eng_sb_wr_valid = 1'b0;
    eng_sb_wr_addr = '0;
    eng_sb_ahead_valid = '0;
    eng_sb_ahead_addr = '0;
    drive_second = 1'b0;
    drive_head_valid = 1'b0;
    drive_head_two = 1'b0;
    drive_head_addr = '0;
    drive_follow_valid = 1'b0;
    drive_follow_addr = '0;
    for (int s = 0; s < NumSlots; s++) begin
      write_at[s] = 0;
      touches[s]  = 0;
      memory[s]   = 0;
    end
    for (int k = 0; k <= Latency; k++) flight[k].valid = 1'b0;
    void'($urandom(1));

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    directed_release();
    directed_issue_cycle();
    directed_shared(6, 1'b0);
    directed_shared(6, 1'b1);
    directed_column(8);
    directed_stream();

    // random: heavy conflicts, light conflicts, sparse records, bubbles
    add_random(1500, 2, 3, 40, 10);
    add_random(1500, SlotWords, 20, 50, 5);
    add_random(800, 1, 1, 30, 30);
    add_random(1500, 4, 10, 60, 0);
    add_random(500, SlotWords, 90, 50, 0);
    wait_drained();

    // every slot holds the number of records that touched it
    for (int s = 0; s < NumSlots; s++) begin
      if (memory[s] != touches[s]) begin
        $error("slot %0d ends at %0d after %0d records", s, memory[s], touches[s]);
        errors++;
      end
    end
    if (max_wait > Latency - 1) begin
      $error("longest wait %0d cycles", max_wait);
      errors++;
    end
    $display("tb_hazard_sb: %0d groups, %0d records, %0d stall cycles, longest wait %0d",
             issued_groups, issued_records, stall_cycles, max_wait);
    $display("tb_hazard_sb: %0d directed timing checks, %0d groups not looked up in time",
             timing_checks, lookup_misses);
    if (errors != 0) $fatal(1, "FAIL tb_hazard_sb: %0d errors", errors);
    $display("PASS tb_hazard_sb");
    $finish;
  end

endmodule
