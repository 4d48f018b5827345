// BP engine on a small hand-built graph against a sequential layered min-sum model.
module tb_engine;
  import lbv_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam int unsigned SlotWords = 24;
  localparam int unsigned CsWords = 64;
  localparam int unsigned NumRecords = 128;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned Dets = 256;  // detectors per round
  localparam int unsigned Bpr = 4;
  localparam int unsigned Phases = 2;
  localparam int unsigned Rounds = 3;
  localparam int unsigned BigRounds = 20;  // a window that does not fit the banks
  localparam int unsigned Templates = 5;
  localparam int unsigned LegWords = 33;
  localparam int unsigned DecodeHold = 60;  // head hold of the decode count case
  localparam int SweepDoneLag = 2;  // last prior read to the sweep's done
  localparam int unsigned RelayWords = 16;  // one-round windows of the restart case
  localparam int unsigned RelayLegs = 4;
  localparam int unsigned RelayIter = 3;
  localparam int unsigned SmallWords = 2;  // windows whose record fetch sets the leg gap

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic                         tbl_valid;
  tbl_wr_t                      tbl;
  ctx_cfg_t  [      NumCtx-1:0] cfg;
  tmpl_dir_t [MaxTemplates-1:0] tmpl_dir;
  logic      [      AlphaW-1:0] alpha;
  logic      [       BetaW-1:0] beta;
  logic                         load_valid;
  logic                         load_ready;
  job_t                         load_job;
  logic                         load_buf;
  logic                         loaded;
  logic                         load_hold;
  logic                         load_cancel;
  logic                         ring_rd_valid;
  logic                         ring_rd_ready;
  logic      [        CtxW-1:0] ring_rd_ctx;
  logic      [   RingAddrW-1:0] ring_rd_addr;
  logic                         ring_data_valid;
  logic      [            63:0] ring_data;
  logic                         start_valid;
  logic                         start_ready;
  job_t                         start_job;
  logic                         start_half;
  logic                         start_buf;
  logic      [             1:0] start_sol;
  logic                         done_valid;
  dec_sum_t                     done_sum;
  logic                         pg_rd_en;
  logic                         pg_rd_half;
  logic      [       WordW-1:0] pg_rd_word;
  llr_t      [    NumBanks-1:0] pg_prior;
  logic                         sol_wr_en;
  logic                         sol_wr_spare;
  logic                         sol_swap_valid;
  logic      [             1:0] sol_swap_buf;
  logic      [             1:0] sol_wr_buf;
  logic      [       WordW-1:0] sol_wr_word;
  logic      [    NumBanks-1:0] sol_wr_bits;
  events_t                      events;
  logic                         osd_enable;
  logic                         relay_enable;
  logic      [        LegW-1:0] relay_legs;
  logic      [        LegW-1:0] relay_solutions;

  lbv_bp_engine #(
      .NumCtx    (NumCtx),
      .SlotWords (SlotWords),
      .CsWords   (CsWords),
      .NumRecords(NumRecords),
      .HasRelay  (1'b1)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_all_tbl_valid      (tbl_valid),
      .regs_all_tbl            (tbl),
      .regs_eng_cfg            (cfg),
      .regs_eng_tmpl           (tmpl_dir),
      .regs_eng_alpha          (alpha),
      .regs_eng_beta           (beta),
      .regs_eng_relay_enable   (relay_enable),
      .regs_eng_relay_legs     (relay_legs),
      .regs_eng_relay_solutions(relay_solutions),
      .regs_eng_osd_enable     (osd_enable),
      .regs_eng_osd_grow       (1'b0),
      .sch_eng_load_valid      (load_valid),
      .sch_eng_load_ready      (load_ready),
      .sch_eng_load_job        (load_job),
      .sch_eng_load_buf        (load_buf),
      .sch_eng_load_hold       (load_hold),
      .sch_eng_load_cancel     (load_cancel),
      .eng_sch_loaded          (loaded),
      .eng_ing_rd_valid        (ring_rd_valid),
      .eng_ing_rd_ready        (ring_rd_ready),
      .eng_ing_rd_ctx          (ring_rd_ctx),
      .eng_ing_rd_addr         (ring_rd_addr),
      .ing_eng_rd_valid        (ring_data_valid),
      .ing_eng_rd_data         (ring_data),
      .sch_eng_start_valid     (start_valid),
      .sch_eng_start_ready     (start_ready),
      .sch_eng_start_job       (start_job),
      .sch_eng_start_half      (start_half),
      .sch_eng_start_buf       (start_buf),
      .sch_eng_start_sol       (start_sol),
      .eng_sch_done_valid      (done_valid),
      .eng_sch_done_sum        (done_sum),
      .eng_pg_rd_en            (pg_rd_en),
      .eng_pg_rd_half          (pg_rd_half),
      .eng_pg_rd_word          (pg_rd_word),
      .pg_eng_rd_prior         (pg_prior),
      .eng_sol_wr_en           (sol_wr_en),
      .eng_sol_wr_spare        (sol_wr_spare),
      .eng_sol_wr_buf          (sol_wr_buf),
      .eng_sol_wr_word         (sol_wr_word),
      .eng_sol_wr_bits         (sol_wr_bits),
      .eng_sol_swap_valid      (sol_swap_valid),
      .eng_sol_swap_buf        (sol_swap_buf),
      .eng_regs_events         (events)
  );

  // GRAPH DESCRIPTION
  // Each row is a list of edges in lane order. An edge names a bank, a round
  // back-offset and a word, and the record of its group that carries it.
  typedef struct {
    int cnp;
    int half;
    bit pair;
    bit long_row;    // spans both records of its group
    int slot;
    int det;
    int edges;
    int bank[32];
    int offset[32];
    int word[32];
    int rec[32];
  } row_t;

  typedef struct {
    int records;
    int first_row;
    int rows;
  } group_t;

  row_t       rows_of      [ Templates] [$];
  group_t     groups_of    [ Templates] [$];
  int         words_of     [ Templates];
  int         cs_words_of  [ Templates];
  int         rec_base_of  [ Templates];
  int         rec_count_of [ Templates];
  int         record_count;
  graph_rec_t records      [NumRecords];

  function automatic int random_in(input int low, input int high);
    return low + $urandom_range(high - low, 0);
  endfunction

  // Builds the rows of one template group by group. Banks are never reused
  // inside a group, so the rows of a group have disjoint supports.
  // A records count of 0 draws one or two records per group.
  task automatic build_template(input int t, input int groups, input bit offsets,
                                input int records = 0);
    int slots[NumCnp];
    int det;
    for (int k = 0; k < NumCnp; k++) slots[k] = 0;
    det = 0;
    for (int g = 0; g < groups; g++) begin
      group_t grp;
      bit used[NumBanks];
      int free_banks;
      bit busy[2][NumCnp];
      for (int b = 0; b < NumBanks; b++) used[b] = 1'b0;
      free_banks = NumBanks;
      if (records != 0) grp.records = records;
      else grp.records = ($urandom_range(9, 0) < 4) ? 2 : 1;
      grp.first_row = rows_of[t].size();
      for (int r = 0; r < 2; r++) for (int k = 0; k < NumCnp; k++) busy[r][k] = 1'b0;
      for (int r = 0; r < grp.records; r++) begin
        for (int k = 0; k < NumCnp; k++) begin
          int shape;
          int halves;
          if (busy[r][k]) continue;
          shape = $urandom_range(9, 0);
          if (shape < 2) continue;
          halves = (shape >= 7) ? 2 : 1;
          for (int h = 0; h < halves; h++) begin
            row_t row;
            int   want;
            row.cnp = k;
            row.half = h;
            row.pair = (halves == 2);
            row.long_row = (halves == 1) && (r == 0) && (grp.records == 2) && (shape == 6);
            row.slot = slots[k];
            row.det = det;
            if (row.pair) want = random_in(1, SegLanes);
            else if (row.long_row) want = random_in(CnpLanes + 1, MaxRowDeg);
            else if (shape == 2) want = 1;
            else want = random_in(2, CnpLanes);
            if (want > free_banks) want = free_banks;
            if (want == 0) break;
            row.edges = want;
            for (int e = 0; e < want; e++) begin
              int b;
              do b = $urandom_range(NumBanks - 1, 0); while (used[b]);
              used[b] = 1'b1;
              free_banks--;
              row.bank[e] = b;
              row.rec[e]  = row.long_row ? ((e < CnpLanes) ? 0 : 1) : r;
              if (offsets && $urandom_range(2, 0) == 0) begin
                row.offset[e] = 1;
                row.word[e]   = 0;  // the earlier block may be the one-word template
              end else begin
                row.offset[e] = 0;
                row.word[e]   = $urandom_range(words_of[t] - 1, 0);
              end
            end
            if (row.long_row && row.edges <= CnpLanes) row.long_row = 1'b0;
            if (row.long_row) busy[1][k] = 1'b1;
            rows_of[t].push_back(row);
            det++;
          end
          slots[k]++;
        end
      end
      grp.rows = rows_of[t].size() - grp.first_row;
      if (grp.rows == 0) begin
        // a group needs at least one row, so give it a single edge
        row_t row;
        row.cnp = 0;
        row.half = 0;
        row.pair = 1'b0;
        row.long_row = 1'b0;
        row.slot = slots[0]++;
        row.det = det++;
        row.edges = 1;
        row.bank[0] = 5;
        row.rec[0] = 0;
        row.offset[0] = 0;
        row.word[0] = 0;
        rows_of[t].push_back(row);
        grp.rows = 1;
      end
      groups_of[t].push_back(grp);
    end
    cs_words_of[t] = 0;
    for (int k = 0; k < NumCnp; k++) if (slots[k] > cs_words_of[t]) cs_words_of[t] = slots[k];
  endtask

  // ROUTER
  // Looping algorithm per recursion depth, from the topology rules of the
  // graph record format.
  typedef int unsigned perm_t[NumBanks];

  function automatic logic [BenesBits-1:0] route(input perm_t dest);
    logic [BenesBits-1:0] ctl;
    int level[NumBanks];
    int next_level[NumBanks];
    int side[NumBanks];
    int source[NumBanks];
    int n;
    int half;
    int node;
    int partner;
    ctl = '0;
    for (int i = 0; i < NumBanks; i++) level[i] = dest[i];
    for (int depth = 0; depth < BankW; depth++) begin
      n = NumBanks >> depth;
      half = n / 2;
      for (int u = 0; u < (1 << depth); u++) begin
        if (n == 2) begin
          ctl[(BankW-1)*BenesSwitches+u] = (level[u*2] == 1);
          continue;
        end
        for (int i = 0; i < n; i++) begin
          side[i] = -1;
          source[level[u*n+i]] = i;
        end
        for (int start = 0; start < n; start += 2) begin
          node = start;
          while (side[node] == -1) begin
            side[node] = 0;
            partner = source[level[u*n+node]^1];
            side[partner] = 1;
            node = partner ^ 1;
          end
        end
        for (int i = 0; i < half; i++) begin
          ctl[depth*BenesSwitches+u*half+i] = (side[2*i] == 1);
          ctl[(BenesStages-1-depth)*BenesSwitches+u*half+i] = (side[source[2*i]] == 1);
        end
        for (int i = 0; i < n; i++) begin
          if (side[i] == 0) next_level[u*n+i/2] = level[u*n+i] / 2;
          else next_level[u*n+half+i/2] = level[u*n+i] / 2;
        end
      end
      if (n > 2) level = next_level;
    end
    return ctl;
  endfunction

  // RECORDS
  task automatic build_records(input int t);
    rec_base_of[t] = record_count;
    foreach (groups_of[t][g]) begin
      group_t grp;
      grp = groups_of[t][g];
      for (int r = 0; r < grp.records; r++) begin
        graph_rec_t rec;
        perm_t dest;
        bit lane_used[NumLanes];
        bit bank_routed[NumBanks];
        int next_lane;
        rec = '0;
        for (int l = 0; l < NumLanes; l++) lane_used[l] = 1'b0;
        for (int b = 0; b < NumBanks; b++) bank_routed[b] = 1'b0;
        for (int i = grp.first_row; i < grp.first_row + grp.rows; i++) begin
          row_t row;
          int   lane_in_record;
          row = rows_of[t][i];
          lane_in_record = 0;
          for (int e = 0; e < row.edges; e++) begin
            int lane;
            if (row.rec[e] != r) continue;
            lane = row.cnp * CnpLanes + (row.pair ? row.half * SegLanes : 0) + lane_in_record;
            lane_in_record++;
            rec.bank[row.bank[e]].valid = 1'b1;
            rec.bank[row.bank[e]].offset = OffsetW'(row.offset[e]);
            rec.bank[row.bank[e]].word = WordW'(row.word[e]);
            dest[row.bank[e]] = lane;
            bank_routed[row.bank[e]] = 1'b1;
            lane_used[lane] = 1'b1;
          end
          if (lane_in_record > 0 || (row.long_row && r == 1)) begin
            rec.cnp[row.cnp].pair = row.pair;
            rec.cnp[row.cnp].seg[row.half].valid = 1'b1;
            rec.cnp[row.cnp].seg[row.half].first = !row.long_row || r == 0;
            rec.cnp[row.cnp].seg[row.half].last = !row.long_row || r == 1;
            rec.cnp[row.cnp].seg[row.half].slot = CsSlotW'(row.slot);
            rec.cnp[row.cnp].seg[row.half].det = DetW'(row.det);
          end
        end
        next_lane = 0;
        for (int b = 0; b < NumBanks; b++) begin
          if (bank_routed[b]) continue;
          while (lane_used[next_lane]) next_lane++;
          dest[b] = next_lane;
          lane_used[next_lane] = 1'b1;
        end
        rec.benes = route(dest);
        rec.group_last = (r == grp.records - 1);
        records[record_count] = rec;
        record_count++;
      end
    end
    rec_count_of[t] = record_count - rec_base_of[t];
  endtask

  function automatic void set_directory(input int t);
    tmpl_dir[t].rec_base = RecW'(rec_base_of[t]);
    tmpl_dir[t].rec_count = RecW'(rec_count_of[t]);
    tmpl_dir[t].words = WordW'(words_of[t]);
    tmpl_dir[t].rows = RowW'(rows_of[t].size());
    tmpl_dir[t].cs_words = CsSlotW'(cs_words_of[t]);
  endfunction

  // TABLE BUS
  // The words of a table go four to a write, back to back, as a DMA load writes them.
  int pend_lanes = 0;

  task automatic table_send();
    tbl_valid = 1'b1;
    @(posedge clk);
    #1;
    tbl_valid  = 1'b0;
    tbl        = '0;
    pend_lanes = 0;
  endtask

  task automatic table_write(input tbl_id_e id, input int entry, input int word,
                             input logic [31:0] data, input bit last, input bit bad = 1'b0);
    if (pend_lanes != 0 && tbl.table_id != id) table_send();
    tbl.table_id = id;
    tbl.valid[pend_lanes] = 1'b1;
    tbl.lane[pend_lanes] = '{
        entry: 16'(entry),
        word: 7'(word),
        last: last,
        data: data,
        parity: (^data) ^ bad
    };
    pend_lanes++;
    if (pend_lanes == TblLanes) table_send();
  endtask

  task automatic table_flush();
    if (pend_lanes != 0) table_send();
  endtask

  // A bad word keeps its data and only carries a wrong parity bit.
  task automatic write_record(input int i, input int bad_word);
    logic [GraphRecWords*32-1:0] bits;
    bits = (GraphRecWords * 32)'(records[i]);
    for (int w = 0; w < GraphRecWords; w++) begin
      table_write(TblGraph, i, w, bits[32*w+:32], w == GraphRecWords - 1, w == bad_word);
    end
  endtask

  task automatic write_leg(input int bad_word, input int entry = 0, input int limit = 9);
    for (int k = 0; k < LegWords; k++) begin
      logic [31:0] data;
      data = '0;
      if (k < LegWords - 1) begin
        for (int i = 0; i < 4; i++) data[8*i+:GammaW] = GammaW'(gamma_of[4*k+i]);
      end else begin
        data = 32'(limit);
      end
      table_write(TblLeg, entry, k, data, k == LegWords - 1, k == bad_word);
    end
    table_flush();
  endtask

  task automatic load_tables();
    tbl = '0;
    for (int i = 0; i < record_count; i++) write_record(i, -1);
    write_leg(-1);
  endtask

  // POOL BACKDOOR
  // Rewrites a stored record in the record pool's array, with good parity or
  // with a wrong parity bit on one word. The pool keeps each word beside its
  // parity bit.
  localparam int unsigned PoolWordW = 33;

  task automatic poke_record(input int i, input graph_rec_t rec, input int bad_word);
    logic [GraphRecWords*32-1:0] bits;
    bits = (GraphRecWords * 32)'(rec);
    for (int w = 0; w < GraphRecWords; w++) begin
      u_dut.u_graph_store.u_pool.u_records.g_flops.mem[i][PoolWordW*w+:PoolWordW] = {
        (^bits[32*w+:32]) ^ (w == bad_word), bits[32*w+:32]
      };
    end
  endtask

  // WINDOW LAYOUT
  // Windows of win_rounds rounds in win_phases phases. Round 0 takes template
  // 0 and every other round template 1, unless a case sets round_template.
  int win_rounds = Rounds;
  int win_phases = Phases;
  int round_template[Rounds] = '{0, 1, 1};

  function automatic int template_of(input int j, input int rounds);
    return round_template[j];
  endfunction

  // The template of a window's round 0, of its odd rounds and of its later even rounds
  function automatic logic [NumPositions*TmplW-1:0] position_map(input int first, input int odd,
                                                                 input int even);
    logic [NumPositions*TmplW-1:0] map;
    map = '0;
    for (int p = 0; p < NumPositions; p++) begin
      int start_kind;
      int t;
      start_kind = (p % 9) / 3;
      if (start_kind != 0) t = first;
      else if (p >= 9) t = odd;
      else t = even;
      map[p*TmplW+:TmplW] = TmplW'(t);
    end
    return map;
  endfunction

  // MODEL
  int gamma_of[NumBanks];
  int MaxIter = 6;
  int report_limit = 4;

  typedef struct {
    int n1;
    int n2;
    int idx;
    bit sign[32];
    bit syn;
  } cs_t;

  typedef struct {
    bit aborted;
    bit layout_error;
    int words;
    int legs;
    int weight;
    int alpha;
    int beta;
    int prior[SlotWords][NumBanks];
    bit det[Rounds][Dets];
    // expected results
    bit converged;
    int iterations;
    bit decision[SlotWords][NumBanks];
    int final_post[SlotWords][NumBanks];
    bit final_tag[SlotWords][NumBanks];
    bit parity_error;
    bit graph_error;  // met by a post-processor pass
    bit osd_ran;
    bit osd;
    bit osd_overflow;
    bit osd_failed;
    int osd_flips;
  } window_t;

  function automatic int sat(input int value, input int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int floor_div(input int value, input int divisor);
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  function automatic int norm(input int m, input int a, input int b);
    int v;
    v = floor_div(a * m, 16) - b;
    if (v < 0) v = 0;
    if (v > 127) v = 127;
    return v;
  endfunction

  function automatic int block_base(input int j);
    int base;
    base = 0;
    for (int i = 0; i < j; i++) base += words_of[template_of(i, win_rounds)];
    return base;
  endfunction

  // Runs one leg over the window in issue order, one group at a time.
  task automatic model_decode(ref window_t win);
    int post[SlotWords][NumBanks];
    int memory[SlotWords][NumBanks];
    bit tag[SlotWords][NumBanks];
    cs_t state[Rounds][$];
    int total_rows;
    int count;
    bit converged;
    int iterations;
    for (int w = 0; w < SlotWords; w++) begin
      for (int b = 0; b < NumBanks; b++) begin
        post[w][b] = win.prior[w][b];
        memory[w][b] = 0;
        tag[w][b] = 1'b0;
      end
    end
    total_rows = 0;
    for (int j = 0; j < win_rounds; j++) begin
      total_rows += rows_of[template_of(j, win_rounds)].size();
      for (int i = 0; i < rows_of[template_of(j, win_rounds)].size(); i++) begin
        cs_t blank;
        blank = '{default: 0};
        state[j].push_back(blank);
      end
    end
    count = 0;
    converged = 1'b0;
    iterations = 0;
    for (int it = 0; it < MaxIter && !converged; it++) begin
      int next_group[Rounds];
      for (int j = 0; j < win_rounds; j++) next_group[j] = 0;
      iterations++;
      for (int p = 0; p < win_phases && !converged; p++) begin
        bit any;
        do begin
          any = 1'b0;
          for (int j = p; j < win_rounds && !converged; j += win_phases) begin
            int t;
            group_t grp;
            int order[$];
            t = template_of(j, win_rounds);
            if (next_group[j] >= groups_of[t].size()) continue;
            any = 1'b1;
            grp = groups_of[t][next_group[j]];
            next_group[j]++;
            // credit order: record, then processor, then half; a long row at its second record
            for (int r = 0; r < grp.records; r++) begin
              for (int k = 0; k < NumCnp; k++) begin
                for (int h = 0; h < 2; h++) begin
                  for (int i = grp.first_row; i < grp.first_row + grp.rows; i++) begin
                    row_t row;
                    int   end_record;
                    row = rows_of[t][i];
                    end_record = row.long_row ? 1 : row.rec[0];
                    if (row.cnp == k && row.half == h && end_record == r) order.push_back(i);
                  end
                end
              end
            end
            if (debug)
              $display("model group %0d of round %0d (iteration %0d)", next_group[j] - 1, j, it);
            foreach (order[o]) begin
              row_t row;
              cs_t old;
              cs_t fresh;
              int slot_word[32];
              int slot_bank[32];
              int p_stored[32];
              int q_wide[32];
              int mag[32];
              bit sgn[32];
              int min1;
              int min2;
              int idx;
              int n1;
              int n2;
              bit s_old;
              bit s_new;
              bit syn;
              bit parity;
              bit flip;
              row   = rows_of[t][order[o]];
              old   = state[j][order[o]];
              syn   = (it == 0) ? win.det[j][row.det] : old.syn;
              s_old = 1'b0;
              for (int e = 0; e < row.edges; e++) s_old ^= old.sign[e];
              parity = syn;
              for (int e = 0; e < row.edges; e++) begin
                int pw;
                int r_old;
                slot_word[e] = block_base(j - row.offset[e]) + row.word[e];
                slot_bank[e] = row.bank[e];
                pw = post[slot_word[e]][slot_bank[e]];
                p_stored[e] = pw;
                parity ^= (pw < 0);
                if (it > 0 && tag[slot_word[e]][slot_bank[e]] != it[0]) begin
                  int g;
                  g = floor_div(gamma_of[slot_bank[e]] * pw, 32);
                  pw = sat(pw - memory[slot_word[e]][slot_bank[e]] + g, 511);
                  memory[slot_word[e]][slot_bank[e]] = g;
                end
                if (it == 0) r_old = 0;
                else begin
                  r_old = (e == old.idx) ? old.n2 : old.n1;
                  if (syn ^ s_old ^ old.sign[e]) r_old = -r_old;
                end
                q_wide[e] = sat(pw - r_old, 511);
                sgn[e] = (sat(q_wide[e], 127) < 0);
                mag[e] = sgn[e] ? -sat(q_wide[e], 127) : sat(q_wide[e], 127);
              end
              min1 = 1000;
              idx  = 0;
              for (int e = 0; e < row.edges; e++) begin
                if (mag[e] < min1) begin
                  min1 = mag[e];
                  idx  = e;
                end
              end
              min2 = 127;
              for (int e = 0; e < row.edges; e++) if (e != idx && mag[e] < min2) min2 = mag[e];
              n1 = norm(min1, win.alpha, win.beta);
              n2 = norm(min2, win.alpha, win.beta);
              s_new = syn;
              for (int e = 0; e < row.edges; e++) s_new ^= sgn[e];
              flip = 1'b0;
              for (int e = 0; e < row.edges; e++) begin
                int r_new;
                int p_new;
                r_new = (e == idx) ? n2 : n1;
                if (s_new ^ sgn[e]) r_new = -r_new;
                p_new = sat(q_wide[e] + r_new, 511);
                if ((p_new < 0) != (p_stored[e] < 0)) flip = 1'b1;
                post[slot_word[e]][slot_bank[e]] = p_new;
                tag[slot_word[e]][slot_bank[e]]  = it[0];
              end
              fresh.n1  = n1;
              fresh.n2  = n2;
              fresh.idx = idx;
              fresh.syn = syn;
              for (int e = 0; e < 32; e++) fresh.sign[e] = (e < row.edges) ? sgn[e] : 1'b0;
              state[j][order[o]] = fresh;
              if (!parity && !flip) begin
                if (count < total_rows) count++;
              end else begin
                count = 0;
              end
            end
            if (count == total_rows) converged = 1'b1;
          end
        end while (any && !converged);
      end
    end
    win.converged  = converged;
    win.iterations = iterations;
    for (int w = 0; w < SlotWords; w++) begin
      for (int b = 0; b < NumBanks; b++) begin
        win.decision[w][b]   = (post[w][b] < 0);
        win.final_post[w][b] = post[w][b];
        win.final_tag[w][b]  = tag[w][b];
      end
    end
  endtask

  // POST-PROCESSOR MODEL
  // OSD-0 without growth, on the decisions and posteriors that the last leg
  // left. The pivot columns of a consistent system do not depend on the order
  // of its rows, so the system is formed in window row order.
  function automatic bit row_residual(input window_t win, input int j, input row_t row);
    bit residual;
    residual = win.det[j][row.det];
    for (int e = 0; e < row.edges; e++) begin
      residual ^= win.decision[block_base(j - row.offset[e]) + row.word[e]][row.bank[e]];
    end
    return residual;
  endfunction

  task automatic model_osd(ref window_t win);
    bit                 marked     [SlotWords][NumBanks];
    int                 index      [SlotWords][NumBanks];
    int                 reliability[OsdCols];
    int                 column_word[OsdCols];
    int                 column_bank[OsdCols];
    int                 columns;
    int                 residual_rows;
    logic [OsdCols-1:0] system_cols[$];
    bit                 system_residual[$];
    bit                 is_pivot[$];
    int                 pivot_row[OsdCols];
    int                 order[$];
    bit                 consistent;

    win.osd_ran = 1'b1;
    for (int w = 0; w < SlotWords; w++) for (int b = 0; b < NumBanks; b++) marked[w][b] = 1'b0;

    // mark pass
    residual_rows = 0;
    for (int j = 0; j < win_rounds; j++) begin
      int t;
      t = template_of(j, win_rounds);
      foreach (rows_of[t][i]) begin
        row_t row;
        row = rows_of[t][i];
        if (!row_residual(win, j, row)) continue;
        residual_rows++;
        for (int e = 0; e < row.edges; e++) begin
          marked[block_base(j - row.offset[e]) + row.word[e]][row.bank[e]] = 1'b1;
        end
      end
    end
    if (residual_rows == 0) begin
      win.osd = 1'b1;
      win.converged = 1'b1;
      return;
    end

    // index walk
    columns = 0;
    for (int w = 0; w < win.words; w++) begin
      for (int b = 0; b < NumBanks; b++) begin
        int magnitude;
        if (!marked[w][b]) continue;
        if (columns == OsdCols) begin
          win.osd_overflow = 1'b1;
          return;
        end
        index[w][b] = columns;
        magnitude = (win.final_post[w][b] < 0) ? -win.final_post[w][b] : win.final_post[w][b];
        reliability[columns] = (magnitude > 255) ? 255 : magnitude;
        column_word[columns] = w;
        column_bank[columns] = b;
        columns++;
      end
    end

    // gather
    for (int j = 0; j < win_rounds; j++) begin
      int t;
      t = template_of(j, win_rounds);
      foreach (rows_of[t][i]) begin
        row_t               row;
        logic [OsdCols-1:0] cols;
        row  = rows_of[t][i];
        cols = '0;
        for (int e = 0; e < row.edges; e++) begin
          int w;
          w = block_base(j - row.offset[e]) + row.word[e];
          if (marked[w][row.bank[e]]) cols[index[w][row.bank[e]]] = 1'b1;
        end
        if (cols == '0) continue;
        if (system_cols.size() == OsdRows) begin
          win.osd_overflow = 1'b1;
          return;
        end
        system_cols.push_back(cols);
        system_residual.push_back(row_residual(win, j, row));
        is_pivot.push_back(1'b0);
      end
    end

    // solve, columns by ascending reliability, ties by index
    for (int c = 0; c < columns; c++) begin
      int at;
      at = order.size();
      while (at > 0 && reliability[order[at-1]] > reliability[c]) at--;
      order.insert(at, c);
      pivot_row[c] = -1;
    end
    foreach (order[k]) begin
      int c;
      int pivot;
      c = order[k];
      pivot = -1;
      foreach (system_cols[r]) begin
        if (!is_pivot[r] && system_cols[r][c]) begin
          pivot = r;
          break;
        end
      end
      if (pivot < 0) continue;
      is_pivot[pivot] = 1'b1;
      pivot_row[c] = pivot;
      foreach (system_cols[r]) begin
        if (r != pivot && system_cols[r][c]) begin
          system_cols[r] ^= system_cols[pivot];
          system_residual[r] ^= system_residual[pivot];
        end
      end
    end
    consistent = 1'b1;
    foreach (system_cols[r]) if (!is_pivot[r] && system_residual[r]) consistent = 1'b0;
    if (!consistent) begin
      win.osd_failed = 1'b1;
      return;
    end

    // flips
    for (int c = 0; c < columns; c++) begin
      if (pivot_row[c] >= 0 && system_residual[pivot_row[c]]) begin
        win.decision[column_word[c]][column_bank[c]] ^= 1'b1;
        win.osd_flips++;
      end
    end
    win.osd = 1'b1;
    win.converged = 1'b1;
  endtask

  // RING AND PRIOR RESPONDERS
  logic    [63:0] ring         [NumCtx]                                                [RingBeats];
  window_t        windows      [     $];
  int             prior_half_of[     2];  // window index whose priors sit in each half

  // read data one cycle after the request, as from the ring RAM
  always @(posedge clk) begin
    ring_data_valid <= ring_rd_valid && ring_rd_ready;
    if (ring_rd_valid && ring_rd_ready) ring_data <= ring[ring_rd_ctx][ring_rd_addr];
    ring_rd_ready <= ($urandom_range(3, 0) != 0);
  end

  always @(posedge clk) begin
    if (pg_rd_en) begin
      for (int b = 0; b < NumBanks; b++) begin
        pg_prior[b] <= LlrW'(windows[prior_half_of[pg_rd_half]].prior[pg_rd_word][b]);
      end
    end
  end

  // SOLUTION STORE
  // A swap exchanges the spare's words with the named buffer's.
  logic [NumBanks-1:0] sol_mem[4][SlotWords];
  logic [NumBanks-1:0] sol_spare[SlotWords];
  int sol_writes[4];

  always @(posedge clk) begin
    if (sol_wr_en && sol_wr_spare) begin
      sol_spare[sol_wr_word] <= sol_wr_bits;
    end else if (sol_wr_en) begin
      sol_mem[sol_wr_buf][sol_wr_word] <= sol_wr_bits;
      sol_writes[sol_wr_buf] <= sol_writes[sol_wr_buf] + 1;
    end
    if (sol_swap_valid) begin
      for (int w = 0; w < SlotWords; w++) begin
        sol_mem[sol_swap_buf][w] <= sol_spare[w];
        sol_spare[w] <= sol_mem[sol_swap_buf][w];
      end
    end
  end

  // SCHEDULER
  int errors;
  int done_count;
  int started;
  int window_events;
  int idle_carry_events = 0;
  int iteration_events;
  int graph_events;
  int expected_iterations;
  int expected_windows;
  int expected_graph;
  int converged_windows;
  bit parity_phase = 1'b0;
  int bad_record;
  int graph_reports = 0;
  int leg_reports = 0;
  int graph_reads_bad = 0;
  int osd_window_events = 0;
  int osd_solved_events = 0;
  int osd_overflow_events = 0;
  int osd_failed_events = 0;

  function automatic job_t make_job(input int n, input bit aborted, input bit big);
    job_t job;
    job = '0;
    job.ctx = big ? 3'd1 : 3'd0;
    job.win_seq = 16'(n);
    job.rounds = RoundCntW'(big ? BigRounds : win_rounds);
    job.commit = RoundCntW'(1);
    job.ring_base = RingAddrW'((n * 13) % RingBeats);
    job.bpr = BprW'(Bpr);
    job.flags.aborted = aborted;
    return job;
  endfunction

  task automatic prepare_window(input int n, input job_t job, input int kind);
    window_t win;
    int error_slots[$];
    win.aborted = job.flags.aborted;
    win.layout_error = (job.rounds == BigRounds);
    win.parity_error = 1'b0;
    win.graph_error = 1'b0;
    win.osd_ran = 1'b0;
    win.osd = 1'b0;
    win.osd_overflow = 1'b0;
    win.osd_failed = 1'b0;
    win.osd_flips = 0;
    win.words = win.layout_error ? SlotWords : block_base(win_rounds);
    win.legs = 1;
    win.weight = 0;
    win.alpha = (n % 3 == 0) ? 16 : random_in(8, 31);
    win.beta = (n % 3 == 0) ? 0 : random_in(0, 3);
    // kind 0: random syndrome; kind 1: all zero; kind 2: syndrome of a sparse error;
    // kind 3: the same error without weak priors on its columns
    for (int w = 0; w < SlotWords; w++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (kind == 0) win.prior[w][b] = random_in(-127, 127);
        else win.prior[w][b] = random_in(20, 90);
      end
    end
    for (int j = 0; j < Rounds; j++) for (int d = 0; d < Dets; d++) win.det[j][d] = 1'b0;
    if (kind == 0) begin
      for (int j = 0; j < Rounds; j++) for (int d = 0; d < Dets; d++) win.det[j][d] = 1'($urandom);
    end else if (kind >= 2) begin
      // flip two columns named by rows of round 1 and recompute the syndrome
      for (int e = 0; e < 2; e++) begin
        row_t row;
        row = rows_of[1][$urandom_range(rows_of[1].size()-1, 0)];
        error_slots.push_back(block_base(1 - row.offset[0]) + row.word[0]);
        error_slots.push_back(row.bank[0]);
      end
      for (int j = 0; j < win_rounds; j++) begin
        int t;
        t = template_of(j, win_rounds);
        foreach (rows_of[t][i]) begin
          for (int e = 0; e < rows_of[t][i].edges; e++) begin
            for (int x = 0; x < error_slots.size(); x += 2) begin
              if (block_base(
                      j - rows_of[t][i].offset[e]
                  ) + rows_of[t][i].word[e] == error_slots[x] &&
                      rows_of[t][i].bank[e] == error_slots[x+1]) begin
                win.det[j][rows_of[t][i].det] ^= 1'b1;
              end
            end
          end
        end
      end
      if (kind == 2) begin
        for (int x = 0; x < error_slots.size(); x += 2) begin
          win.prior[error_slots[x]][error_slots[x+1]] = random_in(2, 10);
        end
      end
    end
    win.converged  = 1'b0;
    win.iterations = 0;
    for (int w = 0; w < SlotWords; w++)
      for (int b = 0; b < NumBanks; b++) win.decision[w][b] = 1'b0;
    if (!win.aborted && !win.layout_error) begin
      model_decode(win);
      if (osd_enable && !win.converged) model_osd(win);
    end
    windows.push_back(win);
  endtask

  // The ring is filled just before the load, because later windows reuse its beats.
  task automatic detector_load(input job_t job, input int buffer, input int n);
    window_t win;
    win = windows[n];
    for (int j = 0; j < job.rounds; j++) begin
      for (int q = 0; q < Bpr; q++) begin
        logic [63:0] beat;
        beat = '0;
        for (int i = 0; i < 64; i++) begin
          if (j < Rounds && q * 64 + i < Dets) beat[i] = win.det[j][q*64+i];
        end
        ring[job.ctx][(job.ring_base+j*Bpr+q)%RingBeats] = beat;
      end
    end
    load_valid = 1'b1;
    load_job   = job;
    load_buf   = 1'(buffer);
    do @(posedge clk); while (!load_ready);
    #1;
    load_valid = 1'b0;
    while (!loaded) begin
      @(posedge clk);
      #1;
    end
  endtask

  // A load whose rounds wait for their carry: the start is offered as soon as
  // the load is taken, and the head is released, or the load cancelled, after
  // hold_cycles.
  task automatic held_load_and_start(input job_t job, input int n, input int hold_cycles,
                                     input bit cancel);
    bit taken;
    taken = 1'b0;
    fork
      begin
        load_hold = 1'b1;
        detector_load(job, n % 2, n);
        taken = 1'b1;
        load_cancel = 1'b0;
      end
      begin
        while (!(load_valid && load_ready)) @(posedge clk);
        #1;
        fork
          offer_start(job, n);
          begin
            repeat (hold_cycles) @(posedge clk);
            #1;
            if (cancel) load_cancel = 1'b1;
            load_hold = 1'b0;
          end
        join
      end
    join
    if (!taken) $fatal(1, "FAIL tb_engine: held load never ended");
  endtask

  task automatic offer_start(input job_t job, input int n);
    start_valid = 1'b1;
    start_job = job;
    start_half = 1'(n % 2);
    start_buf = 1'(n % 2);
    start_sol = 2'(n % 4);
    alpha = AlphaW'(windows[n].alpha);
    beta = BetaW'(windows[n].beta);
    prior_half_of[n%2] = n;
    do @(posedge clk); while (!start_ready);
    #1;
    start_valid = 1'b0;
    alpha = '1;
    beta = '1;
    started++;
  endtask

  // POSTERIORS AT THE END OF EACH LEG
  // Every bank word of the window is compared with the model as the export
  // sweep reads it, so a write-back that should have been dropped is seen even
  // when it leaves the sign alone. The sweep's first read may meet the leg's
  // last bank write, so the words are taken from the read port, not the array.
  int post_errors = 0;
  int post_checks = 0;

  for (genvar b = 0; b < NumBanks; b++) begin : g_probe
    always @(posedge clk) begin
      if (rst_n && u_dut.u_vnu.u_sweep.valid_s1 && u_dut.u_vnu.u_sweep.export_s1 &&
          !u_dut.u_vnu.u_sweep.zero_s1 && u_dut.u_ctl.current.decode &&
          !windows[done_count].osd_ran) begin
        int w;
        post_word_t stored;
        w = int'(u_dut.u_vnu.u_sweep.word_s1);
        stored = u_dut.u_vnu.pm_vnu_rd_data[b];
        post_checks++;
        if (int'($signed(
                stored.post
            )) != windows[done_count].final_post[w][b] ||
                stored.tag != windows[done_count].final_tag[w][b]) begin
          post_errors++;
          if (post_errors < report_limit)
            $error(
                "window %0d leg %0d bank %0d word %0d: P %0d tag %b expected %0d tag %b",
                done_count,
                u_dut.u_ctl.relay_ctl_leg,
                b,
                w,
                int'($signed(
                    stored.post
                )),
                stored.tag,
                windows[done_count].final_post[w][b],
                windows[done_count].final_tag[w][b]
            );
        end
      end
    end
  end

  // LEG GAP
  // Cycles from a leg's last issue to the first issue of the leg that its
  // restart sweep starts, and bank reads of a word whose restart write is
  // still in the sweep's data stage.
  int leg_gap_max = 0;
  int early_reads = 0;
  int gap_idle = 0;
  bit gap_armed = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.gs_eng_issue_valid) begin
        if (gap_armed && gap_idle + 1 > leg_gap_max) leg_gap_max = gap_idle + 1;
        gap_idle  = 0;
        gap_armed = 1'b0;
      end else begin
        gap_idle++;
      end
      if (u_dut.eng_vnu_sweep.start) begin
        gap_armed = u_dut.eng_vnu_sweep.leg_end && u_dut.eng_vnu_sweep.restart && !gap_armed;
      end
      if (u_dut.gs_eng_issue_valid && u_dut.u_vnu.u_sweep.write_s1) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (u_dut.gs_eng_issue.bank[b].valid &&
              u_dut.gs_eng_issue.bank[b].word == u_dut.u_vnu.u_sweep.word_s1) begin
            early_reads++;
            break;
          end
        end
      end
    end
  end

  // COVERAGE OF THE RUN
  int killed_records = 0;
  int idle_starts = 0;
  int late_iterations = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.pipe_eng_valid_t15 && u_dut.conv_eng_kill) killed_records++;
      if (start_valid && start_ready && u_dut.u_ctl.state == 3'd0) idle_starts++;
      if (u_dut.gs_eng_leg_done && u_dut.gs_eng_iterations != windows[done_count].iterations)
        late_iterations++;
    end
  end

  // DECODE COUNT PROBES
  // Port events of the latest window, for the count the rule gives.
  int decode_total = 0;
  int accept_cycle = 0;
  int done_cycle = 0;
  int last_prior_cycle = 0;
  int loaded_cycle = 0;
  int probe_cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      probe_cycle++;
      if (events.decode_cycle) decode_total++;
      if (start_valid && start_ready) accept_cycle = probe_cycle;
      if (done_valid) done_cycle = probe_cycle;
      if (pg_rd_en) last_prior_cycle = probe_cycle;
      if (loaded) loaded_cycle = probe_cycle;
    end
  end

  // DONE CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      if (events.window) window_events++;
      if (events.idle_carry) idle_carry_events++;
      if (events.iteration) iteration_events++;
      if (events.graph_error) graph_events++;
      if (events.osd_window) osd_window_events++;
      if (events.osd_solved) osd_solved_events++;
      if (events.osd_overflow) osd_overflow_events++;
      if (events.osd_failed) osd_failed_events++;
      if (events.parity_error) begin
        if (!parity_phase) begin
          errors++;
          $error("unexpected parity event");
        end else if (events.parity_table == TblGraph && events.parity_entry == 16'(bad_record)) begin
          graph_reports++;
        end else if (events.parity_table == TblLeg && events.parity_entry == 16'd0) begin
          leg_reports++;
        end else begin
          errors++;
          $error("parity event for table %0d entry %0d", events.parity_table, events.parity_entry);
        end
      end
      if (parity_phase && u_dut.gs_eng_parity_event) graph_reads_bad++;
    end
    if (done_valid) begin
      window_t win;
      dec_sum_t expect_sum;
      int n;
      n = done_count;
      win = windows[n];
      expect_sum = '0;
      expect_sum.converged = win.converged;
      expect_sum.osd = win.osd;
      expect_sum.osd_overflow = win.osd_overflow;
      expect_sum.osd_failed = win.osd_failed;
      expect_sum.graph_error = win.layout_error || win.graph_error;
      expect_sum.iterations = IterW'(win.iterations);
      expect_sum.legs = (win.aborted || win.layout_error) ? LegW'(0) : LegW'(win.legs);
      expect_sum.parity_error = win.parity_error;
      expect_sum.weight = WeightW'(win.weight);
      if (done_sum !== expect_sum) begin
        errors++;
        $error("window %0d: summary %p expected %p", n, done_sum, expect_sum);
      end
      if (!win.aborted) begin
        for (int w = 0; w < win.words; w++) begin
          logic [NumBanks-1:0] expect_bits;
          for (int b = 0; b < NumBanks; b++)
          expect_bits[b] = !win.layout_error && win.decision[w][b];
          if (sol_mem[n%4][w] !== expect_bits) begin
            errors++;
            if (errors < report_limit)
              $error(
                  "window %0d word %0d: decisions %h expected %h",
                  n,
                  w,
                  sol_mem[n%4][w],
                  expect_bits
              );
          end
        end
      end
      $display("window %0d done: converged %0d iterations %0d graph error %0d", n,
               done_sum.converged, done_sum.iterations, done_sum.graph_error);
      if (win.osd_ran)
        $display("window %0d post-processor: solved %0d overflow %0d failed %0d, %0d flips", n,
                 done_sum.osd, done_sum.osd_overflow, done_sum.osd_failed, win.osd_flips);
      done_count++;
    end
  end

  job_t jobs[$];

  task automatic run_window(input int n);
    detector_load(jobs[n], n % 2, n);
    offer_start(jobs[n], n);
    while (done_count <= n) begin
      @(posedge clk);
    end
    #1;
  endtask

  // RELAY CASES
  // Windows of the given layout, run with the relay on. Each leg's limit is
  // the context's. A window that leg 0 leaves unconverged runs every leg. With
  // more solutions wanted than legs a converged window runs them all too, and
  // commits leg 0's solution with its weight.
  task automatic relay_case(input int count, input int rounds, input int templates[Rounds],
                            input int phases, input int limit, input int solutions,
                            input int min_restarted);
    int restarted;
    win_rounds = rounds;
    win_phases = phases;
    round_template = templates;
    MaxIter = limit;
    for (int e = 0; e <= RelayLegs; e++) write_leg(-1, e, limit);
    cfg[0].rounds = RoundCntW'(rounds);
    cfg[0].phases = 2'(phases);
    cfg[0].max_iter = IterW'(limit);
    cfg[0].pos_map = position_map(templates[0], templates[1], templates[2]);
    restarted = 0;
    for (int k = 0; k < count; k++) begin
      int n;
      n = jobs.size();
      jobs.push_back(make_job(n, 1'b0, 1'b0));
      prepare_window(n, jobs[n], 0);
      if (!windows[n].converged || solutions > RelayLegs) begin
        windows[n].legs = RelayLegs + 1;
        windows[n].iterations = windows[n].iterations * (RelayLegs + 1);
        restarted++;
      end
      if (windows[n].converged && solutions > RelayLegs) begin
        for (int w = 0; w < windows[n].words; w++) begin
          for (int b = 0; b < NumBanks; b++) begin
            if (windows[n].decision[w][b]) windows[n].weight += windows[n].prior[w][b];
          end
        end
      end
      run_window(n);
    end
    $display("relay: %0d of %0d windows of %0d words ran %0d legs", restarted, count,
             block_base(rounds), RelayLegs + 1);
    if (restarted < min_restarted) begin
      errors++;
      $error("relay: too few windows restarted");
    end
  endtask

  // SEQUENCE
  initial begin
    int kinds[$];
    bit aborted_of[$];
    bit big_of[$];
    int delay_of[$];
    int seed;
    seed = 32'h0e09_1e55;
    void'($value$plusargs("graph_seed=%d", seed));
    void'($urandom(seed));
    void'($value$plusargs("max_iter=%d", MaxIter));
    errors = 0;
    done_count = 0;
    started = 0;
    window_events = 0;
    iteration_events = 0;
    graph_events = 0;
    record_count = 0;
    tbl_valid = 1'b0;
    tbl = '0;
    load_valid = 1'b0;
    load_hold = 1'b0;
    load_cancel = 1'b0;
    load_job = '0;
    load_buf = 1'b0;
    start_valid = 1'b0;
    start_job = '0;
    start_half = 1'b0;
    start_buf = 1'b0;
    start_sol = '0;
    alpha = '0;
    beta = '0;
    osd_enable = 1'b0;
    relay_enable = 1'b0;
    relay_legs = '0;
    relay_solutions = LegW'(1);
    for (int i = 0; i < 4; i++) sol_writes[i] = 0;

    // graph: one-word first round, two-word later rounds with back-offsets
    words_of[0] = 1;
    words_of[1] = 2;
    build_template(0, 4, 1'b0);
    build_template(1, 5, 1'b1);
    build_records(0);
    build_records(1);
    for (int b = 0; b < NumBanks; b++) begin
      case (b % 4)
        0: gamma_of[b] = 0;
        1: gamma_of[b] = random_in(-8, 8);
        2: gamma_of[b] = random_in(-32, 31);
        default: gamma_of[b] = 8;
      endcase
    end
    $display("graph: %0d + %0d rows, %0d records", rows_of[0].size(), rows_of[1].size(),
             record_count);

    cfg = '0;
    for (int c = 0; c < NumCtx; c++) begin
      cfg[c].enable = 1'b1;
      cfg[c].rounds = RoundCntW'((c == 1) ? BigRounds : Rounds);
      cfg[c].commit = RoundCntW'(1);
      cfg[c].dets = 10'(Dets);
      cfg[c].phases = 2'(Phases);
      cfg[c].max_iter = IterW'(MaxIter);
      cfg[c].pos_map = position_map(0, 1, 1);
    end
    tmpl_dir = '0;
    for (int t = 0; t < 2; t++) begin
      set_directory(t);
    end

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    load_tables();

    // windows: kind, aborted, too big, cycles before the start is offered
    kinds = '{0, 1, 2, 0, 0, 2, 0, 1, 2, 0, 2, 1, 2, 2, 0, 1, 2, 2};
    aborted_of = '{0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0};
    big_of = '{0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    delay_of = '{0, 0, 0, 0, 0, 300, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    foreach (kinds[n]) begin
      jobs.push_back(make_job(n, aborted_of[n], big_of[n]));
      prepare_window(n, jobs[n], kinds[n]);
    end

    detector_load(jobs[0], 0, 0);
    foreach (jobs[n]) begin
      repeat (delay_of[n]) @(posedge clk);
      #1;
      offer_start(jobs[n], n);
      if (n + 1 < jobs.size()) detector_load(jobs[n+1], (n + 1) % 2, n + 1);
    end
    while (done_count < jobs.size()) begin
      @(posedge clk);
    end
    repeat (5) @(posedge clk);

    // EARLY STARTS
    // Each start is taken before its detectors, which wait while the head is
    // held. The last load is cancelled, so its window ends undecoded.
    #1;
    idle_carry_events = 0;
    for (int k = 0; k < 4; k++) begin
      int n;
      n = jobs.size();
      jobs.push_back(make_job(n, 1'b0, 1'b0));
      prepare_window(n, jobs[n], k % 3);
      if (k == 3) begin
        windows[n].aborted = 1'b1;
        windows[n].converged = 1'b0;
        windows[n].iterations = 0;
      end
      held_load_and_start(jobs[n], n, 20 + 10 * k, k == 3);
      while (done_count <= n) begin
        @(posedge clk);
      end
      #1;
    end
    $display("early starts: %0d engine idle cycles waiting for carries", idle_carry_events);
    if (idle_carry_events < 20 * 4) begin
      errors++;
      $error("early starts: the wait for held detectors was not counted");
    end
    repeat (5) @(posedge clk);

    // DECODE COUNT
    // A window started from idle counts every cycle between its start and its
    // done, less its wait for the detectors. The wait runs from the end of its
    // load sweep to the cycle its load is reported. The first window's head is
    // held well past its sweep, and the second one's detectors are in before
    // its start.
    #1;
    for (int k = 0; k < 2; k++) begin
      int n;
      int decode_before;
      int wait_cycles;
      int expected_count;
      n = jobs.size();
      jobs.push_back(make_job(n, 1'b0, 1'b0));
      prepare_window(n, jobs[n], 2);
      decode_before = decode_total;
      if (k == 0) begin
        held_load_and_start(jobs[n], n, DecodeHold, 1'b0);
      end else begin
        detector_load(jobs[n], n % 2, n);
        offer_start(jobs[n], n);
      end
      while (done_count <= n) begin
        @(posedge clk);
      end
      repeat (2) @(posedge clk);
      #1;
      wait_cycles = loaded_cycle - last_prior_cycle - SweepDoneLag - 1;
      if (wait_cycles < 0) wait_cycles = 0;
      expected_count = done_cycle - accept_cycle - 1 - wait_cycles;
      $display("decode count: window %0d waited %0d cycles, counted %0d, expected %0d", n,
               wait_cycles, decode_total - decode_before, expected_count);
      if (decode_total - decode_before != expected_count) begin
        errors++;
        $error("decode count: window %0d counted %0d cycles, expected %0d", n,
               decode_total - decode_before, expected_count);
      end
      if ((k == 0) != (wait_cycles > 0)) begin
        errors++;
        $error("decode count: window %0d waited %0d cycles for its detectors", n, wait_cycles);
      end
    end
    repeat (5) @(posedge clk);

    // PARITY REPORTS
    // A bad record of round 0 is read in every iteration, and a bad gamma word of
    // leg 0 in every window. Each table is reported once in each window.
    #1;
    parity_phase = 1'b1;
    bad_record   = rec_base_of[template_of(0, Rounds)];
    write_record(bad_record, 2);
    write_leg(5);
    for (int i = 0; i < 2; i++) begin
      int n;
      n = jobs.size();
      jobs.push_back(make_job(n, 1'b0, 1'b0));
      prepare_window(n, jobs[n], 0);
      windows[n].parity_error = 1'b1;
    end
    for (int n = jobs.size() - 2; n < jobs.size(); n++) begin
      run_window(n);
    end
    repeat (5) @(posedge clk);
    $display("parity: %0d reads of the bad record, %0d graph and %0d leg reports", graph_reads_bad,
             graph_reports, leg_reports);
    if (graph_reports != 2 || leg_reports != 2 || graph_reads_bad <= 2) begin
      errors++;
      $error("parity: expected one graph and one leg report in each of two windows");
    end

    // LEG TABLE PARITY ALONE
    // The graph records are good again. A bad gamma word flags its window through
    // the leg table alone. A bad limit word is not read by leg 0, so the next
    // window is clean and must not keep the flag of the one before.
    #1;
    graph_reports = 0;
    leg_reports   = 0;
    write_record(bad_record, -1);
    table_flush();
    for (int i = 0; i < 2; i++) begin
      int n;
      n = jobs.size();
      jobs.push_back(make_job(n, 1'b0, 1'b0));
      prepare_window(n, jobs[n], 0);
      windows[n].parity_error = (i == 0);
      if (i == 0) write_leg(LegWords - 2);
      else write_leg(LegWords - 1);
      run_window(n);
      if (graph_reports != 0 || leg_reports != 1) begin
        errors++;
        $error("leg parity: %0d graph and %0d leg reports after window %0d, expected 0 and 1",
               graph_reports, leg_reports, n);
      end
    end
    repeat (5) @(posedge clk);

    // POST-PROCESSOR
    // Legs of one iteration leave the windows of a sparse error unconverged,
    // so each of them runs the post-processor. Without weak priors on the
    // error, rows stay unsatisfied and the solve flips columns, and a random
    // syndrome marks more columns than it indexes. Two windows have a record rewritten in the
    // pool after their last leg: a round-0 record that names a block before
    // the window, which stops the mark pass, and a record of the later rounds
    // with a bad parity bit, which only the passes read.
    #1;
    write_leg(-1);
    osd_enable = 1'b1;
    MaxIter = 1;
    cfg[0].max_iter = IterW'(1);
    begin
      int         osd_kinds [$];
      int         osd_faults[$];  // 0 none, 1 graph error, 2 parity error
      int         fault_record;
      graph_rec_t fault_rec;
      osd_kinds  = '{2, 3, 0, 3, 2, 3, 3};
      osd_faults = '{0, 0, 0, 0, 1, 2, 0};

      fault_record = -1;
      for (int i = rec_base_of[0]; i < rec_base_of[0] + rec_count_of[0] && fault_record < 0; i++) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (records[i].bank[b].valid) begin
            fault_record = i;
            fault_rec = records[i];
            fault_rec.bank[b].offset = OffsetW'(1);
            break;
          end
        end
      end

      foreach (osd_kinds[k]) begin
        int n;
        int fault;
        fault = osd_faults[k];
        n = jobs.size();
        jobs.push_back(make_job(n, 1'b0, 1'b0));
        prepare_window(n, jobs[n], osd_kinds[k]);
        if (!windows[n].osd_ran) begin
          errors++;
          $error("post-processor: window %0d converged in its leg", n);
        end
        if (fault == 1) begin
          // the pass stops at the record, whatever the solve would give
          window_t win;
          win = windows[n];
          model_decode(win);
          win.osd_ran      = 1'b1;
          win.osd          = 1'b0;
          win.osd_overflow = 1'b0;
          win.osd_failed   = 1'b1;
          win.osd_flips    = 0;
          win.graph_error  = 1'b1;
          windows[n]       = win;
        end else if (fault == 2) begin
          fault_record = rec_base_of[1];
          fault_rec = records[fault_record];
          bad_record = fault_record;
          windows[n].parity_error = 1'b1;
        end
        graph_reports = 0;
        leg_reports = 0;
        detector_load(jobs[n], n % 2, n);
        fork
          offer_start(jobs[n], n);
          if (fault != 0) begin
            while (!u_dut.ctl_osd_busy && done_count <= n) @(posedge clk);
            #1;
            if (done_count > n) begin
              errors++;
              $error("post-processor: window %0d ended before its passes", n);
            end else begin
              poke_record(fault_record, fault_rec, (fault == 2) ? 2 : -1);
            end
          end
        join
        while (done_count <= n) begin
          @(posedge clk);
        end
        #1;
        if (fault != 0) poke_record(fault_record, records[fault_record], -1);
        if (graph_reports != int'(fault == 2) || leg_reports != 0) begin
          errors++;
          $error("post-processor: %0d graph and %0d leg reports in window %0d, expected %0d and 0",
                 graph_reports, leg_reports, n, int'(fault == 2));
        end
      end
    end
    osd_enable = 1'b0;
    repeat (5) @(posedge clk);

    // RELAY RESTARTS
    // Every leg has gamma 0 and the context's iteration limit, so a restarted
    // leg decodes exactly as leg 0 and the single-leg model gives the result.
    // The first windows are of one round on a template of RelayWords words, so
    // that the restart sweep and not the record fetch sets each leg's first
    // issue, and the template's first record names the window's last word.
    // Leg 0 mostly fails there, and a window that fails runs every leg and
    // commits the last leg's decisions.
    #1;
    begin
      bit placed;
      words_of[2] = RelayWords;
      build_template(2, 6, 1'b0);
      placed = 1'b0;
      for (int i = 0; i < groups_of[2][0].rows && !placed; i++) begin
        for (int e = 0; e < rows_of[2][i].edges && !placed; e++) begin
          if (rows_of[2][i].rec[e] == 0) begin
            rows_of[2][i].word[e] = RelayWords - 1;
            placed = 1'b1;
          end
        end
      end
      if (!placed) $fatal(1, "FAIL tb_engine: no edge in the first record of template 2");
      words_of[3] = SmallWords;
      build_template(3, 1, 1'b0, 1);
      words_of[4] = 1;
      build_template(4, 0, 1'b0);
      for (int t = 2; t < Templates; t++) begin
        build_records(t);
        set_directory(t);
      end
      for (int i = rec_base_of[2]; i < record_count; i++) write_record(i, -1);
      table_flush();
      for (int b = 0; b < NumBanks; b++) gamma_of[b] = 0;
      relay_enable = 1'b1;
      relay_legs = LegW'(RelayLegs);
      leg_gap_max = 0;
      relay_case(6, 1, '{2, 1, 1}, Phases, RelayIter, 1, 3);
      $display("relay, %0d words: largest leg gap %0d cycles, %0d reads before a restart write",
               RelayWords, leg_gap_max, early_reads);
      if (leg_gap_max != RelayWords + LatPipe) begin
        errors++;
        $error("relay: leg gap %0d cycles over %0d words", leg_gap_max, RelayWords);
      end
      if (early_reads == 0) begin
        errors++;
        $error("relay: no restarted leg read a word before its sweep wrote it");
      end

      // The record fetch sets the gap: one record per iteration in three
      // phases, in round 0 with a limit of three and in round 2 after two
      // empty rounds with a limit of four. Five solutions are wanted, so every
      // leg runs and a converged leg 0 is weighed and kept.
      leg_gap_max = 0;
      relay_solutions = LegW'(5);
      relay_case(3, 1, '{3, 1, 1}, 3, 3, 5, 0);
      relay_case(3, 3, '{4, 4, 3}, 3, 4, 5, 0);
      $display("relay, up to %0d words: largest leg gap %0d cycles", 2 + SmallWords,
               leg_gap_max);
      relay_enable = 1'b0;
      relay_solutions = LegW'(1);
      win_rounds = Rounds;
      win_phases = Phases;
      round_template = '{0, 1, 1};
      cfg[0].rounds = RoundCntW'(Rounds);
      cfg[0].phases = 2'(Phases);
      cfg[0].pos_map = position_map(0, 1, 1);
    end
    repeat (5) @(posedge clk);

    expected_windows = 0;
    expected_iterations = 0;
    expected_graph = 0;
    converged_windows = 0;
    foreach (windows[n]) begin
      if (!windows[n].aborted && !windows[n].layout_error) expected_windows++;
      expected_iterations += windows[n].iterations;
      if (windows[n].layout_error || windows[n].graph_error) expected_graph++;
      if (windows[n].converged) converged_windows++;
    end
    begin
      int expected_osd[4];
      int expected_flips;
      expected_osd = '{0, 0, 0, 0};
      expected_flips = 0;
      foreach (windows[n]) begin
        expected_osd[0] += int'(windows[n].osd_ran);
        expected_osd[1] += int'(windows[n].osd);
        expected_osd[2] += int'(windows[n].osd_overflow);
        expected_osd[3] += int'(windows[n].osd_failed);
        expected_flips += windows[n].osd_flips;
      end
      $display("post-processor: %0d windows, %0d solved, %0d overflowed, %0d failed",
               osd_window_events, osd_solved_events, osd_overflow_events, osd_failed_events);
      if (osd_window_events != expected_osd[0] || osd_solved_events != expected_osd[1] ||
          osd_overflow_events != expected_osd[2] || osd_failed_events != expected_osd[3]) begin
        errors++;
        $error("post-processor events: %0d %0d %0d %0d, expected %0d %0d %0d %0d",
               osd_window_events, osd_solved_events, osd_overflow_events, osd_failed_events,
               expected_osd[0], expected_osd[1], expected_osd[2], expected_osd[3]);
      end
      if (expected_osd[1] == 0 || expected_osd[2] == 0 || expected_flips == 0) begin
        errors++;
        $error("the post-processor windows miss a solve with flips or an overflow");
      end
    end
    if (window_events != expected_windows || iteration_events != expected_iterations ||
        graph_events != expected_graph) begin
      errors++;
      $error("events: windows %0d iterations %0d graph errors %0d, expected %0d %0d %0d",
             window_events, iteration_events, graph_events, expected_windows, expected_iterations,
             expected_graph);
    end
    if (converged_windows < 2 || converged_windows == expected_windows) begin
      errors++;
      $error("%0d of %0d windows converged: the run does not cover both outcomes",
             converged_windows, expected_windows);
    end
    $display(
        "killed records %0d, starts while idle %0d, legs whose issue ran past the kept iterations %0d",
        killed_records, idle_starts, late_iterations);
    $display("posterior words compared %0d, mismatches %0d", post_checks, post_errors);
    if (post_errors != 0 || post_checks == 0) begin
      errors++;
      $error("posteriors at the end of a leg differ from the model");
    end
    if (killed_records == 0 || idle_starts < 2) begin
      errors++;
      $error("the run missed the kill or the idle start");
    end
    if (errors != 0) $fatal(1, "FAIL tb_engine: %0d errors", errors);
    $display("PASS tb_engine (%0d windows, %0d converged)", jobs.size(), converged_windows);
    $finish;
  end

  // ISSUE TRACE (+debug)
  bit debug = 0;
  initial debug = $test$plusargs("debug");

  always @(posedge clk) begin
    if (debug && u_dut.gs_eng_issue_valid) begin
      int id;
      id = -1;
      for (int i = 0; i < record_count; i++)
      if (records[i].benes == u_dut.gs_eng_issue.benes) id = i;
      $display("%0t issue record %0d first %b parity %b", $time, id,
               u_dut.gs_eng_issue.flags.first_iter, u_dut.gs_eng_issue.flags.iter_parity);
    end
  end

  // WATCHDOG
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "FAIL tb_engine: watchdog after %0d windows", done_count);
  end

endmodule
