module tb_osd;
  import lbv_pkg::*;

  localparam int SolveWatchdog = 100000;  // cycles from the solve pulse to its done
  localparam int FlipWatchdog = 4000;
  localparam int ResetCycles = 4;
  localparam int RandomWindows = 260;

  typedef logic [OsdCols-1:0] colset_t;
  typedef logic [OsdRows-1:0] rowset_t;

  typedef enum int {
    KindConsistent,  // residuals from a hidden solution
    KindRandom,  // random residuals
    KindRedundant,  // consistent, with sums of earlier rows mixed in
    KindDeficient,  // columns that copy or sum others
    KindInconsistent,  // a sum of rows with its residual inverted
    KindZeroResid
  } kind_e;

  typedef enum int {
    RelRandom,
    RelFew,  // four distinct values
    RelEqual,
    RelRising,
    RelFalling
  } rel_e;

  typedef enum int {
    PortsFull,  // 16 rows a cycle
    PortsRandom,
    PortsSparse,  // one or two ports, idle cycles between
    PortsTop  // the highest one to four ports only
  } ports_e;

  // DEVICE UNDER TEST
  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               ctl_osd_clear;
  logic                               vnu_osd_col_valid;
  osd_col_t                           vnu_osd_col;
  logic     [OsdColW:0]               osd_vnu_col_count;
  logic                               ctl_osd_gather;
  logic     [OsdRowPorts-1:0]         rows_osd_valid;
  osd_row_t [OsdRowPorts-1:0]         rows_osd_row;
  logic                               osd_ctl_row_overflow;
  logic                               ctl_osd_solve;
  logic                               osd_ctl_solve_done;
  logic                               osd_ctl_consistent;
  logic                               ctl_osd_flip;
  logic                               osd_vnu_flip_valid;
  osd_col_t                           osd_vnu_flip;
  logic                               osd_ctl_flip_done;

  lbv_osd u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_osd_clear       (ctl_osd_clear),
      .vnu_osd_col_valid   (vnu_osd_col_valid),
      .vnu_osd_col         (vnu_osd_col),
      .osd_vnu_col_count   (osd_vnu_col_count),
      .ctl_osd_gather      (ctl_osd_gather),
      .rows_osd_valid      (rows_osd_valid),
      .rows_osd_row        (rows_osd_row),
      .osd_ctl_row_overflow(osd_ctl_row_overflow),
      .ctl_osd_solve       (ctl_osd_solve),
      .osd_ctl_solve_done  (osd_ctl_solve_done),
      .osd_ctl_consistent  (osd_ctl_consistent),
      .ctl_osd_flip        (ctl_osd_flip),
      .osd_vnu_flip_valid  (osd_vnu_flip_valid),
      .osd_vnu_flip        (osd_vnu_flip),
      .osd_ctl_flip_done   (osd_ctl_flip_done)
  );

  always #5 clk = ~clk;

  // RANDOM NUMBERS
  logic [63:0] rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic int unsigned urand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int urange(input int low, input int high);
    return low + int'(urand() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return urange(0, 99) < percent;
  endfunction

  function automatic colset_t random_set();
    colset_t set;
    for (int i = 0; i < OsdCols; i += 32) set[i+:32] = urand();
    return set;
  endfunction

  function automatic osd_row_t random_row();
    osd_row_t row;
    row.cols  = random_set();
    row.resid = urand() % 2;
    return row;
  endfunction

  function automatic colset_t low_mask(input int count);
    colset_t mask;
    mask = '0;
    for (int c = 0; c < count; c++) mask[c] = 1'b1;
    return mask;
  endfunction

  // BOOKKEEPING
  int errors = 0;
  int cycle = 0;
  string case_name = "reset";

  osd_col_t table_ref[$];  // column table as appended
  osd_row_t system_ref[$];  // rows since the last gather

  // The count may follow an append or a clear one cycle late, and the overflow may
  // follow a row in its own cycle, so both are checked within a window of two values.
  bit count_known = 1'b0;
  int count_now = 0;
  int count_lag = 0;
  bit rows_known = 1'b0;
  int rows_now = 0;
  int rows_lag = 0;

  bit solve_pending = 1'b0;
  bit solve_seen = 1'b0;
  bit solve_seen_consistent;
  bit flip_pending = 1'b0;
  bit eager_flip = 1'b0;
  bit flip_started = 1'b0;
  osd_col_t flips_seen[$];

  bit last_consistent;
  colset_t last_flips;
  bit last_solved = 1'b0;

  int windows = 0;
  int solves = 0;
  int solved_consistent = 0;
  int solved_inconsistent = 0;
  int overflow_windows = 0;
  int grow_windows = 0;
  int flipped_columns = 0;
  int max_solve_cycles = 0;
  int max_rows_solved = 0;
  int max_cols_solved = 0;
  int full_solves = 0;
  int directed = 0;
  int rows_sent = 0;
  int eager_flips = 0;

  function automatic void fail(input string what);
    $error("%s (case %s, cycle %0d)", what, case_name, cycle);
    errors++;
  endfunction

  // STIMULUS OF THE NEXT CYCLE
  logic                       next_clear = 1'b0;
  logic                       next_col_valid = 1'b0;
  osd_col_t                   next_col;
  logic                       next_gather = 1'b0;
  logic [OsdRowPorts-1:0]     next_rows_valid = '0;
  osd_row_t [OsdRowPorts-1:0] next_rows;
  logic                       next_solve = 1'b0;
  logic                       next_flip = 1'b0;

  // Ports change at the falling edge and the design's outputs are sampled at the rising
  // edge, before it updates, so the stimulus tasks never race the design.
  always @(negedge clk) begin
    ctl_osd_clear <= next_clear;
    vnu_osd_col_valid <= next_col_valid;
    vnu_osd_col <= next_col_valid ? next_col : osd_col_t'(urand());
    ctl_osd_gather <= next_gather;
    for (int p = 0; p < OsdRowPorts; p++) begin
      rows_osd_row[p] <= next_rows_valid[p] ? next_rows[p] : random_row();
    end
    rows_osd_valid <= next_rows_valid;
    ctl_osd_solve <= next_solve;
    // a flip may also be requested in the cycle of the solve's done pulse
    if (eager_flip && osd_ctl_solve_done) begin
      next_flip = 1'b1;
      eager_flip = 1'b0;
      flip_started = 1'b1;
      flip_pending = 1'b1;
      flips_seen.delete();
    end
    ctl_osd_flip <= next_flip;
    next_clear = 1'b0;
    next_col_valid = 1'b0;
    next_gather = 1'b0;
    next_rows_valid = '0;
    next_solve = 1'b0;
    next_flip = 1'b0;
  end

  // OUTPUT MONITOR
  always @(posedge clk) begin
    int low;
    int high;
    int rows_in;
    if (rst_n) begin
      rows_in = $countones(rows_osd_valid);
      if (count_known) begin
        low  = (count_now < count_lag) ? count_now : count_lag;
        high = (count_now > count_lag) ? count_now : count_lag;
        if (int'(osd_vnu_col_count) < low || int'(osd_vnu_col_count) > high) begin
          fail($sformatf("column count %0d, expected %0d", osd_vnu_col_count, count_now));
        end
      end
      if (rows_known) begin
        low  = (rows_now < rows_lag) ? rows_now : rows_lag;
        high = (rows_now + rows_in > rows_lag) ? rows_now + rows_in : rows_lag;
        if (osd_ctl_row_overflow && high <= OsdRows) begin
          fail($sformatf("row overflow with %0d rows", rows_now));
        end
        if (!osd_ctl_row_overflow && low > OsdRows) begin
          fail($sformatf("no row overflow with %0d rows", rows_now));
        end
      end
      if (osd_ctl_solve_done) begin
        if (!solve_pending) fail("solve done without a solve");
        solve_pending = 1'b0;
        solve_seen = 1'b1;
        solve_seen_consistent = osd_ctl_consistent;
      end
      if (osd_vnu_flip_valid) begin
        if (!flip_pending) begin
          fail($sformatf("flip of word %0d bank %0d outside a flip", osd_vnu_flip.word,
                         osd_vnu_flip.bank));
        end else flips_seen.push_back(osd_vnu_flip);
      end
      if (osd_ctl_flip_done) begin
        if (!flip_pending) fail("flip done without a flip");
        flip_pending = 1'b0;
      end

      // bookkeeping of this cycle's inputs
      cycle++;
      count_lag = count_now;
      rows_lag  = rows_now;
      if (ctl_osd_clear) begin
        count_known = 1'b1;
        count_now = 0;
        rows_known = 1'b0;
      end
      if (vnu_osd_col_valid) count_now++;
      if (ctl_osd_gather) begin
        rows_known = 1'b1;
        rows_now = 0;
      end
      rows_now += rows_in;
    end
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick();
  endtask

  // REFERENCE SOLVER
  // Columns in ascending reliability, ties by index; Gauss-Jordan over the rows in order.
  function automatic void order_columns(input osd_col_t cols[$], output int order[$]);
    order.delete();
    for (int c = 0; c < cols.size(); c++) begin
      int at;
      at = order.size();
      while (at > 0 && cols[order[at-1]].rel > cols[c].rel) at--;
      order.insert(at, c);
    end
  endfunction

  function automatic void reference_solve(input osd_row_t rows[$], input osd_col_t cols[$],
                                          output bit consistent, output colset_t flips,
                                          output colset_t pivots);
    colset_t mat[$];
    bit resid[$];
    bit is_pivot[$];
    int pivot_col[$];
    int order[$];
    colset_t mask;
    mask = low_mask(cols.size());
    foreach (rows[i]) begin
      mat.push_back(rows[i].cols & mask);
      resid.push_back(rows[i].resid);
      is_pivot.push_back(1'b0);
      pivot_col.push_back(-1);
    end
    order_columns(cols, order);
    pivots = '0;
    foreach (order[k]) begin
      int c;
      int p;
      c = order[k];
      p = -1;
      foreach (mat[i]) begin
        if (!is_pivot[i] && mat[i][c]) begin
          p = i;
          break;
        end
      end
      if (p < 0) continue;
      is_pivot[p] = 1'b1;
      pivot_col[p] = c;
      pivots[c] = 1'b1;
      foreach (mat[j]) begin
        if (j != p && mat[j][c]) begin
          mat[j] ^= mat[p];
          resid[j] ^= resid[p];
        end
      end
    end
    consistent = 1'b1;
    flips = '0;
    foreach (mat[i]) begin
      if (!is_pivot[i] && resid[i]) consistent = 1'b0;
      if (is_pivot[i] && resid[i]) flips[pivot_col[i]] = 1'b1;
    end
  endfunction

  function automatic bit parity_holds(input osd_row_t row, input colset_t flips,
                                      input colset_t mask);
    return (^(row.cols & flips & mask)) == row.resid;
  endfunction

  // REFERENCE SELF-CHECK
  // A second method on the column vectors: the pivot columns are those that raise the rank
  // in solve order, the system is consistent when the residual vector lies in their span, and
  // a consistent solution flips pivot columns only and satisfies every row.
  function automatic bit reduce_into(inout rowset_t basis[OsdRows], inout bit used[OsdRows],
                                     input rowset_t vector, input bit insert);
    for (int b = OsdRows - 1; b >= 0; b--) begin
      if (!vector[b]) continue;
      if (used[b]) vector ^= basis[b];
      else begin
        if (insert) begin
          basis[b] = vector;
          used[b]  = 1'b1;
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void self_check(input osd_row_t rows[$], input osd_col_t cols[$],
                                     input bit consistent, input colset_t flips,
                                     input colset_t pivots);
    rowset_t basis[OsdRows];
    bit used[OsdRows];
    int order[$];
    rowset_t vector;
    colset_t mask;
    bit outside;
    mask = low_mask(cols.size());
    foreach (used[b]) used[b] = 1'b0;
    order_columns(cols, order);
    foreach (order[k]) begin
      int c;
      c = order[k];
      vector = '0;
      foreach (rows[i]) vector[i] = rows[i].cols[c];
      if (reduce_into(basis, used, vector, 1'b1) != pivots[c]) begin
        fail($sformatf("reference: column %0d pivot %0b, rank says otherwise", c, pivots[c]));
      end
    end
    vector = '0;
    foreach (rows[i]) vector[i] = rows[i].resid;
    outside = reduce_into(basis, used, vector, 1'b0);
    if (outside == consistent) fail("reference: consistency differs from the rank test");
    if (consistent) begin
      if ((flips & ~pivots) != '0) fail("reference: flips outside the pivot columns");
      foreach (rows[i]) begin
        if (!parity_holds(rows[i], flips, mask)) fail($sformatf("reference: row %0d not solved", i));
      end
    end
  endfunction

  // DRIVER
  task automatic do_reset();
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic do_clear();
    next_clear = 1'b1;
    tick();
    table_ref.delete();
    system_ref.delete();
    last_solved = 1'b0;
    windows++;
  endtask

  function automatic osd_col_t make_column(input int slot, input bit gen, input int rel);
    osd_col_t col;
    col.word = slot[SlotW-1:BankW];
    col.bank = slot[BankW-1:0];
    col.sign = urand() % 2;
    col.gen  = gen;
    col.rel  = OsdRelW'(rel);
    return col;
  endfunction

  function automatic int rel_value(input rel_e mode, input int k, input int count, input int base);
    case (mode)
      RelFew: return base + 3 * urange(0, 3);
      RelEqual: return base;
      RelRising: return (k * 255) / ((count > 1) ? count - 1 : 1);
      RelFalling: return 255 - (k * 255) / ((count > 1) ? count - 1 : 1);
      default: return urange(0, 255);
    endcase
  endfunction

  // Slots of a window: distinct, each generation in ascending slot order.
  int slot_used[int];

  function automatic void take_slots(input int count, output int slots[$]);
    slots.delete();
    while (slots.size() < count) begin
      int slot;
      slot = urange(0, (1 << SlotW) - 1);
      if (slot_used.exists(slot)) continue;
      slot_used[slot] = 1;
      slots.push_back(slot);
    end
    slots.sort();
  endfunction

  task automatic append_columns(input int count, input bit gen, input rel_e mode,
                                input int gap_percent);
    int slots[$];
    int base;
    if (table_ref.size() == 0) slot_used.delete();
    take_slots(count, slots);
    base = urange(0, 243);
    foreach (slots[k]) begin
      osd_col_t col;
      col = make_column(slots[k], gen, rel_value(mode, k, count, base));
      while (chance(gap_percent)) tick();
      next_col_valid = 1'b1;
      next_col = col;
      tick();
      table_ref.push_back(col);
    end
  endtask

  task automatic append_exact(input osd_col_t cols[$]);
    foreach (cols[k]) begin
      next_col_valid = 1'b1;
      next_col = cols[k];
      tick();
      table_ref.push_back(cols[k]);
    end
  endtask

  task automatic do_gather();
    next_gather = 1'b1;
    tick();
    system_ref.delete();
    last_solved = 1'b0;
  endtask

  function automatic logic [OsdRowPorts-1:0] port_pattern(input ports_e mode, input int left);
    logic [OsdRowPorts-1:0] valid;
    int taken;
    valid = '0;
    case (mode)
      PortsFull: valid = '1;
      PortsSparse: begin
        repeat (urange(1, 2)) valid[urange(0, OsdRowPorts - 1)] = 1'b1;
      end
      PortsTop: begin
        for (int p = OsdRowPorts - urange(1, 4); p < OsdRowPorts; p++) valid[p] = 1'b1;
      end
      default: begin
        int density;
        density = urange(10, 100);
        for (int p = 0; p < OsdRowPorts; p++) valid[p] = chance(density);
        if (valid == '0) valid[urange(0, OsdRowPorts - 1)] = 1'b1;
      end
    endcase
    taken = 0;
    for (int p = 0; p < OsdRowPorts; p++) begin
      if (valid[p]) begin
        if (taken == left) valid[p] = 1'b0;
        else taken++;
      end
    end
    return valid;
  endfunction

  task automatic send_rows(input osd_row_t rows[$], input ports_e mode, input int gap_percent);
    int next;
    next = 0;
    while (next < rows.size()) begin
      logic [OsdRowPorts-1:0] valid;
      osd_row_t [OsdRowPorts-1:0] data;
      if (chance(gap_percent) || (mode == PortsSparse && chance(30))) begin
        tick();
        continue;
      end
      valid = port_pattern(mode, rows.size() - next);
      for (int p = 0; p < OsdRowPorts; p++) begin
        if (valid[p]) begin
          data[p] = rows[next];
          system_ref.push_back(rows[next]);
          next++;
        end
      end
      next_rows_valid = valid;
      next_rows = data;
      rows_sent += $countones(valid);
      tick();
    end
  endtask

  task automatic check_overflow_settled();
    idle(2);
    if (osd_ctl_row_overflow !== (rows_now > OsdRows)) begin
      fail($sformatf("row overflow %0b after %0d rows", osd_ctl_row_overflow, rows_now));
    end
  endtask

  function automatic string describe_system();
    string text;
    text = $sformatf("%0d columns, %0d rows", table_ref.size(), system_ref.size());
    if (system_ref.size() <= 6 && table_ref.size() <= 16) begin
      foreach (table_ref[c]) text = {text, $sformatf("; col %0d rel %0d", c, table_ref[c].rel)};
      foreach (system_ref[i]) begin
        text = {text, $sformatf("; row %0d cols %0h resid %0b", i,
                                system_ref[i].cols & low_mask(table_ref.size()),
                                system_ref[i].resid)};
      end
    end
    return text;
  endfunction

  task automatic do_solve(output bit consistent);
    colset_t pivots;
    int waited;
    reference_solve(system_ref, table_ref, last_consistent, last_flips, pivots);
    self_check(system_ref, table_ref, last_consistent, last_flips, pivots);
    consistent = last_consistent;

    next_solve = 1'b1;
    solve_pending = 1'b1;
    solve_seen = 1'b0;
    eager_flip = last_consistent && chance(30);
    tick();
    waited = 1;
    while (!solve_seen && waited < SolveWatchdog) begin
      tick();
      waited++;
    end
    if (!solve_seen) begin
      fail($sformatf("no solve done within %0d cycles", SolveWatchdog));
      $fatal(1, "FAIL tb_osd: solve watchdog");
    end
    solves++;
    if (waited > max_solve_cycles) max_solve_cycles = waited;
    if (system_ref.size() > max_rows_solved) max_rows_solved = system_ref.size();
    if (table_ref.size() > max_cols_solved) max_cols_solved = table_ref.size();
    if (system_ref.size() == OsdRows && table_ref.size() == OsdCols) full_solves++;
    if (last_consistent) solved_consistent++;
    else solved_inconsistent++;
    if (solve_seen_consistent !== last_consistent) begin
      fail($sformatf("consistent %0b, reference %0b: %s", solve_seen_consistent, last_consistent,
                     describe_system()));
    end
    last_solved = 1'b1;
  endtask

  task automatic do_flip();
    osd_col_t expected[$];
    colset_t flips_dut;
    colset_t mask;
    int waited;
    int previous;
    if (!last_solved || !last_consistent) begin
      fail("testbench: flip without a consistent solve");
      return;
    end
    for (int c = 0; c < table_ref.size(); c++) if (last_flips[c]) expected.push_back(table_ref[c]);

    if (flip_started) eager_flips++;
    else begin
      next_flip = 1'b1;
      flip_pending = 1'b1;
      flips_seen.delete();
    end
    flip_started = 1'b0;
    tick();
    waited = 1;
    while (flip_pending && waited < FlipWatchdog) begin
      tick();
      waited++;
    end
    if (flip_pending) begin
      fail($sformatf("no flip done within %0d cycles", FlipWatchdog));
      $fatal(1, "FAIL tb_osd: flip watchdog");
    end
    idle(1);

    // stream against the reference
    if (flips_seen.size() != expected.size()) begin
      fail($sformatf("%0d flipped columns, reference %0d: %s", flips_seen.size(), expected.size(),
                     describe_system()));
    end
    foreach (flips_seen[k]) begin
      if (k < expected.size() && flips_seen[k] !== expected[k]) begin
        fail($sformatf("flip %0d is word %0d bank %0d, reference word %0d bank %0d: %s", k,
                       flips_seen[k].word, flips_seen[k].bank, expected[k].word, expected[k].bank,
                       describe_system()));
        break;
      end
    end

    // the design's own flips solve every row
    flips_dut = '0;
    previous = -1;
    foreach (flips_seen[k]) begin
      int index;
      index = -1;
      foreach (table_ref[c]) begin
        if (table_ref[c].word == flips_seen[k].word && table_ref[c].bank == flips_seen[k].bank) begin
          index = c;
        end
      end
      if (index < 0) begin
        fail($sformatf("flip %0d names no column of the table", k));
        continue;
      end
      if (flips_seen[k] !== table_ref[index]) fail($sformatf("flip %0d differs from its entry", k));
      if (index <= previous) fail($sformatf("flip %0d at index %0d after %0d", k, index, previous));
      previous = index;
      flips_dut[index] = 1'b1;
    end
    mask = low_mask(table_ref.size());
    foreach (system_ref[i]) begin
      if (!parity_holds(system_ref[i], flips_dut, mask)) begin
        fail($sformatf("row %0d keeps residual 1 after the design's flips", i));
        break;
      end
    end
    flipped_columns += flips_seen.size();
  endtask

  // SYSTEM GENERATION
  function automatic osd_row_t sparse_row(input int columns, input int weight);
    osd_row_t row;
    row.cols  = '0;
    row.resid = 1'b0;
    repeat (weight) row.cols[urange(0, columns - 1)] = 1'b1;
    return row;
  endfunction

  // Rows over columns 0 to columns-1, each reading at least one of them.
  function automatic osd_row_t shaped_row(input int columns, input int density);
    osd_row_t row;
    case (density)
      0: row = sparse_row(columns, urange(1, 4));
      1: row = sparse_row(columns, urange(1, 32));
      default: begin
        row.cols = random_set() & low_mask(columns);
        if (row.cols == '0) row.cols[urange(0, columns - 1)] = 1'b1;
      end
    endcase
    return row;
  endfunction

  function automatic bit row_parity(input colset_t cols, input colset_t solution);
    return ^(cols & solution);
  endfunction

  // An inconsistent system gets at least two rows.
  function automatic void make_system(input int columns, input int count, input kind_e kind,
                                      output osd_row_t rows[$]);
    colset_t solution;
    int density;
    int base_cols;
    int source[OsdCols][2];
    rows.delete();
    if (count == 0) return;
    density = urange(0, 2);
    solution = random_set() & low_mask(columns);
    base_cols = urange(1, columns);
    for (int c = 0; c < columns; c++) begin
      source[c][0] = urange(0, base_cols - 1);
      source[c][1] = chance(50) ? urange(0, base_cols - 1) : -1;
    end
    if (kind == KindInconsistent) count = (count < 2) ? 1 : count - 1;
    while (rows.size() < count) begin
      osd_row_t row;
      row = shaped_row(columns, density);
      case (kind)
        KindDeficient: begin
          colset_t cols;
          cols = row.cols;
          for (int c = base_cols; c < columns; c++) begin
            cols[c] = cols[source[c][0]] ^ ((source[c][1] >= 0) ? cols[source[c][1]] : 1'b0);
          end
          if (cols == '0) continue;
          row.cols  = cols;
          row.resid = chance(85) ? row_parity(cols, solution) : urand() % 2;
        end
        KindRandom: row.resid = urand() % 2;
        KindZeroResid: row.resid = 1'b0;
        default: row.resid = row_parity(row.cols, solution);
      endcase
      if ((kind == KindRedundant || kind == KindInconsistent) && rows.size() >= 2 && chance(35)) begin
        osd_row_t sum;
        sum = '0;
        repeat (urange(2, 3)) sum ^= rows[urange(0, rows.size() - 1)];
        if (sum.cols == '0) continue;
        row = sum;
      end
      rows.push_back(row);
    end
    if (kind == KindInconsistent) begin
      osd_row_t sum;
      int at;
      do begin
        sum = '0;
        repeat (urange(1, 3)) sum ^= rows[urange(0, rows.size() - 1)];
      end while (sum.cols == '0 && rows.size() > 1 && chance(95));
      if (sum.cols == '0) sum = rows[urange(0, rows.size() - 1)];
      sum.resid = ~sum.resid;
      at = urange(0, rows.size());
      rows.insert(at, sum);
    end
  endfunction

  // WINDOWS
  task automatic run_window(input string name, input int cols0, input int rows0, input kind_e kind0,
                            input bit grow, input int cols1, input int rows1, input kind_e kind1,
                            input rel_e rel_mode, input ports_e ports, input int gap_percent);
    osd_row_t rows[$];
    bit consistent;
    case_name = name;
    do_clear();
    idle(urange(0, 2));
    append_columns(cols0, 1'b0, rel_mode, gap_percent);
    idle(urange(0, 3));
    do_gather();
    make_system(cols0, rows0, kind0, rows);
    send_rows(rows, ports, gap_percent);
    idle(urange(0, 3));
    do_solve(consistent);
    if (!consistent && grow) begin
      grow_windows++;
      idle(urange(0, 3));
      append_columns(cols1, 1'b1, rel_mode, gap_percent);
      idle(urange(0, 3));
      do_gather();
      make_system(cols0 + cols1, rows1, kind1, rows);
      send_rows(rows, ports, gap_percent);
      idle(urange(0, 3));
      do_solve(consistent);
    end
    idle(urange(0, 2));
    if (consistent) do_flip();
    idle(urange(0, 2));
  endtask

  task automatic random_window(input int number);
    int cols0;
    int rows0;
    int cols1;
    bit grow;
    kind_e kind0;
    rel_e rel_mode;
    ports_e ports;
    case (urange(0, 3))
      0: cols0 = urange(1, 8);
      1: cols0 = urange(1, OsdCols);
      2: cols0 = urange(OsdCols - 8, OsdCols);
      default: cols0 = urange(8, 64);
    endcase
    case (urange(0, 3))
      0: rows0 = urange(0, 8);
      1: rows0 = urange(0, OsdRows);
      2: rows0 = urange(OsdRows - 16, OsdRows);
      default: rows0 = cols0 + urange(-4, 4);
    endcase
    if (rows0 < 0) rows0 = 0;
    if (rows0 > OsdRows) rows0 = OsdRows;
    grow = (cols0 < OsdCols) && chance(30);
    cols1 = grow ? urange(1, OsdCols - cols0) : 0;
    kind0 = grow ? KindInconsistent : kind_e'(urange(0, 5));
    if (grow && rows0 == 0) rows0 = 1;
    rel_mode = rel_e'(chance(60) ? RelRandom : urange(1, 4));
    ports = ports_e'(urange(0, 3));
    run_window($sformatf("random %0d", number), cols0, rows0, kind0, grow, cols1,
               urange(1, OsdRows), kind_e'(urange(0, 5)), rel_mode, ports,
               chance(50) ? 0 : urange(1, 20));
  endtask

  // DIRECTED CASES
  function automatic osd_row_t row_of(input colset_t cols, input bit resid);
    osd_row_t row;
    row.cols  = cols;
    row.resid = resid;
    return row;
  endfunction

  task automatic open_window(input string name, input int cols, input rel_e mode);
    case_name = name;
    do_clear();
    append_columns(cols, 1'b0, mode, 0);
    do_gather();
  endtask

  // Two rows over column 0, with the residuals given
  task automatic two_rows(input string name, input bit resid0, input bit resid1,
                          output bit consistent);
    osd_row_t rows[$];
    open_window(name, 2, RelRandom);
    rows.push_back(row_of(colset_t'('b01), resid0));
    rows.push_back(row_of(colset_t'('b01), resid1));
    send_rows(rows, PortsFull, 0);
    do_solve(consistent);
  endtask

  // A generated system over every column of a new window, flipped where consistent
  task automatic system_window(input string name, input int cols, input rel_e mode, input int count,
                               input kind_e kind, input ports_e ports, input bit settle);
    osd_row_t rows[$];
    bit consistent;
    open_window(name, cols, mode);
    make_system(cols, count, kind, rows);
    send_rows(rows, ports, 0);
    if (settle) check_overflow_settled();
    do_solve(consistent);
    if (consistent) do_flip();
    directed++;
  endtask

  // A small system solved by hand: rows {0,1} and {1,2}, both with residual 1.
  task automatic directed_hand(input string name, input int rel0, input int rel1, input int rel2,
                               input colset_t expected);
    osd_col_t cols[$];
    osd_row_t rows[$];
    bit consistent;
    case_name = name;
    do_clear();
    cols.push_back(make_column(10, 1'b0, rel0));
    cols.push_back(make_column(300, 1'b0, rel1));
    cols.push_back(make_column(301, 1'b0, rel2));
    append_exact(cols);
    do_gather();
    rows.push_back(row_of(colset_t'('b011), 1'b1));
    rows.push_back(row_of(colset_t'('b110), 1'b1));
    send_rows(rows, PortsRandom, 0);
    do_solve(consistent);
    if (!consistent || last_flips != expected) begin
      fail($sformatf("reference: hand case gives flips %0h, expected %0h", last_flips, expected));
    end
    do_flip();
    directed++;
  endtask

  task automatic directed_small();
    osd_col_t cols[$];
    osd_row_t rows[$];
    bit consistent;

    case_name = "empty system";
    do_clear();
    do_gather();
    do_solve(consistent);
    if (!consistent) fail("reference: empty system inconsistent");
    do_flip();
    directed++;

    open_window("columns and no rows", 5, RelRandom);
    idle(2);
    do_solve(consistent);
    do_flip();
    directed++;

    // order by reliability, then by index
    directed_hand("hand, lowest reliability first", 5, 5, 1, colset_t'('b101));
    directed_hand("hand, equal reliabilities", 9, 9, 9, colset_t'('b010));
    directed_hand("hand, tie broken by index", 3, 7, 3, colset_t'('b101));
    directed_hand("hand, extreme reliabilities", 255, 0, 255, colset_t'('b010));

    two_rows("contradicting rows", 1'b1, 1'b0, consistent);
    if (consistent) fail("reference: contradicting rows consistent");
    directed++;

    two_rows("repeated row", 1'b1, 1'b1, consistent);
    if (!consistent || last_flips != colset_t'('b01)) fail("reference: repeated row");
    do_flip();
    directed++;

    // a row of no indexed column still counts in the consistency
    open_window("row of no column", 3, RelRandom);
    rows.delete();
    rows.push_back(row_of(colset_t'('b011), 1'b1));
    rows.push_back(row_of('0, 1'b0));
    rows.push_back(row_of(colset_t'('b100), 1'b0));
    send_rows(rows, PortsSparse, 0);
    do_solve(consistent);
    do_flip();
    rows[1].resid = 1'b1;
    open_window("row of no column", 3, RelRandom);
    send_rows(rows, PortsSparse, 0);
    do_solve(consistent);
    if (consistent) fail("reference: empty row of residual 1 consistent");
    directed += 2;
  endtask

  task automatic directed_limits();
    osd_row_t rows[$];
    bit consistent;

    open_window("16 rows in one cycle", 20, RelRandom);
    make_system(20, OsdRowPorts, KindConsistent, rows);
    send_rows(rows, PortsFull, 0);
    do_solve(consistent);
    do_flip();
    directed++;

    for (int k = 0; k <= KindZeroResid; k++) begin
      system_window($sformatf("full size, kind %0d", k), OsdCols, rel_e'(k % 5), OsdRows,
                    kind_e'(k), PortsFull, 1'b1);
    end

    system_window("full size, equal reliabilities", OsdCols, RelEqual, OsdRows, KindRedundant,
                  PortsRandom, 1'b0);

    // 257 rows, then bursts past the limit, each followed by a clean window
    for (int extra = 1; extra <= 64; extra = (extra == 1) ? 16 : extra * 4) begin
      // The count is drawn after the clear's cycle to keep the stimulus,
      // because the column driver draws from the same generator every cycle.
      case_name = $sformatf("%0d rows", OsdRows + extra);
      do_clear();
      append_columns(urange(1, OsdCols), 1'b0, RelRandom, 0);
      do_gather();
      make_system(table_ref.size(), OsdRows + extra, KindRandom, rows);
      send_rows(rows, PortsFull, 0);
      check_overflow_settled();
      overflow_windows++;
      directed++;
      run_window("window after an overflow", urange(1, 30), urange(1, 60), KindConsistent, 1'b0, 0, 0,
                 KindConsistent, RelRandom, PortsRandom, 0);
    end

    open_window("overflow with sparse rows", 40, RelRandom);
    make_system(40, OsdRows + 1, KindRandom, rows);
    send_rows(rows, PortsRandom, 10);
    check_overflow_settled();
    overflow_windows++;
    directed++;

    // a new gather clears the overflow
    case_name = "gather after an overflow";
    do_gather();
    check_overflow_settled();
    make_system(40, 100, KindConsistent, rows);
    send_rows(rows, PortsTop, 0);
    check_overflow_settled();
    do_solve(consistent);
    do_flip();
    directed++;
  endtask

  task automatic directed_windows();
    osd_row_t rows[$];
    bit consistent;

    // a full window, then a small one that must see none of it
    open_window("large window", OsdCols, RelRandom);
    make_system(OsdCols, OsdRows, KindConsistent, rows);
    send_rows(rows, PortsFull, 0);
    do_solve(consistent);
    do_flip();
    open_window("small window after a large one", 3, RelRandom);
    rows.delete();
    rows.push_back(row_of(colset_t'('b111), 1'b1));
    send_rows(rows, PortsSparse, 0);
    do_solve(consistent);
    do_flip();
    case_name = "window of no columns after a large one";
    do_clear();
    do_gather();
    do_solve(consistent);
    do_flip();
    directed += 3;

    // gather 1 rebuilds the matrix while the table grows
    for (int k = 0; k < 6; k++) begin
      int cols0;
      cols0 = (k < 2) ? OsdCols / 2 : urange(1, OsdCols - 1);
      open_window($sformatf("second gather %0d", k), cols0, RelRandom);
      make_system(cols0, (k == 0) ? OsdRows : urange(2, OsdRows), KindInconsistent, rows);
      send_rows(rows, PortsFull, 0);
      do_solve(consistent);
      if (consistent) fail("reference: inconsistent system solved");
      grow_windows++;
      append_columns(OsdCols - cols0, 1'b1, rel_e'(k % 5), 0);
      do_gather();
      make_system(OsdCols, (k < 2) ? OsdRows / 2 + k : urange(1, OsdRows),
                  (k < 3) ? KindConsistent : kind_e'(urange(0, 5)), rows);
      send_rows(rows, ports_e'(k % 4), 0);
      do_solve(consistent);
      if (consistent) do_flip();
      directed++;
    end

    // gather 1 with rows over generation 0 only: stale rows of gather 0 would break it
    open_window("second gather over fewer rows", 8, RelRandom);
    rows.delete();
    rows.push_back(row_of(colset_t'('h01), 1'b1));
    rows.push_back(row_of(colset_t'('h01), 1'b0));
    for (int k = 1; k < 8; k++) rows.push_back(row_of(colset_t'(1) << k, 1'b1));
    send_rows(rows, PortsFull, 0);
    do_solve(consistent);
    append_columns(4, 1'b1, RelRandom, 0);
    do_gather();
    rows.delete();
    rows.push_back(row_of(colset_t'('h300), 1'b1));
    send_rows(rows, PortsSparse, 0);
    do_solve(consistent);
    if (!consistent) fail("reference: second gather over fewer rows");
    do_flip();
    directed++;
  endtask

  initial begin
    int seed;
    // the simulator's seed picks the stimulus unless a seed is given
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom() % 1000000);
    $display("tb_osd: seed %0d", seed);
    rng_state ^= 64'(seed) * 64'h0000_0100_0000_01b3;
    do_reset();
    tick();

    directed_small();
    directed_limits();
    directed_windows();
    for (int w = 0; w < RandomWindows; w++) random_window(w);

    $display("tb_osd: %0d windows, %0d directed cases, %0d grown, %0d overflows, %0d rows sent",
             windows, directed, grow_windows, overflow_windows, rows_sent);
    $display("tb_osd: %0d solves, %0d consistent, %0d inconsistent, %0d of %0d rows and %0d columns",
             solves, solved_consistent, solved_inconsistent, full_solves, OsdRows, OsdCols);
    $display("tb_osd: %0d columns flipped, %0d flips requested with the solve's done",
             flipped_columns, eager_flips);
    $display("tb_osd: largest system %0d rows and %0d columns, longest solve %0d cycles",
             max_rows_solved, max_cols_solved, max_solve_cycles);
    if (errors != 0) $fatal(1, "FAIL tb_osd: %0d errors", errors);
    $display("PASS tb_osd");
    $finish;
  end

endmodule
