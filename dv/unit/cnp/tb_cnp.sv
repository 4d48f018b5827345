// Unit testbench of the check-node processor against a behavioural row-update model.
module tb_cnp;
  import lbv_pkg::*;

  localparam int unsigned CsWords = 64;
  localparam int LatLanes = 6;
  localparam int LatOut = LatLanes + LatCnp;
  localparam int MinReissue = 18;  // same row again after its last record, as the scoreboard allows
  localparam int ResetCycles = 4;
  localparam int Watchdog = 400000;
  localparam int RandomPhases = 160;

  localparam int JobPair = 0;  // one or two rows of up to 8 edges
  localparam int JobRow = 1;  // one row in one record
  localparam int JobTwo = 2;  // one row over two records

  typedef lane_rd_t [CnpLanes-1:0] lanes_t;

  typedef struct packed {
    post_t [CnpLanes-1:0] q;
    llr_t [CnpLanes-1:0]  r;
    logic [CnpLanes-1:0]  lane_valid;
    logic [CnpLanes-1:0]  sign;
    logic [CnpLanes-1:0]  row_flag;
    logic [CnpLanes-1:0]  flag_check;  // lanes of a row in a pass
    seg_result_t [1:0]    seg;
  } expect_t;

  // DEVICE UNDER TEST
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic        [  AlphaW-1:0] regs_cnp_alpha;
  logic        [   BetaW-1:0] regs_cnp_beta;
  logic                       gs_cnp_valid;
  cnp_ctl_t                   gs_cnp_ctl;
  logic                       gs_cnp_first_iter;
  osd_pass_e                  gs_cnp_pass;
  lanes_t                     rdn_cnp_lane;
  logic                       cnp_vnu_valid;
  post_t       [CnpLanes-1:0] cnp_vnu_q;
  llr_t        [CnpLanes-1:0] cnp_vnu_r;
  logic        [CnpLanes-1:0] cnp_vnu_lane_valid;
  logic        [CnpLanes-1:0] cnp_vnu_sign;
  logic        [CnpLanes-1:0] cnp_vnu_row_flag;
  seg_result_t [         1:0] cnp_conv_seg;

  lbv_cnp #(
      .CsWords(CsWords)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_cnp_alpha    (regs_cnp_alpha),
      .regs_cnp_beta     (regs_cnp_beta),
      .gs_cnp_valid      (gs_cnp_valid),
      .gs_cnp_ctl        (gs_cnp_ctl),
      .gs_cnp_first_iter (gs_cnp_first_iter),
      .gs_cnp_pass       (gs_cnp_pass),
      .rdn_cnp_lane      (rdn_cnp_lane),
      .cnp_vnu_valid     (cnp_vnu_valid),
      .cnp_vnu_q         (cnp_vnu_q),
      .cnp_vnu_r         (cnp_vnu_r),
      .cnp_vnu_lane_valid(cnp_vnu_lane_valid),
      .cnp_vnu_sign      (cnp_vnu_sign),
      .cnp_vnu_row_flag  (cnp_vnu_row_flag),
      .cnp_conv_seg      (cnp_conv_seg)
  );

  always #5 clk = ~clk;

  // The row gathering beside the processors runs its own stimulus alongside.
  bit rows_done;
  int rows_errors;

  tb_osd_rows u_rows (
      .done  (rows_done),
      .errors(rows_errors)
  );

  // RANDOM NUMBERS
  // A private generator keeps the stimulus identical across simulators and seeds.
  logic [63:0] rng_state = 64'h2545_f491_4f6c_dd1d;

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

  // ROW MODEL
  class row_state;
    bit valid;
    int degree;
    int n1;
    int n2;
    int idx;
    bit syn;
    bit sign[MaxRowDeg];
  endclass

  row_state rows[int];  // by check-state word and half
  int alpha;
  int beta;

  // Edges of the row being modelled, in edge order.
  int row_p[$];
  bit row_stored[$];
  int row_q[$];
  int row_r[$];
  bit row_satisfied;
  bit row_gen0;  // a marked edge of generation 0
  osd_pass_e job_pass;  // pass of the decode being built

  // Stimulus coverage, every point must be reached
  int cov_q_high;
  int cov_q_low;
  int cov_r_old_max;
  int cov_r_old_min;
  int cov_p_max;
  int cov_p_min;
  int cov_tie;
  int cov_n_max;
  int cov_n_offset_zero;
  int cov_single_pair;
  int cov_single_row;
  int cov_short_pair_both;
  int cov_short_row;
  int cov_long_row;
  int cov_two_records;
  int cov_feedback;
  int cov_satisfied;
  int cov_unsatisfied;
  int cov_min_reissue;
  int cov_shared_word;
  int cov_edgeless_reissue;
  int cov_reset_dropped;
  int cov_issue_after_reset;
  int cov_pass_flag[4][2];
  int cov_pass_min_word;
  int cov_pass_two_records;
  int cov_alpha[32];
  int cov_beta[16];

  function automatic int clamp(input int value, input int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int norm(input int magnitude);
    int value;
    value = (alpha * magnitude) / 16 - beta;
    if (value < 0) value = 0;
    if (value > 127) value = 127;
    if (value == 0 && magnitude > 0 && alpha > 0) cov_n_offset_zero++;
    if (value == 127) cov_n_max++;
    return value;
  endfunction

  function automatic void run_row(input int key, input bit first_iter, input bit ctl_syn);
    row_state state;
    int degree;
    int r_old;
    int q8;
    int mag[$];
    bit sign[$];
    int min1;
    int min2;
    int idx;
    int n1;
    int n2;
    int ties;
    bit syn;
    bit old_parity;
    bit parity;

    if (!rows.exists(key)) rows[key] = new();
    state  = rows[key];
    degree = row_p.size();
    if (!first_iter && (!state.valid || state.degree != degree)) begin
      $fatal(1, "tb_cnp: row %0d used without a first iteration", key);
    end
    if (!first_iter) cov_feedback++;

    old_parity = 1'b0;
    for (int e = 0; e < degree; e++) old_parity ^= state.sign[e];

    row_q = {};
    row_r = {};
    for (int e = 0; e < degree; e++) begin
      if (first_iter) begin
        r_old = 0;
      end else begin
        r_old = (e == state.idx) ? state.n2 : state.n1;
        if (state.syn ^ old_parity ^ state.sign[e]) r_old = -r_old;
      end
      if (r_old == 127) cov_r_old_max++;
      if (r_old == -127) cov_r_old_min++;
      if (row_p[e] == 511) cov_p_max++;
      if (row_p[e] == -511) cov_p_min++;
      if (row_p[e] - r_old > 511) cov_q_high++;
      if (row_p[e] - r_old < -511) cov_q_low++;
      row_q.push_back(clamp(row_p[e] - r_old, 511));
      q8 = clamp(row_q[e], 127);
      sign.push_back(q8 < 0);
      mag.push_back(q8 < 0 ? -q8 : q8);
    end

    min1 = 1 << 30;
    idx  = 0;
    for (int e = 0; e < degree; e++) begin
      if (mag[e] < min1) begin
        min1 = mag[e];
        idx  = e;
      end
    end
    min2 = 127;
    ties = 0;
    for (int e = 0; e < degree; e++) begin
      if (e != idx && mag[e] < min2) min2 = mag[e];
      if (mag[e] == min1) ties++;
    end
    if (ties > 1) cov_tie++;
    if (degree == 0) min1 = 127;  // a row of no edges: nothing to normalize
    n1 = norm(min1);
    n2 = norm(min2);

    syn = ctl_syn;
    parity = syn;
    for (int e = 0; e < degree; e++) parity ^= sign[e];
    for (int e = 0; e < degree; e++) begin
      int magnitude;
      magnitude = (e == idx) ? n2 : n1;
      row_r.push_back((parity ^ sign[e]) ? -magnitude : magnitude);
    end

    parity = syn;
    for (int e = 0; e < degree; e++) parity ^= row_stored[e];
    row_satisfied = !parity;
    if (row_satisfied) cov_satisfied++;
    else cov_unsatisfied++;

    state.valid = 1'b1;
    state.degree = degree;
    state.n1 = n1;
    state.n2 = n2;
    state.idx = idx;
    state.syn = syn;
    for (int e = 0; e < degree; e++) state.sign[e] = sign[e];
  endfunction

  // PROCESSOR WORK
  class cnp_job;
    int kind;
    int slot;
    bit half_valid[2];
    bit stray[2];  // lanes of an unused half are valid but belong to no row
    logic [CnpLanes-1:0] mask[2];
    bit syn[2];
    int last_issue;
  endclass

  cnp_job jobs[$];

  // SCHEDULE BY CYCLE
  bit sched_valid[int];
  cnp_ctl_t sched_ctl[int];
  bit sched_first[int];
  osd_pass_e sched_pass[int];
  lanes_t sched_lanes[int];
  expect_t sched_expect[int];
  bit sched_reset[int];
  int sched_alpha[int];
  int sched_beta[int];
  int cursor;
  int p_profile;

  function automatic cnp_ctl_t random_ctl();
    logic [63:0] bits;
    bits = {urand(), urand()};
    return bits[$bits(cnp_ctl_t)-1:0];
  endfunction

  function automatic lane_rd_t random_lane();
    logic [31:0] bits;
    bits = urand();
    return bits[$bits(lane_rd_t)-1:0];
  endfunction

  function automatic logic [CnpLanes-1:0] random_mask(input int lanes, input int count);
    logic [CnpLanes-1:0] mask;
    int left;
    mask = '0;
    left = count;
    while (left > 0) begin
      int lane;
      lane = urange(0, lanes - 1);
      if (!mask[lane]) begin
        mask[lane] = 1'b1;
        left--;
      end
    end
    return mask;
  endfunction

  function automatic int pick_degree(input int low, input int high);
    if (chance(15)) return low;
    if (chance(15)) return high;
    return urange(low, high);
  endfunction

  function automatic cnp_job make_job(input int kind, input int slot);
    cnp_job job;
    job = new();
    job.kind = kind;
    job.slot = slot;
    job.last_issue = -1000;
    job.mask[0] = '0;
    job.mask[1] = '0;
    for (int h = 0; h < 2; h++) begin
      job.syn[h] = chance(50);
      job.half_valid[h] = 1'b0;
      job.stray[h] = 1'b0;
    end
    case (kind)
      JobPair: begin
        job.half_valid[0] = chance(85);
        job.half_valid[1] = !job.half_valid[0] || chance(80);
        for (int h = 0; h < 2; h++) begin
          if (job.half_valid[h]) begin
            job.mask[0] |= random_mask(SegLanes, pick_degree(1, SegLanes)) << (h * SegLanes);
          end else begin
            job.stray[h] = chance(30);
          end
        end
      end
      JobRow: begin
        job.half_valid[0] = 1'b1;
        if (chance(70)) job.mask[0] = random_mask(CnpLanes, pick_degree(9, 16));
        else job.mask[0] = random_mask(CnpLanes, pick_degree(1, 8));
      end
      default: begin
        logic [2*CnpLanes-1:0] both;
        int degree;
        job.half_valid[0] = 1'b1;
        degree = chance(85) ? pick_degree(17, 32) : pick_degree(1, 16);
        both = '0;
        while (degree > 0) begin
          int position;
          position = urange(0, 2 * CnpLanes - 1);
          if (!both[position]) begin
            both[position] = 1'b1;
            degree--;
          end
        end
        job.mask[0] = both[CnpLanes-1:0];
        job.mask[1] = both[2*CnpLanes-1:CnpLanes];
      end
    endcase
    return job;
  endfunction

  function automatic int random_post(input int tie_value);
    int choice;
    choice = urange(0, 99);
    case (p_profile)
      0: begin
        if (choice < 30) return chance(50) ? 511 : -511;
        if (choice < 60) return chance(50) ? urange(380, 511) : urange(-511, -380);
        return urange(-511, 511);
      end
      1: begin
        if (choice < 40) return chance(50) ? tie_value : -tie_value;
        return urange(-60, 60);
      end
      default: begin
        if (choice < 10) return chance(50) ? 511 : -511;
        if (choice < 25) return chance(50) ? tie_value : -tie_value;
        if (choice < 55) return urange(-40, 40);
        if (choice < 75) return urange(-200, 200);
        return urange(-511, 511);
      end
    endcase
  endfunction

  function automatic void add_row(input int key, input bit first_iter, input bit ctl_syn,
                                  input lanes_t lanes[2], input logic [CnpLanes-1:0] masks[2],
                                  input int records, inout expect_t expected[2]);
    row_p = {};
    row_stored = {};
    row_gen0 = 1'b0;
    for (int r = 0; r < records; r++) begin
      for (int lane = 0; lane < CnpLanes; lane++) begin
        if (masks[r][lane]) begin
          row_p.push_back(int'(lanes[r][lane].post));
          // In a pass the stored sign field is the mark, and parity comes from the posterior.
          if (job_pass != PassNone) begin
            row_stored.push_back(lanes[r][lane].post[PostW-1]);
            row_gen0 |= lanes[r][lane].sign_stored && !lanes[r][lane].post[PostW-2];
          end else begin
            row_stored.push_back(lanes[r][lane].sign_stored);
          end
        end
      end
    end
    run_row(key, first_iter, ctl_syn);
    begin
      int e;
      e = 0;
      for (int r = 0; r < records; r++) begin
        for (int lane = 0; lane < CnpLanes; lane++) begin
          if (masks[r][lane]) begin
            bit flag;
            expected[r].q[lane] = (job_pass != PassNone) ? lanes[r][lane].post : post_t'(row_q[e]);
            expected[r].r[lane] = llr_t'(row_r[e]);
            if (job_pass != PassNone) begin
              flag = (job_pass == PassGrow) ? row_gen0 : !row_satisfied;
              expected[r].flag_check[lane] = 1'b1;
              expected[r].row_flag[lane] = flag;
              cov_pass_flag[job_pass][flag]++;
              if (records == 2) cov_pass_two_records++;
            end
            e++;
          end
        end
      end
    end
  endfunction

  function automatic void issue_job(input cnp_job job, input bit first_iter, input bit no_bubble);
    int records;
    int start;
    int tie_value;
    lanes_t lanes[2];
    logic [CnpLanes-1:0] row_masks[2];
    cnp_ctl_t ctl[2];
    expect_t expected[2];

    records = (job.kind == JobTwo) ? 2 : 1;
    start   = cursor;
    if (!no_bubble && chance(30)) start += urange(1, 4);
    if (start < job.last_issue + MinReissue) begin
      start = job.last_issue + MinReissue;
      if (chance(40)) start += urange(1, 3);
    end
    if (start == job.last_issue + MinReissue) cov_min_reissue++;
    tie_value = urange(0, 127);

    for (int r = 0; r < 2; r++) begin
      for (int lane = 0; lane < CnpLanes; lane++) begin
        bit in_use;
        bit stray;
        in_use = (r < records) && job.mask[r][lane];
        stray = 1'b0;
        if (job.kind == JobPair && !job.half_valid[lane/SegLanes] && job.stray[lane/SegLanes]) begin
          in_use = chance(50);
          stray  = 1'b1;
        end
        lanes[r][lane].valid = in_use;
        lanes[r][lane].sign_stored = chance((job_pass != PassNone) ? 35 : 50);
        lanes[r][lane].post = post_t'(random_post(tie_value));
        // A marked word of a pass may hold any pattern, the one of -512 included.
        if (job_pass != PassNone && lanes[r][lane].sign_stored) begin
          lanes[r][lane].post = chance(10) ? post_t'(10'h200) : post_t'(urand());
          if (in_use && lanes[r][lane].post == post_t'(10'h200)) cov_pass_min_word++;
        end
        expected[r].q[lane] = lanes[r][lane].post;
        expected[r].r[lane] = '0;
        expected[r].lane_valid[lane] = in_use && !stray;  // lanes outside every row are not written
        expected[r].sign[lane] = lanes[r][lane].sign_stored;
      end
      expected[r].seg = '0;
      expected[r].row_flag = '0;
      expected[r].flag_check = '0;
      ctl[r] = random_ctl();
      ctl[r].seg[0].slot = CsSlotW'(job.slot);
      ctl[r].seg[1].slot = CsSlotW'(job.slot);
      for (int h = 0; h < 2; h++) begin
        ctl[r].seg[h].syn = job.syn[h];
      end
    end

    case (job.kind)
      JobPair: begin
        ctl[0].pair = 1'b1;
        for (int h = 0; h < 2; h++) begin
          ctl[0].seg[h].valid = job.half_valid[h];
          if (job.half_valid[h]) begin
            ctl[0].seg[h].first = 1'b1;
            ctl[0].seg[h].last = 1'b1;
            row_masks[0] = job.mask[0] & (CnpLanes'(8'hff) << (h * SegLanes));
            row_masks[1] = '0;
            add_row(2 * job.slot + h, first_iter, job.syn[h], lanes, row_masks, 1, expected);
            expected[0].seg[h] = '{valid: 1'b1, satisfied: row_satisfied, last: 1'b1};
            if ($countones(row_masks[0]) == 1) cov_single_pair++;
          end
        end
        if (job.half_valid[0] && job.half_valid[1]) cov_short_pair_both++;
      end
      JobRow: begin
        ctl[0].pair = 1'b0;
        ctl[0].seg[0].valid = 1'b1;
        ctl[0].seg[0].first = 1'b1;
        ctl[0].seg[0].last = 1'b1;
        ctl[0].seg[1].valid = 1'b0;
        row_masks = job.mask;
        add_row(2 * job.slot, first_iter, job.syn[0], lanes, row_masks, 1, expected);
        expected[0].seg[0] = '{valid: 1'b1, satisfied: row_satisfied, last: 1'b1};
        if ($countones(job.mask[0]) == 1) cov_single_row++;
        if ($countones(job.mask[0]) <= SegLanes) cov_short_row++;
        else cov_long_row++;
      end
      default: begin
        for (int r = 0; r < 2; r++) begin
          ctl[r].pair = 1'b0;
          ctl[r].seg[0].valid = 1'b1;
          ctl[r].seg[0].first = (r == 0);
          ctl[r].seg[0].last = (r == 1);
          ctl[r].seg[1].valid = 1'b0;
        end
        row_masks = job.mask;
        add_row(2 * job.slot, first_iter, job.syn[0], lanes, row_masks, 2, expected);
        expected[1].seg[0] = '{valid: 1'b1, satisfied: row_satisfied, last: 1'b1};
        cov_two_records++;
      end
    endcase

    for (int r = 0; r < records; r++) begin
      if (sched_valid.exists(start + r)) $fatal(1, "tb_cnp: schedule collision at %0d", start + r);
      sched_valid[start+r] = 1'b1;
      sched_ctl[start+r] = ctl[r];
      sched_first[start+r] = first_iter;
      sched_pass[start+r] = job_pass;
      sched_lanes[start+r+LatLanes] = lanes[r];
      sched_expect[start+r+LatOut] = expected[r];
    end
    cov_alpha[alpha]++;
    cov_beta[beta]++;
    job.last_issue = start + records - 1;
    cursor = start + records;
  endfunction

  // Records still in the pipeline when reset is asserted produce nothing.
  function automatic void insert_reset();
    int dropped[$];
    foreach (sched_expect[c]) begin
      if (c > cursor) dropped.push_back(c);
    end
    foreach (dropped[i]) sched_expect.delete(dropped[i]);
    if (dropped.size() > 0) cov_reset_dropped++;
    for (int c = cursor; c < cursor + ResetCycles; c++) sched_reset[c] = 1'b1;
    cursor += ResetCycles;
    foreach (jobs[i]) jobs[i].last_issue = -1000;
  endfunction

  function automatic void set_weights(input int new_alpha, input int new_beta);
    cursor += LatOut + 2;
    alpha = new_alpha;
    beta = new_beta;
    sched_alpha[cursor] = alpha;
    sched_beta[cursor] = beta;
  endfunction

  function automatic void shuffle_jobs();
    for (int i = jobs.size() - 1; i > 0; i--) begin
      int j;
      cnp_job keep;
      j = urange(0, i);
      keep = jobs[i];
      jobs[i] = jobs[j];
      jobs[j] = keep;
    end
  endfunction

  function automatic void make_jobs(input int count);
    int slots[$];
    for (int s = 0; s < CsWords; s++) slots.push_back(s);
    for (int i = slots.size() - 1; i > 0; i--) begin
      int j;
      int keep;
      j = urange(0, i);
      keep = slots[i];
      slots[i] = slots[j];
      slots[j] = keep;
    end
    jobs = {};
    for (int i = 0; i < count; i++) begin
      int kind;
      kind = urange(0, 2);
      jobs.push_back(make_job(kind, slots.pop_front()));
    end
    // Two rows in opposite halves of one word, issued in different records.
    if (chance(50)) begin
      cnp_job low;
      cnp_job high;
      int slot;
      slot = slots.pop_front();
      low = make_job(JobPair, slot);
      high = make_job(JobPair, slot);
      low.half_valid[1] = 1'b0;
      low.mask[0][CnpLanes-1:SegLanes] = '0;
      high.half_valid[0] = 1'b0;
      high.mask[0][SegLanes-1:0] = '0;
      if (!low.half_valid[0]) begin
        low.half_valid[0] = 1'b1;
        low.mask[0][0] = 1'b1;
      end
      if (!high.half_valid[1]) begin
        high.half_valid[1] = 1'b1;
        high.mask[0][SegLanes] = 1'b1;
      end
      jobs.push_back(low);
      jobs.push_back(high);
      cov_shared_word++;
    end
  endfunction

  // One decode: a few legs of a few iterations over a fixed set of rows.
  function automatic void run_decode(input int new_alpha, input int new_beta, input int job_count,
                                     input int legs, input int iterations, input bit with_reset,
                                     input int profile, input osd_pass_e pass = PassNone);
    int reset_leg;
    int reset_iteration;
    int reset_job;
    set_weights(new_alpha, new_beta);
    make_jobs(job_count);
    job_pass = pass;
    p_profile = (profile < 0) ? urange(0, 2) : profile;
    reset_leg = with_reset ? urange(0, legs - 1) : -1;
    reset_iteration = urange(0, iterations - 1);
    reset_job = urange(0, jobs.size() - 1);
    for (int leg = 0; leg < legs; leg++) begin
      int iteration;
      bit after_reset;
      iteration   = 0;
      after_reset = 1'b0;
      while (iteration < iterations) begin
        bit restart;
        restart = 1'b0;
        if (chance(20)) shuffle_jobs();
        foreach (jobs[j]) begin
          if (leg == reset_leg && iteration == reset_iteration && j == reset_job) begin
            restart = 1'b1;
            break;
          end
          issue_job(jobs[j], iteration == 0, after_reset);
          after_reset = 1'b0;
        end
        if (restart) begin
          // Records in flight are lost, so the leg starts again from its first iteration.
          insert_reset();
          cov_issue_after_reset++;
          reset_leg   = -1;
          after_reset = 1'b1;
          iteration   = 0;
        end else begin
          iteration++;
        end
      end
    end
  endfunction

  // A row of no edges names no column, so its next iteration may issue in the next cycle and
  // read its word before its own write, which still holds the bit of the window before.
  function automatic void edgeless_row();
    cnp_job job;
    set_weights(16, 0);
    job = make_job(JobRow, 0);
    job.mask[0] = '0;
    job.syn[0] = 1'b0;
    issue_job(job, 1'b1, 1'b1);
    cursor += LatOut + 2;
    job.syn[0] = 1'b1;
    for (int iteration = 0; iteration < 3; iteration++) begin
      job.last_issue = -1000;
      issue_job(job, iteration == 0, 1'b1);
    end
    cov_edgeless_reissue++;
  endfunction

  function automatic void build_schedule();
    int corner_alpha[9] = '{12, 0, 0, 16, 16, 31, 31, 1, 17};
    int corner_beta [9] = '{0, 0, 15, 0, 15, 0, 15, 0, 1};
    for (int c = 0; c < ResetCycles; c++) sched_reset[c] = 1'b1;
    cursor = ResetCycles;
    alpha = 12;
    beta = 0;
    sched_alpha[0] = alpha;
    sched_beta[0] = beta;

    // Directed: one decode per alpha and beta corner.
    foreach (corner_alpha[i]) begin
      run_decode(corner_alpha[i], corner_beta[i], urange(4, 14), 2, 4, 1'b0, i % 3);
    end

    edgeless_row();

    // Directed: few rows, so every re-issue waits for the scoreboard distance.
    run_decode(31, 0, 1, 1, 8, 1'b0, 0);
    run_decode(16, 0, 2, 2, 6, 1'b0, 1);

    // Post-processor passes: one iteration each, marks and generations in the lanes.
    for (int i = 0; i < 40; i++) begin
      run_decode(urange(0, 31), urange(0, 15), urange(1, 20), 1, 1, 1'b0, -1,
                 osd_pass_e'(urange(1, 3)));
    end

    // Random decodes, some with a reset in mid-traffic.
    for (int i = 0; i < RandomPhases; i++) begin
      int new_alpha;
      int new_beta;
      new_alpha = urange(0, 31);
      new_beta  = urange(0, 15);
      run_decode(new_alpha, new_beta, urange(1, 20), urange(1, 3), urange(1, 6), chance(25), -1);
    end
    cursor += LatOut + 4;
  endfunction

  // DRIVE AND CHECK
  int errors;
  int records_checked;

  task automatic check_cycle(input int c);
    if (sched_expect.exists(c)) begin
      expect_t expected;
      expected = sched_expect[c];
      records_checked++;
      if (!cnp_vnu_valid) begin
        $error("cycle %0d: output record missing", c);
        errors++;
      end
      for (int lane = 0; lane < CnpLanes; lane++) begin
        if (cnp_vnu_q[lane] !== expected.q[lane] || cnp_vnu_r[lane] !== expected.r[lane]
            || cnp_vnu_lane_valid[lane] !== expected.lane_valid[lane]
            || cnp_vnu_sign[lane] !== expected.sign[lane]) begin
          $error(
              "cycle %0d lane %0d: Q %0d R %0d valid %0b sign %0b, expected Q %0d R %0d valid %0b sign %0b",
              c, lane, int'(cnp_vnu_q[lane]), int'(cnp_vnu_r[lane]), cnp_vnu_lane_valid[lane],
              cnp_vnu_sign[lane], int'(expected.q[lane]), int'(expected.r[lane]),
              expected.lane_valid[lane], expected.sign[lane]);
          errors++;
        end
      end
      if ((cnp_vnu_row_flag & expected.flag_check) !== expected.row_flag) begin
        $error("cycle %0d: row flags %h on lanes %h, expected %h", c, cnp_vnu_row_flag,
               expected.flag_check, expected.row_flag);
        errors++;
      end
      for (int h = 0; h < 2; h++) begin
        if (cnp_conv_seg[h] !== expected.seg[h]) begin
          $error("cycle %0d half %0d: row result %03b, expected %03b", c, h, cnp_conv_seg[h],
                 expected.seg[h]);
          errors++;
        end
      end
    end else begin
      if (cnp_vnu_valid !== 1'b0 || cnp_conv_seg[0].valid !== 1'b0
          || cnp_conv_seg[1].valid !== 1'b0) begin
        $error("cycle %0d: output without a record", c);
        errors++;
      end
    end
  endtask

  task automatic drive_cycle(input int c);
    rst_n = !sched_reset.exists(c);
    if (sched_alpha.exists(c)) begin
      regs_cnp_alpha = AlphaW'(sched_alpha[c]);
      regs_cnp_beta  = BetaW'(sched_beta[c]);
    end
    if (sched_valid.exists(c)) begin
      gs_cnp_valid = 1'b1;
      gs_cnp_ctl = sched_ctl[c];
      gs_cnp_first_iter = sched_first[c];
      gs_cnp_pass = sched_pass[c];
    end else begin
      gs_cnp_pass = osd_pass_e'(urange(0, 3));
      gs_cnp_valid = 1'b0;
      gs_cnp_ctl = random_ctl();
      gs_cnp_first_iter = chance(50);
    end
    if (sched_lanes.exists(c)) begin
      rdn_cnp_lane = sched_lanes[c];
    end else begin
      for (int lane = 0; lane < CnpLanes; lane++) begin
        rdn_cnp_lane[lane] = random_lane();
      end
    end
  endtask

  function automatic void require(input string name, input int count);
    if (count == 0) begin
      $error("coverage point not reached: %s", name);
      errors++;
    end
  endfunction

  task automatic check_coverage();
    require("Q above +511", cov_q_high);
    require("Q below -511", cov_q_low);
    require("R_old = +127", cov_r_old_max);
    require("R_old = -127", cov_r_old_min);
    require("P' = +511", cov_p_max);
    require("P' = -511", cov_p_min);
    require("min1 tie", cov_tie);
    require("n = 127", cov_n_max);
    require("offset clamps to 0", cov_n_offset_zero);
    require("single-edge short row", cov_single_pair);
    require("single-edge 16-lane row", cov_single_row);
    require("two short rows in one record", cov_short_pair_both);
    require("row of up to 8 edges without pairing", cov_short_row);
    require("row of 9 to 16 edges", cov_long_row);
    require("row over two records", cov_two_records);
    require("check-state feedback", cov_feedback);
    require("satisfied row", cov_satisfied);
    require("unsatisfied row", cov_unsatisfied);
    require("re-issue at the minimum distance", cov_min_reissue);
    require("two records sharing one word", cov_shared_word);
    require("row of no edges issued in consecutive cycles", cov_edgeless_reissue);
    require("records dropped by reset", cov_reset_dropped);
    require("issue in the first cycle after reset", cov_issue_after_reset);
    require("mark pass, row flag clear", cov_pass_flag[PassMark][0]);
    require("mark pass, row flag set", cov_pass_flag[PassMark][1]);
    require("gather pass, row flag set", cov_pass_flag[PassGather][1]);
    require("grow pass, row flag clear", cov_pass_flag[PassGrow][0]);
    require("grow pass, row flag set", cov_pass_flag[PassGrow][1]);
    require("marked word with the pattern of -512", cov_pass_min_word);
    require("pass over a row of two records", cov_pass_two_records);
    require("alpha 0", cov_alpha[0]);
    require("alpha 16", cov_alpha[16]);
    require("alpha 31", cov_alpha[31]);
    require("beta 0", cov_beta[0]);
    require("beta 15", cov_beta[15]);
  endtask

  initial begin : watchdog
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "tb_cnp: watchdog expired");
  end

  initial begin : main
    int last_cycle;
    errors = 0;
    records_checked = 0;
    build_schedule();
    last_cycle = cursor;
    $display("tb_cnp: %0d records over %0d cycles", sched_valid.num(), last_cycle);
    for (int c = 0; c <= last_cycle; c++) begin
      @(negedge clk);
      check_cycle(c);
      drive_cycle(c);
    end
    check_coverage();
    wait (rows_done);
    errors += rows_errors;
    $display(
        "tb_cnp: %0d output records checked, %0d rows with feedback, %0d ties, %0d Q saturations",
        records_checked, cov_feedback, cov_tie, cov_q_high + cov_q_low);
    if (records_checked != sched_expect.num()) begin
      $error("checked %0d records, %0d expected", records_checked, sched_expect.num());
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_cnp: %0d errors", errors);
    $display("PASS tb_cnp");
    $finish;
  end

endmodule
