// Posterior banks and VNU against a slot-level model of the memory term, the lanes and the sweep.
module tb_vnu;
  import lbv_pkg::*;

  localparam int unsigned SlotWords = 24;
  localparam int unsigned Lat = LatPipe;
  localparam int unsigned Watchdog = 40000;
  localparam int unsigned EntryWords = 33;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  logic                                  tbl_valid;
  tbl_wr_t                               tbl;
  logic                                  leg_start;
  logic        [    LegW-1:0]            leg;
  logic                                  leg_bank;
  logic        [   IterW-1:0]            max_iter;
  logic        [   IterW-1:0]            raw_max_iter;
  logic                                  sweep_leg_end;
  logic                                  sweep_restart;
  logic                                  weight_valid;
  logic                                  raw_weight_valid;
  logic                                  sol_wr_spare;
  logic                                  raw_sol_wr_spare;
  logic                                  parity_event;
  logic        [        15:0]            parity_entry;
  logic                                  rd_valid;
  bank_addr_t  [NumBanks-1:0]            rd_bank;
  logic                                  first_iter;
  logic                                  iter_parity;
  lane_rd_t    [NumBanks-1:0]            rdn_bank;
  logic                                  cnp_valid;
  post_t       [NumLanes-1:0]            cnp_q;
  llr_t        [NumLanes-1:0]            cnp_r;
  logic        [NumLanes-1:0]            cnp_lane_valid;
  logic        [NumLanes-1:0]            cnp_sign;
  lane_wr_t    [NumLanes-1:0]            wnb_lane;
  logic        [NumLanes-1:0]            conv_flip;
  logic                                  wr_valid;
  logic                                  wr_kill;
  logic                                  wr_tag;
  bank_addr_t  [NumBanks-1:0]            wr_bank;
  post_t       [NumBanks-1:0]            wr_post;
  logic                                  sweep_start;
  logic        [     WordW:0]            export_words;
  logic                                  export_zero;
  logic        [         1:0]            export_sol;
  logic        [     WordW:0]            load_words;
  logic                                  load_half;
  logic                                  sweep_done;
  logic signed [ WeightW-1:0]            weight;
  logic                                  pg_rd_en;
  logic                                  pg_rd_half;
  logic        [   WordW-1:0]            pg_rd_word;
  llr_t        [NumBanks-1:0]            pg_prior;
  logic                                  sol_wr_en;
  logic        [         1:0]            sol_wr_buf;
  logic        [   WordW-1:0]            sol_wr_word;
  logic        [NumBanks-1:0]            sol_wr_bits;
  logic        [NumBanks-1:0]            pm_rd_en;
  logic        [NumBanks-1:0][WordW-1:0] pm_rd_word;
  post_word_t  [NumBanks-1:0]            pm_rd_data;
  logic        [NumBanks-1:0]            pm_wr_en;
  logic        [NumBanks-1:0][WordW-1:0] pm_wr_word;
  post_word_t  [NumBanks-1:0]            pm_wr_data;
  osd_pass_e                             rd_pass;
  osd_pass_e                             lane_pass;
  logic        [NumLanes-1:0]            row_flag;
  osd_pass_e                             wr_pass;
  logic        [NumBanks-1:0]            wr_keep;
  logic                                  mark_parity;
  logic                                  clear_start;
  logic                                  clear_done;
  logic                                  walk_start;
  logic                                  walk_gen;
  logic        [   OsdColW:0]            col_count;
  logic                                  col_valid;
  osd_col_t                              col;
  logic                                  walk_done;
  logic                                  walk_overflow;
  logic                                  flip_start;
  logic                                  flip_valid;
  osd_col_t                              flip;

  // SWEEP AND STEP GROUPS
  sweep_cmd_t       sweep_cmd;
  sweep_status_t    sweep_status;
  osd_step_t        osd_step;
  osd_step_status_t osd_status;

  assign sweep_cmd = '{
          start: sweep_start,
          leg_end: sweep_leg_end,
          restart: sweep_restart,
          export_words: export_words,
          export_zero: export_zero,
          export_sol: export_sol,
          load_words: load_words,
          load_half: load_half
      };
  assign osd_step = '{
          mark_parity: mark_parity,
          clear_start: clear_start,
          walk_start: walk_start,
          walk_gen: walk_gen,
          flip_start: flip_start
      };
  assign sweep_done = sweep_status.done;
  assign weight_valid = sweep_status.weight_valid;
  assign weight = sweep_status.weight;
  assign clear_done = osd_status.clear_done;
  assign walk_done = osd_status.walk_done;
  assign walk_overflow = osd_status.walk_overflow;

  lbv_post_mem #(
      .SlotWords(SlotWords)
  ) u_post_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .vnu_pm_rd_en  (pm_rd_en),
      .vnu_pm_rd_word(pm_rd_word),
      .pm_vnu_rd_data(pm_rd_data),
      .vnu_pm_wr_en  (pm_wr_en),
      .vnu_pm_wr_word(pm_wr_word),
      .vnu_pm_wr_data(pm_wr_data)
  );

  lbv_vnu #(
      .SlotWords(SlotWords),
      .HasRelay (1'b1)
  ) u_vnu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_all_tbl_valid   (tbl_valid),
      .regs_all_tbl         (tbl),
      .eng_vnu_leg_load     (leg_start),
      .eng_vnu_leg          (leg),
      .eng_vnu_leg_bank     (leg_bank),
      .vnu_eng_max_iter     (max_iter),
      .vnu_eng_parity_event (parity_event),
      .vnu_eng_parity_entry (parity_entry),
      .eng_vnu_rd_valid     (rd_valid),
      .eng_vnu_rd_bank      (rd_bank),
      .eng_vnu_first_iter   (first_iter),
      .eng_vnu_iter_parity  (iter_parity),
      .vnu_rdn_bank         (rdn_bank),
      .cnp_vnu_valid        (cnp_valid),
      .cnp_vnu_q            (cnp_q),
      .cnp_vnu_r            (cnp_r),
      .cnp_vnu_lane_valid   (cnp_lane_valid),
      .cnp_vnu_sign         (cnp_sign),
      .vnu_wnb_lane         (wnb_lane),
      .vnu_conv_flip        (conv_flip),
      .eng_vnu_wr_valid     (wr_valid),
      .eng_vnu_wr_kill      (wr_kill),
      .eng_vnu_wr_tag       (wr_tag),
      .eng_vnu_wr_bank      (wr_bank),
      .eng_vnu_wr_post      (wr_post),
      .eng_vnu_sweep        (sweep_cmd),
      .vnu_eng_sweep        (sweep_status),
      .vnu_pg_rd_en         (pg_rd_en),
      .vnu_pg_rd_half       (pg_rd_half),
      .vnu_pg_rd_word       (pg_rd_word),
      .pg_vnu_rd_prior      (pg_prior),
      .vnu_sol_wr_en        (sol_wr_en),
      .vnu_sol_wr_spare     (sol_wr_spare),
      .vnu_sol_wr_buf       (sol_wr_buf),
      .vnu_sol_wr_word      (sol_wr_word),
      .vnu_sol_wr_bits      (sol_wr_bits),
      .vnu_pm_rd_en         (pm_rd_en),
      .vnu_pm_rd_word       (pm_rd_word),
      .pm_vnu_rd_data       (pm_rd_data),
      .vnu_pm_wr_en         (pm_wr_en),
      .vnu_pm_wr_word       (pm_wr_word),
      .vnu_pm_wr_data       (pm_wr_data),
      .eng_vnu_pass         (rd_pass),
      .cnp_vnu_row_flag     (row_flag),
      .pipe_vnu_pass_t14    (lane_pass),
      .pipe_vnu_wr_pass     (wr_pass),
      .pipe_vnu_wr_keep     (wr_keep),
      .eng_vnu_osd          (osd_step),
      .vnu_eng_osd          (osd_status),
      .osd_vnu_col_count    (col_count),
      .vnu_osd_col_valid    (col_valid),
      .vnu_osd_col          (col),
      .osd_vnu_flip_valid   (flip_valid),
      .osd_vnu_flip         (flip)
  );

  // A build without the relay has no memory term and runs on the same stimulus.
  lane_rd_t    [NumBanks-1:0]            raw_rdn_bank;
  lane_wr_t    [NumLanes-1:0]            raw_wnb_lane;
  logic        [NumLanes-1:0]            raw_conv_flip;
  logic                                  raw_sweep_done;
  logic signed [ WeightW-1:0]            raw_weight;
  logic                                  raw_pg_rd_en;
  logic                                  raw_pg_rd_half;
  logic        [   WordW-1:0]            raw_pg_rd_word;
  logic                                  raw_sol_wr_en;
  logic        [         1:0]            raw_sol_wr_buf;
  logic        [   WordW-1:0]            raw_sol_wr_word;
  logic        [NumBanks-1:0]            raw_sol_wr_bits;
  logic        [NumBanks-1:0]            raw_pm_rd_en;
  logic        [NumBanks-1:0][WordW-1:0] raw_pm_rd_word;
  post_word_t  [NumBanks-1:0]            raw_pm_rd_data;
  logic        [NumBanks-1:0]            raw_pm_wr_en;
  logic        [NumBanks-1:0][WordW-1:0] raw_pm_wr_word;
  post_word_t  [NumBanks-1:0]            raw_pm_wr_data;
  logic                                  raw_parity_event;
  logic                                  raw_clear_done;
  logic                                  raw_col_valid;
  osd_col_t                              raw_col;
  logic                                  raw_walk_done;
  logic                                  raw_walk_overflow;
  logic        [        15:0]            raw_parity_entry;
  sweep_status_t                         raw_sweep_status;
  osd_step_status_t                      raw_osd_status;

  assign raw_sweep_done = raw_sweep_status.done;
  assign raw_weight_valid = raw_sweep_status.weight_valid;
  assign raw_weight = raw_sweep_status.weight;
  assign raw_clear_done = raw_osd_status.clear_done;
  assign raw_walk_done = raw_osd_status.walk_done;
  assign raw_walk_overflow = raw_osd_status.walk_overflow;

  lbv_post_mem #(
      .SlotWords(SlotWords)
  ) u_raw_post_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .vnu_pm_rd_en  (raw_pm_rd_en),
      .vnu_pm_rd_word(raw_pm_rd_word),
      .pm_vnu_rd_data(raw_pm_rd_data),
      .vnu_pm_wr_en  (raw_pm_wr_en),
      .vnu_pm_wr_word(raw_pm_wr_word),
      .vnu_pm_wr_data(raw_pm_wr_data)
  );

  lbv_vnu #(
      .SlotWords(SlotWords),
      .HasRelay (1'b0)
  ) u_raw_vnu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_all_tbl_valid   (tbl_valid),
      .regs_all_tbl         (tbl),
      .eng_vnu_leg_load     (leg_start),
      .eng_vnu_leg          (leg),
      .eng_vnu_leg_bank     (leg_bank),
      .vnu_eng_max_iter     (raw_max_iter),
      .vnu_eng_parity_event (raw_parity_event),
      .vnu_eng_parity_entry (raw_parity_entry),
      .eng_vnu_rd_valid     (rd_valid),
      .eng_vnu_rd_bank      (rd_bank),
      .eng_vnu_first_iter   (first_iter),
      .eng_vnu_iter_parity  (iter_parity),
      .vnu_rdn_bank         (raw_rdn_bank),
      .cnp_vnu_valid        (cnp_valid),
      .cnp_vnu_q            (cnp_q),
      .cnp_vnu_r            (cnp_r),
      .cnp_vnu_lane_valid   (cnp_lane_valid),
      .cnp_vnu_sign         (cnp_sign),
      .vnu_wnb_lane         (raw_wnb_lane),
      .vnu_conv_flip        (raw_conv_flip),
      .eng_vnu_wr_valid     (wr_valid),
      .eng_vnu_wr_kill      (wr_kill),
      .eng_vnu_wr_tag       (wr_tag),
      .eng_vnu_wr_bank      (wr_bank),
      .eng_vnu_wr_post      (wr_post),
      .eng_vnu_sweep        (sweep_cmd),
      .vnu_eng_sweep        (raw_sweep_status),
      .vnu_pg_rd_en         (raw_pg_rd_en),
      .vnu_pg_rd_half       (raw_pg_rd_half),
      .vnu_pg_rd_word       (raw_pg_rd_word),
      .pg_vnu_rd_prior      (pg_prior),
      .vnu_sol_wr_en        (raw_sol_wr_en),
      .vnu_sol_wr_spare     (raw_sol_wr_spare),
      .vnu_sol_wr_buf       (raw_sol_wr_buf),
      .vnu_sol_wr_word      (raw_sol_wr_word),
      .vnu_sol_wr_bits      (raw_sol_wr_bits),
      .vnu_pm_rd_en         (raw_pm_rd_en),
      .vnu_pm_rd_word       (raw_pm_rd_word),
      .pm_vnu_rd_data       (raw_pm_rd_data),
      .vnu_pm_wr_en         (raw_pm_wr_en),
      .vnu_pm_wr_word       (raw_pm_wr_word),
      .vnu_pm_wr_data       (raw_pm_wr_data),
      .eng_vnu_pass         (rd_pass),
      .cnp_vnu_row_flag     (row_flag),
      .pipe_vnu_pass_t14    (lane_pass),
      .pipe_vnu_wr_pass     (wr_pass),
      .pipe_vnu_wr_keep     (wr_keep),
      .eng_vnu_osd          (osd_step),
      .vnu_eng_osd          (raw_osd_status),
      .osd_vnu_col_count    (col_count),
      .vnu_osd_col_valid    (raw_col_valid),
      .vnu_osd_col          (raw_col),
      .osd_vnu_flip_valid   (flip_valid),
      .osd_vnu_flip         (flip)
  );

  // MODEL STATE
  int model_post  [NumBanks] [SlotWords];
  int model_memory[NumBanks] [SlotWords];
  bit model_tag   [NumBanks] [SlotWords];
  bit model_known [NumBanks] [SlotWords];
  int busy_until  [NumBanks] [SlotWords];
  int gamma_table [ MaxLegs] [ NumBanks];
  bit gamma_bad   [ MaxLegs];
  int bank1_gamma [ MaxLegs] [ NumBanks];  // bank 1 of the leg table
  int limit_table [       2] [  MaxLegs];
  int prior_table [       2] [SlotWords]                             [NumBanks];
  int run_gamma   [NumBanks];
  int run_leg;

  typedef struct {
    bit valid;
    bit bank_valid[NumBanks];
    int word[NumBanks];
    int expect_post[NumBanks];
    int expect_raw[NumBanks];
    bit expect_sign[NumBanks];
    int new_post[NumBanks];
    bit kill;
    bit tag;
  } record_t;

  record_t issued[int];  // by issue cycle
  int cycle;
  int errors;
  int active_words;
  int checked_reads;
  int checked_lanes;
  int checked_exports;
  int forwarded_reads;
  int applied_terms;
  int parity_events;
  int leg_end_sweeps;
  int restart_high;  // restart values clamped at +511
  int restart_low;  // and at -511
  int checked_weights;
  bit in_leg_end;
  bit weight_due;
  int weight_expected;
  bit raw_stale;  // the build without relay loaded priors where the restart wrote
  int directed_word = -1;
  int directed_post[NumBanks];
  int early_reads;  // reads of a word in the cycle before its restart write

  // lane expectations for the next cycle
  bit lane_pending;
  bit lane_valid_exp[NumLanes];
  int lane_post_exp[NumLanes];
  bit lane_flip_exp[NumLanes];

  // sweep expectations
  typedef struct {
    int word;
    int buffer;
    bit spare;
    logic [NumBanks-1:0] bits;
  } export_t;
  export_t export_queue   [$];
  int      sweeps_started;
  int      sweeps_done;
  bit      prior_request;
  int      prior_half_q;
  int      prior_word_q;

  // ARITHMETIC OF THE SPECIFICATION
  function automatic int sat(input int value, input int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int floor_div32(input int value);
    if (value >= 0) return value / 32;
    return -((-value + 31) / 32);
  endfunction

  function automatic int signed_bits(input int value, input int width);
    int result;
    result = value & ((1 << width) - 1);
    if (result >= (1 << (width - 1))) result -= (1 << width);
    return result;
  endfunction

  // TABLE BUS
  task automatic table_word(input int entry, input int word, input logic [31:0] data,
                            input bit corrupt = 1'b0, input bit bank = 1'b0);
    tbl = '0;
    tbl_valid = 1'b1;
    tbl.table_id = TblLeg;
    tbl.bank = bank;
    tbl.valid = 4'b0001;
    tbl.lane[0].entry = 16'(entry);
    tbl.lane[0].word = 7'(word);
    tbl.lane[0].last = (word == EntryWords - 1);
    tbl.lane[0].data = data;
    tbl.lane[0].parity = (^data) ^ corrupt;
    @(posedge clk);
    #1;
    tbl_valid = 1'b0;
  endtask

  // The words of a load, four to a write and back to back, so that entries end in every lane
  typedef struct {
    int entry;
    int word;
    logic [31:0] data;
  } load_word_t;

  task automatic table_load(input load_word_t words[$], input bit bank);
    int k;
    k = 0;
    while (k < words.size()) begin
      tbl = '0;
      tbl_valid = 1'b1;
      tbl.table_id = TblLeg;
      tbl.bank = bank;
      for (int j = 0; j < 4 && k < words.size(); j++) begin
        tbl.valid[j] = 1'b1;
        tbl.lane[j].entry = 16'(words[k].entry);
        tbl.lane[j].word = 7'(words[k].word);
        tbl.lane[j].last = (words[k].word == EntryWords - 1);
        tbl.lane[j].data = words[k].data;
        tbl.lane[j].parity = ^words[k].data;
        k++;
      end
      @(posedge clk);
      #1;
    end
    tbl_valid = 1'b0;
  endtask

  function automatic logic [31:0] gamma_word(input int gammas[NumBanks], input int k,
                                             input bit junk);
    logic [31:0] data;
    data = '0;
    for (int i = 0; i < 4; i++) begin
      data[8*i+:6] = 6'(gammas[4*k+i]);
      if (junk) data[8*i+6+:2] = 2'($urandom);
    end
    return data;
  endfunction

  task automatic write_entry(input int entry, input int gammas[NumBanks], input int bad_word = -1,
                             input int stop_after = EntryWords, input bit bank = 1'b0,
                             input int limit = 7);
    for (int k = 0; k < EntryWords && k < stop_after; k++) begin
      if (k < 32) table_word(entry, k, gamma_word(gammas, k, k % 3 == 1), k == bad_word, bank);
      else table_word(entry, k, {24'($urandom), 8'(limit)}, 1'b0, bank);
    end
  endtask

  function automatic void random_gammas(output int gammas[NumBanks]);
    for (int b = 0; b < NumBanks; b++) begin
      case ($urandom_range(
          5, 0
      ))
        0: gammas[b] = -32;
        1: gammas[b] = 31;
        default: gammas[b] = signed_bits($urandom, 6);
      endcase
    end
  endfunction

  // PIPELINE DRIVER
  // Each cycle: write-back of the record issued Lat cycles ago, then a new
  // record whose slots are free or are written in this very cycle.
  task automatic drive_cycle(input bit allow_issue, input bit first, input bit parity);
    record_t wb;
    record_t rec;
    bit has_wb;

    has_wb   = issued.exists(cycle - Lat) && issued[cycle-Lat].valid;
    wr_valid = 1'b0;
    wr_kill  = 1'b0;
    wr_tag   = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      wr_bank[b] = '0;
      wr_post[b] = '0;
    end
    if (has_wb) begin
      wb = issued[cycle-Lat];
      wr_valid = 1'b1;
      wr_kill = wb.kill;
      wr_tag = wb.tag;
      for (int b = 0; b < NumBanks; b++) begin
        wr_bank[b].valid = wb.bank_valid[b];
        wr_bank[b].word = WordW'(wb.word[b]);
        wr_post[b] = PostW'(wb.new_post[b]);
        if (wb.bank_valid[b] && !wb.kill) begin
          model_post[b][wb.word[b]] = wb.new_post[b];
          model_tag[b][wb.word[b]]  = wb.tag;
        end
      end
    end
    if (issued.exists(cycle - Lat)) issued.delete(cycle - Lat);

    // a directed read of every bank of one word, expecting directed_post
    if (directed_word >= 0) begin
      rec.valid = 1'b1;
      rec.kill = 1'b0;
      rec.tag = parity;
      rd_valid = 1'b1;
      first_iter = first;
      iter_parity = parity;
      for (int b = 0; b < NumBanks; b++) begin
        rec.bank_valid[b] = 1'b1;
        rec.word[b] = directed_word;
        rec.expect_post[b] = directed_post[b];
        rec.expect_raw[b] = directed_post[b];
        rec.expect_sign[b] = (directed_post[b] < 0);
        rec.new_post[b] = $urandom_range(1022, 0) - 511;
        busy_until[b][directed_word] = cycle + Lat;
        rd_bank[b].valid = 1'b1;
        rd_bank[b].word = WordW'(directed_word);
      end
      issued[cycle] = rec;
      return;
    end

    rec.valid = allow_issue && ($urandom_range(9, 0) < 8);
    rec.kill = ($urandom_range(15, 0) == 0);
    rec.tag = parity;
    rd_valid = rec.valid;
    first_iter = first;
    iter_parity = parity;
    for (int b = 0; b < NumBanks; b++) begin
      int w;
      int tries;
      rec.bank_valid[b] = 1'b0;
      rec.word[b] = 0;
      rec.new_post[b] = 0;
      rec.expect_post[b] = 0;
      rec.expect_raw[b] = 0;
      rec.expect_sign[b] = 1'b0;
      if (rec.valid && $urandom_range(3, 0) != 0) begin
        if (has_wb && wb.bank_valid[b] && $urandom_range(3, 0) == 0) begin
          w = wb.word[b];
        end else begin
          w = -1;
          for (tries = 0; tries < 8 && w < 0; tries++) begin
            int c;
            c = $urandom_range(active_words - 1, 0);
            if (busy_until[b][c] <= cycle) w = c;
          end
        end
        if (w >= 0 && model_known[b][w]) begin
          int p;
          int m;
          int g;
          rec.bank_valid[b] = 1'b1;
          rec.word[b] = w;
          busy_until[b][w] = cycle + Lat;
          if (has_wb && wb.bank_valid[b] && wb.word[b] == w) forwarded_reads++;
          p = model_post[b][w];
          m = model_memory[b][w];
          rec.expect_sign[b] = (p < 0);
          rec.expect_post[b] = p;
          rec.expect_raw[b] = p;
          if (!first && model_tag[b][w] != parity) begin
            g = floor_div32(run_gamma[b] * p);
            rec.expect_post[b] = sat(p - m + g, 511);
            model_memory[b][w] = g;
            applied_terms++;
          end
          case ($urandom_range(
              4, 0
          ))
            0: rec.new_post[b] = 511;
            1: rec.new_post[b] = -511;
            default: rec.new_post[b] = $urandom_range(1022, 0) - 511;
          endcase
        end
      end
      rd_bank[b].valid = rec.bank_valid[b];
      rd_bank[b].word =
          WordW'(rec.bank_valid[b] ? rec.word[b] : $urandom_range(active_words - 1, 0));
    end
    issued[cycle] = rec;
  endtask

  // Either bound, or a uniform value between them
  function automatic int random_value(input int choices, input int limit);
    case ($urandom_range(choices, 0))
      0: return limit;
      1: return -limit;
      default: return $urandom_range(2 * limit, 0) - limit;
    endcase
  endfunction

  task automatic drive_lanes(input bit enable);
    cnp_valid = enable && ($urandom_range(3, 0) != 0);
    for (int l = 0; l < NumLanes; l++) begin
      int q;
      int r;
      bit s;
      bit lv;
      q = random_value(5, 511);
      r = random_value(4, 127);
      s = 1'($urandom);
      lv = ($urandom_range(4, 0) != 0);
      cnp_q[l] = PostW'(q);
      cnp_r[l] = LlrW'(r);
      cnp_sign[l] = s;
      cnp_lane_valid[l] = lv;
      lane_valid_exp[l] = lv;
      lane_post_exp[l] = sat(q + r, 511);
      lane_flip_exp[l] = lv && ((sat(q + r, 511) < 0) != s);
    end
    lane_pending = cnp_valid;
  endtask

  // CHECKS AFTER EACH CLOCK EDGE
  task automatic check_outputs();
    if (issued.exists(cycle - 3) && issued[cycle-3].valid) begin
      record_t rec;
      rec = issued[cycle-3];
      for (int b = 0; b < NumBanks; b++) begin
        if (rdn_bank[b].valid !== rec.bank_valid[b]) begin
          errors++;
          $error("cycle %0d bank %0d: valid %b expected %b", cycle, b, rdn_bank[b].valid,
                 rec.bank_valid[b]);
        end else if (rec.bank_valid[b]) begin
          if (rdn_bank[b].post !== PostW'(rec.expect_post[b]) ||
              rdn_bank[b].sign_stored !== rec.expect_sign[b]) begin
            errors++;
            $error("cycle %0d bank %0d word %0d: P' %0d sign %b expected %0d sign %b", cycle, b,
                   rec.word[b], int'($signed(rdn_bank[b].post)), rdn_bank[b].sign_stored,
                   rec.expect_post[b], rec.expect_sign[b]);
          end
          checked_reads++;
        end
        if (!raw_stale && (raw_rdn_bank[b].valid !== rec.bank_valid[b] || (rec.bank_valid[b] &&
            (raw_rdn_bank[b].post !== PostW'(rec.expect_raw[b]) ||
             raw_rdn_bank[b].sign_stored !== rec.expect_sign[b])))) begin
          errors++;
          $error("cycle %0d bank %0d without relay: valid %b P' %0d expected %b %0d", cycle, b,
                 raw_rdn_bank[b].valid, int'($signed(raw_rdn_bank[b].post)), rec.bank_valid[b],
                 rec.expect_raw[b]);
        end
      end
    end

    if (lane_pending) begin
      for (int l = 0; l < NumLanes; l++) begin
        if (wnb_lane[l].valid !== lane_valid_exp[l] || conv_flip[l] !== lane_flip_exp[l] ||
            (lane_valid_exp[l] && wnb_lane[l].post !== PostW'(lane_post_exp[l]))) begin
          errors++;
          $error("cycle %0d lane %0d: valid %b P_new %0d flip %b expected %b %0d %b", cycle, l,
                 wnb_lane[l].valid, int'($signed(wnb_lane[l].post)), conv_flip[l],
                 lane_valid_exp[l], lane_post_exp[l], lane_flip_exp[l]);
        end
      end
      checked_lanes++;
    end

    if (sol_wr_en) begin
      export_t expected;
      if (export_queue.size() == 0) begin
        errors++;
        $error("cycle %0d: unexpected export of word %0d", cycle, sol_wr_word);
      end else begin
        expected = export_queue.pop_front();
        if (sol_wr_word !== WordW'(expected.word) || sol_wr_buf !== 2'(expected.buffer) ||
            sol_wr_spare !== expected.spare || sol_wr_bits !== expected.bits) begin
          errors++;
          $error(
              "cycle %0d: export word %0d buffer %0d bits %h expected word %0d buffer %0d bits %h",
              cycle, sol_wr_word, sol_wr_buf, sol_wr_bits, expected.word, expected.buffer,
              expected.bits);
        end
        checked_exports++;
      end
    end

    if (!in_leg_end && !raw_stale && (raw_wnb_lane !== wnb_lane || raw_conv_flip !== conv_flip || raw_sweep_done !== sweep_done ||
        raw_pg_rd_en !== pg_rd_en || (pg_rd_en && (raw_pg_rd_half !== pg_rd_half ||
        raw_pg_rd_word !== pg_rd_word)) || raw_sol_wr_en !== sol_wr_en || (sol_wr_en &&
        (raw_sol_wr_buf !== sol_wr_buf || raw_sol_wr_word !== sol_wr_word ||
        raw_sol_wr_bits !== sol_wr_bits)) || raw_parity_event !== 1'b0 || raw_weight !== '0 ||
        raw_weight_valid !== 1'b0 || raw_sol_wr_spare !== 1'b0 || raw_max_iter !== '0)) begin
      errors++;
      $error("cycle %0d: the build without relay differs outside the memory term", cycle);
    end
    if (sweep_done) sweeps_done++;
    if (parity_event) begin
      parity_events++;
      if (!gamma_bad[run_leg] || parity_entry !== 16'(run_leg)) begin
        errors++;
        $error("cycle %0d: parity event for entry %0d", cycle, parity_entry);
      end
    end
    if (weight_valid) begin
      if (!weight_due) begin
        errors++;
        $error("cycle %0d: weight without a leg-end sweep", cycle);
      end else if (weight !== WeightW'(weight_expected)) begin
        errors++;
        $error("cycle %0d: weight %0d expected %0d", cycle, weight, weight_expected);
      end
      weight_due = 1'b0;
      checked_weights++;
    end
  endtask

  task automatic step(input bit allow_issue, input bit first, input bit parity,
                      input bit lanes = 1'b1);
    drive_cycle(allow_issue, first, parity);
    drive_lanes(lanes);
    @(posedge clk);
    cycle++;
    #1;
    leg_start   = 1'b0;
    sweep_start = 1'b0;
    check_outputs();
    // prior responder: data for the request of the cycle that just ended
    for (int b = 0; b < NumBanks; b++) begin
      pg_prior[b] = prior_request ? LlrW'(prior_table[prior_half_q][prior_word_q][b]) :
          LlrW'($urandom_range(254, 0) - 127);
    end
    prior_request = pg_rd_en;
    prior_half_q  = pg_rd_half;
    prior_word_q  = pg_rd_word;
  endtask

  task automatic idle(input int cycles);
    for (int i = 0; i < cycles; i++) step(1'b0, 1'b0, 1'b0, 1'b0);
  endtask

  // SWEEP
  // Expected export words, and the sum of the priors under their set bits
  function automatic int queue_exports(input int n, input bit zero, input int sol, input bit spare,
                                       input int half);
    int total;
    total = 0;
    for (int w = 0; w < n; w++) begin
      export_t e;
      e.word   = w;
      e.buffer = sol;
      e.spare  = spare;
      for (int b = 0; b < NumBanks; b++) begin
        e.bits[b] = !zero && (model_post[b][w] < 0);
        if (e.bits[b]) total += prior_table[half][w][b];
      end
      export_queue.push_back(e);
    end
    return total;
  endfunction

  task automatic start_sweep(input int n_export, input bit zero, input int sol, input int n_load,
                             input int half, input bit leg_end, input bit restart);
    sweep_start = 1'b1;
    sweep_leg_end = leg_end;
    sweep_restart = restart;
    export_words = (WordW + 1)'(n_export);
    export_zero = zero;
    export_sol = 2'(sol);
    load_words = (WordW + 1)'(n_load);
    load_half = 1'(half);
    sweeps_started++;
  endtask

  task automatic sweep(input int n_export, input bit zero, input int sol, input int n_load,
                       input int half);
    int start_cycle;
    int n;
    void'(queue_exports(n_export, zero, sol, 1'b0, half));
    start_sweep(n_export, zero, sol, n_load, half, 1'b0, 1'b0);
    start_cycle = cycle;
    n = (n_export > n_load) ? n_export : n_load;
    while (sweeps_done < sweeps_started) begin
      step(1'b0, 1'b0, 1'b0, 1'b1);
      if (cycle - start_cycle > n + 4) begin
        errors++;
        $fatal(1, "FAIL tb_vnu: sweep of %0d words did not finish", n);
      end
    end
    if (cycle - start_cycle != ((n > 0) ? n : 1) + 2) begin
      errors++;
      $error("sweep of %0d words took %0d cycles", n, cycle - start_cycle);
    end
    if (export_queue.size() != 0) begin
      errors++;
      $error("%0d exported words missing", export_queue.size());
      export_queue.delete();
    end
    for (int w = 0; w < n_load; w++) begin
      for (int b = 0; b < NumBanks; b++) begin
        model_post[b][w] = prior_table[half][w][b];
        model_memory[b][w] = 0;
        model_tag[b][w] = 1'b0;
        model_known[b][w] = 1'b1;
      end
    end
    if (n_load > 0) raw_stale = 1'b0;
  endtask

  // Leg-end sweep: the solution goes to the spare buffer and is weighed, and a
  // restart loads the new leg's entry, then writes P = sat10(prior + g) and M = g.
  // With early_read the next leg's first record reads the last word in the
  // cycle after the sweep's last read, as the engine issues it, one cycle
  // before the sweep writes that word, and must see the restart value.
  task automatic leg_end_sweep(input int n, input int sol, input int half, input bit restart,
                               input int new_leg, input bit bank, input bit early_read = 1'b0);
    int start_cycle;
    int total;
    total = queue_exports(n, 1'b0, sol, 1'b1, half);
    if (restart) begin
      leg_start = 1'b1;
      leg = LegW'(new_leg);
      leg_bank = bank;
      run_leg = new_leg;
      for (int b = 0; b < NumBanks; b++) begin
        run_gamma[b] = bank ? bank1_gamma[new_leg][b] : gamma_table[new_leg][b];
      end
    end
    start_sweep(n, 1'b0, sol, n, half, 1'b1, restart);
    leg_end_sweeps++;
    in_leg_end = 1'b1;
    raw_stale = 1'b1;
    weight_due = 1'b1;
    weight_expected = total;
    start_cycle = cycle;
    while (sweeps_done < sweeps_started) begin
      if (early_read && restart && cycle - start_cycle == n + 1) begin
        directed_word = n - 1;
        for (int b = 0; b < NumBanks; b++) begin
          directed_post[b] = sat(
              prior_table[half][n-1][b] + floor_div32(run_gamma[b] * model_post[b][n-1]), 511);
        end
        step(1'b1, 1'b1, 1'b0, 1'b1);
        directed_word = -1;
        early_reads++;
      end else begin
        step(1'b0, 1'b0, 1'b0, 1'b1);
      end
      if (cycle - start_cycle > n + 4) $fatal(1, "FAIL tb_vnu: leg-end sweep did not finish");
    end
    if (cycle - start_cycle != n + 2) begin
      errors++;
      $error("leg-end sweep of %0d words took %0d cycles", n, cycle - start_cycle);
    end
    if (restart && max_iter !== IterW'(limit_table[bank][new_leg])) begin
      errors++;
      $error("leg %0d bank %0d: iteration limit %0d expected %0d", new_leg, bank, max_iter,
             limit_table[bank][new_leg]);
    end
    for (int i = 0; i < 4; i++) step(1'b0, 1'b0, 1'b0, 1'b1);
    if (weight_due) begin
      errors++;
      $error("no weight after the leg-end sweep");
      weight_due = 1'b0;
    end
    in_leg_end = 1'b0;
    if (restart) begin
      for (int w = 0; w < n; w++) begin
        for (int b = 0; b < NumBanks; b++) begin
          int g;
          int sum;
          g   = floor_div32(run_gamma[b] * model_post[b][w]);
          sum = prior_table[half][w][b] + g;
          if (sum > 511) restart_high++;
          if (sum < -511) restart_low++;
          model_post[b][w] = sat(sum, 511);
          model_memory[b][w] = g;
          model_tag[b][w] = 1'b0;
        end
      end
    end
  endtask

  task automatic start_leg(input int l);
    leg_start = 1'b1;
    leg_bank = 1'b0;
    leg = LegW'(l);
    run_leg = l;
    for (int b = 0; b < NumBanks; b++) run_gamma[b] = gamma_table[l][b];
    step(1'b0, 1'b0, 1'b0, 1'b0);
  endtask

  // Random iterations: parity toggles every few records, the first iteration
  // of a leg has no memory term.
  task automatic traffic(input int cycles, input int words);
    bit parity;
    bit first;
    active_words = words;
    parity = 1'b0;
    first = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      if (i % 23 == 22) begin
        parity = !parity;
        first  = 1'b0;
      end
      step(1'b1, first, parity);
    end
    idle(Lat + 2);
  endtask

  // POST-PROCESSOR STEPS
  // The bank contents are read back with pass reads, which give each slot's
  // posterior bits unchanged and its mark (tag equal to the read's parity).
  logic [PostW-1:0] osd_post[NumBanks][SlotWords];
  bit               osd_tag [NumBanks][SlotWords];
  osd_col_t         seen_cols[$];
  int               walk_done_seen;
  bit               walk_overflow_seen;
  int               clear_done_seen;
  int               osd_checked_slots;
  int               osd_walked_cols;
  int               last_walk_cols;
  int               osd_overflows;
  int               osd_drops;  // words with matches that followed a word with matches
  int               osd_flips;
  int               osd_lane_marks;
  int               osd_kept_writes;

  task automatic osd_idle_inputs();
    rd_valid = 1'b0;
    rd_pass = PassNone;
    first_iter = 1'b0;
    iter_parity = 1'b0;
    rd_bank = '0;
    cnp_valid = 1'b0;
    lane_pass = PassNone;
    wr_valid = 1'b0;
    wr_kill = 1'b0;
    wr_pass = PassNone;
    wr_keep = '0;
    wr_bank = '0;
    clear_start = 1'b0;
    walk_start = 1'b0;
    flip_start = 1'b0;
    flip_valid = 1'b0;
    sweep_start = 1'b0;
    leg_start = 1'b0;
    lane_pending = 1'b0;
  endtask

  task automatic osd_tick();
    @(posedge clk);
    cycle++;
    #1;
    if (col_valid !== raw_col_valid || walk_done !== raw_walk_done ||
        clear_done !== raw_clear_done || (col_valid && col !== raw_col) ||
        (walk_done && walk_overflow !== raw_walk_overflow)) begin
      errors++;
      $error("cycle %0d: the build without relay differs in a post-processor step", cycle);
    end
    if (col_valid) seen_cols.push_back(col);
    if (walk_done) begin
      walk_done_seen++;
      walk_overflow_seen = walk_overflow;
    end
    if (clear_done) clear_done_seen++;
  endtask

  // Slots written through the pipeline port with a given tag
  task automatic osd_poke(input int w, input logic [NumBanks-1:0] banks, input bit tag);
    osd_idle_inputs();
    wr_valid = 1'b1;
    wr_tag = tag;
    wr_pass = PassMark;
    wr_keep = banks;
    for (int b = 0; b < NumBanks; b++) begin
      wr_bank[b].valid = banks[b] || ($urandom_range(3, 0) == 0);
      wr_bank[b].word = WordW'(w);
      wr_post[b] = post_t'(osd_post[b][w]);
      if (banks[b]) osd_tag[b][w] = tag;
    end
    osd_tick();
    wr_valid = 1'b0;
  endtask

  task automatic osd_check_word(input int w, input bit parity);
    osd_idle_inputs();
    rd_valid = 1'b1;
    rd_pass = osd_pass_e'($urandom_range(3, 1));
    first_iter = 1'b1;
    iter_parity = parity;
    for (int b = 0; b < NumBanks; b++) begin
      rd_bank[b].valid = 1'b1;
      rd_bank[b].word  = WordW'(w);
    end
    osd_tick();
    osd_idle_inputs();
    osd_tick();
    osd_tick();
    for (int b = 0; b < NumBanks; b++) begin
      if (rdn_bank[b].valid !== 1'b1 || rdn_bank[b].post !== osd_post[b][w] ||
          rdn_bank[b].sign_stored !== (osd_tag[b][w] == parity) || raw_rdn_bank[b] !== rdn_bank[b])
      begin
        errors++;
        $error("word %0d bank %0d: read %h mark %b expected %h mark %b", w, b, rdn_bank[b].post,
               rdn_bank[b].sign_stored, osd_post[b][w], osd_tag[b][w] == parity);
      end
      osd_checked_slots++;
    end
  endtask

  task automatic osd_check_all(input int words);
    bit parity;
    parity = 1'($urandom);
    for (int w = 0; w < words; w++) osd_check_word(w, parity);
  endtask

  task automatic osd_fill(input int words);
    for (int w = 0; w < words; w++) begin
      logic [NumBanks-1:0] banks;
      for (int b = 0; b < NumBanks; b++) begin
        osd_post[b][w] = PostW'($urandom);
        banks[b] = 1'($urandom);
      end
      osd_poke(w, banks, 1'b0);
      osd_poke(w, ~banks, 1'b1);
    end
  endtask

  task automatic osd_clear(input int words, input bit parity);
    int start_cycle;
    osd_idle_inputs();
    clear_start = 1'b1;
    mark_parity = parity;
    export_words = (WordW + 1)'(words);
    clear_done_seen = 0;
    start_cycle = cycle;
    osd_tick();
    clear_start = 1'b0;
    export_words = '0;
    while (clear_done_seen == 0) begin
      osd_tick();
      if (cycle - start_cycle > words + 6) $fatal(1, "FAIL tb_vnu: tag clear did not finish");
    end
    for (int w = 0; w < words; w++) begin
      for (int b = 0; b < NumBanks; b++) osd_tag[b][w] = !parity;
    end
  endtask

  // Marks: generation-0 and generation-1 words with the mark parity in a share
  // of the slots, dense and empty words among them.
  task automatic osd_mark(input int words, input bit parity, input bit dense);
    for (int w = 0; w < words; w++) begin
      logic [NumBanks-1:0] banks;
      int share;
      share = (w % 5 == 0) ? 0 : (dense && w == 3) ? 100 : $urandom_range(6, 0);
      for (int b = 0; b < NumBanks; b++) begin
        banks[b] = ($urandom_range(99, 0) < share);
        if (banks[b]) osd_post[b][w] = PostW'($urandom);
      end
      if (banks != '0) osd_poke(w, banks, parity);
    end
  endtask

  task automatic osd_walk(input int words, input bit parity, input bit gen, input int first);
    osd_col_t expected[$];
    bit       overflow;
    int       index;
    int       start_cycle;
    bit       last_matched;
    overflow = 1'b0;
    index = first;
    last_matched = 1'b0;
    for (int w = 0; w < words && !overflow; w++) begin
      bit matched;
      matched = 1'b0;
      for (int b = 0; b < NumBanks && !overflow; b++) begin
        if (osd_tag[b][w] == parity && osd_post[b][w][PostW-2] == gen) begin
          osd_col_t c;
          matched = 1'b1;
          if (index == OsdCols) begin
            overflow = 1'b1;
          end else begin
            c.word = WordW'(w);
            c.bank = BankW'(b);
            c.sign = osd_post[b][w][PostW-1];
            c.gen = gen;
            c.rel = osd_post[b][w][OsdRelW-1:0];
            expected.push_back(c);
            osd_post[b][w][OsdRelW-1:0] = OsdRelW'(index);
            index++;
          end
        end
      end
      if (matched && last_matched) osd_drops++;
      last_matched = matched;
    end

    osd_idle_inputs();
    walk_start = 1'b1;
    walk_gen = gen;
    mark_parity = parity;
    export_words = (WordW + 1)'(words);
    col_count = (OsdColW + 1)'(first);
    seen_cols.delete();
    walk_done_seen = 0;
    start_cycle = cycle;
    osd_tick();
    walk_start = 1'b0;
    export_words = '0;
    col_count = '0;
    while (walk_done_seen == 0) begin
      osd_tick();
      if (cycle - start_cycle > 4 * words + 3 * OsdCols + 10) begin
        $fatal(1, "FAIL tb_vnu: index walk did not finish");
      end
    end
    if (seen_cols.size() != expected.size() || walk_overflow_seen !== overflow) begin
      errors++;
      $error("walk gen %0d from %0d: %0d columns overflow %b, expected %0d overflow %b", gen, first,
             seen_cols.size(), walk_overflow_seen, expected.size(), overflow);
    end else begin
      foreach (expected[i]) begin
        if (seen_cols[i] !== expected[i]) begin
          errors++;
          $error("walk column %0d: %p expected %p", first + i, seen_cols[i], expected[i]);
        end
      end
    end
    $display("walk gen %0d of %0d words from index %0d: %0d columns%s", gen, words, first,
             expected.size(), overflow ? ", overflow" : "");
    osd_walked_cols += expected.size();
    last_walk_cols = expected.size();
    if (overflow) osd_overflows++;
    // Indices written after an overflow would change the expected contents.
    osd_check_all(words);
  endtask

  task automatic osd_flip_write(input int words, input bit parity);
    osd_col_t columns[$];
    for (int w = 0; w < words; w++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (osd_tag[b][w] == parity && $urandom_range(2, 0) == 0) begin
          osd_col_t c;
          c = '0;
          c.word = WordW'(w);
          c.bank = BankW'(b);
          c.sign = osd_post[b][w][PostW-1];
          c.rel = OsdRelW'($urandom);
          columns.push_back(c);
          osd_post[b][w][PostW-1] = !osd_post[b][w][PostW-1];
        end
      end
    end
    osd_idle_inputs();
    flip_start = 1'b1;
    osd_tick();
    flip_start = 1'b0;
    foreach (columns[i]) begin
      while ($urandom_range(3, 0) == 0) osd_tick();
      flip_valid = 1'b1;
      flip = columns[i];
      osd_tick();
      flip_valid = 1'b0;
      flip = osd_col_t'($urandom);
      osd_flips++;
    end
    osd_tick();
    osd_check_all(words);
  endtask

  // Lane side of a pass: only unmarked lanes of flagged rows write, as marked words.
  task automatic osd_lanes(input int beats);
    for (int i = 0; i < beats; i++) begin
      osd_idle_inputs();
      cnp_valid = 1'b1;
      lane_pass = osd_pass_e'($urandom_range(3, 1));
      for (int l = 0; l < NumLanes; l++) begin
        int q;
        cnp_sign[l] = 1'($urandom);
        cnp_lane_valid[l] = ($urandom_range(4, 0) != 0);
        row_flag[l] = 1'($urandom);
        cnp_r[l] = LlrW'($urandom_range(254, 0) - 127);
        case ($urandom_range(5, 0))
          0: q = 511;
          1: q = -511;
          2: q = $urandom_range(20, 0) + 245;
          3: q = -($urandom_range(20, 0) + 245);
          default: q = $urandom_range(1022, 0) - 511;
        endcase
        cnp_q[l] = cnp_sign[l] ? PostW'($urandom) : PostW'(q);
      end
      osd_tick();
      for (int l = 0; l < NumLanes; l++) begin
        bit        writes;
        osd_word_t word;
        int        q;
        int        magnitude;
        q = int'($signed(cnp_q[l]));
        magnitude = (q < 0) ? -q : q;
        writes = lane_pass != PassGather && cnp_lane_valid[l] && !cnp_sign[l] && row_flag[l];
        word.sign = q < 0;
        word.gen = lane_pass == PassGrow;
        word.rel_idx = OsdRelW'((magnitude > 255) ? 255 : magnitude);
        if (wnb_lane[l].valid !== writes || conv_flip[l] !== 1'b0 ||
            (writes && wnb_lane[l].post !== post_t'(word)) || raw_wnb_lane[l] !== wnb_lane[l]) begin
          errors++;
          $error("pass %s lane %0d: write %b %h expected %b %h", lane_pass.name(), l,
                 wnb_lane[l].valid, wnb_lane[l].post, writes, word);
        end
        if (writes) osd_lane_marks++;
      end
    end
    cnp_valid = 1'b0;
  endtask

  // Bank write of a pass: only banks whose lane the write network kept
  task automatic osd_pass_writes(input int words, input bit parity);
    for (int i = 0; i < 3 * words; i++) begin
      osd_idle_inputs();
      wr_valid = 1'b1;
      wr_pass = osd_pass_e'($urandom_range(3, 1));
      wr_tag = parity;
      for (int b = 0; b < NumBanks; b++) begin
        int w;
        w = $urandom_range(words - 1, 0);
        wr_bank[b].valid = 1'($urandom);
        wr_bank[b].word = WordW'(w);
        wr_keep[b] = ($urandom_range(3, 0) == 0);
        wr_post[b] = post_t'($urandom);
        if (wr_bank[b].valid && wr_keep[b]) begin
          osd_post[b][w] = wr_post[b];
          osd_tag[b][w] = parity;
          osd_kept_writes++;
        end
      end
      osd_tick();
    end
    osd_idle_inputs();
    osd_check_all(words);
  endtask

  task automatic osd_steps();
    int words;
    words = 19;
    osd_idle_inputs();
    osd_fill(SlotWords);
    osd_check_all(SlotWords);
    osd_lanes(40);
    osd_pass_writes(SlotWords, 1'b1);
    for (int round = 0; round < 4; round++) begin
      bit parity;
      parity = round[0];
      osd_clear(words, parity);
      osd_check_all(SlotWords);
      osd_mark(words, parity, round < 2);
      osd_walk(words, parity, 1'b0, 0);
      if (!walk_overflow_seen) osd_walk(words, parity, 1'b1, last_walk_cols);
      osd_flip_write(words, parity);
    end
    // Overflow at once, and a walk of no words
    osd_clear(words, 1'b0);
    osd_mark(words, 1'b0, 1'b1);
    osd_walk(words, 1'b0, 1'b0, OsdCols);
    osd_walk(words, 1'b0, 1'b1, OsdCols - 3);
    osd_walk(0, 1'b0, 1'b0, 0);
    osd_clear(0, 1'b1);
    $display("post-processor: %0d slots read back, %0d columns walked, %0d overflows, %0d drops, %0d flips, %0d lane marks, %0d kept writes",
             osd_checked_slots, osd_walked_cols, osd_overflows, osd_drops, osd_flips,
             osd_lane_marks, osd_kept_writes);
    if (osd_overflows < 2 || osd_drops < 3 || osd_flips < 100 || osd_lane_marks < 100) begin
      errors++;
      $error("coverage of the post-processor steps is too thin");
    end
  endtask

  // SEQUENCE
  initial begin
    int gammas[NumBanks];
    int junk  [NumBanks];
    void'($urandom(32'h00c0_ffee));
    cycle = 0;
    errors = 0;
    tbl_valid = 1'b0;
    tbl = '0;
    leg_start = 1'b0;
    leg = '0;
    leg_bank = 1'b0;
    sweep_leg_end = 1'b0;
    sweep_restart = 1'b0;
    in_leg_end = 1'b0;
    raw_stale = 1'b0;
    early_reads = 0;
    weight_due = 1'b0;
    rd_valid = 1'b0;
    rd_bank = '0;
    first_iter = 1'b0;
    iter_parity = 1'b0;
    cnp_valid = 1'b0;
    wr_valid = 1'b0;
    wr_kill = 1'b0;
    wr_tag = 1'b0;
    wr_bank = '0;
    wr_post = '0;
    sweep_start = 1'b0;
    export_words = '0;
    export_zero = 1'b0;
    export_sol = '0;
    load_words = '0;
    load_half = 1'b0;
    prior_request = 1'b0;
    rd_pass = PassNone;
    lane_pass = PassNone;
    row_flag = '0;
    wr_pass = PassNone;
    wr_keep = '0;
    mark_parity = 1'b0;
    clear_start = 1'b0;
    walk_start = 1'b0;
    walk_gen = 1'b0;
    col_count = '0;
    flip_start = 1'b0;
    flip_valid = 1'b0;
    flip = '0;
    active_words = SlotWords;
    for (int b = 0; b < NumBanks; b++) begin
      for (int w = 0; w < SlotWords; w++) begin
        model_known[b][w] = 1'b0;
        busy_until[b][w]  = 0;
      end
    end
    for (int h = 0; h < 2; h++) begin
      for (int w = 0; w < SlotWords; w++) begin
        for (int b = 0; b < NumBanks; b++) begin
          prior_table[h][w][b] = random_value(5, 127);
        end
      end
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // leg table: every entry written, then entry 1 rewritten partly and left,
    // entry 4 written out of order, entry 3 stored with a bad parity bit
    for (int e = 0; e < MaxLegs; e++) begin
      random_gammas(gammas);
      limit_table[0][e] = 7;
      write_entry(e, gammas);
      for (int b = 0; b < NumBanks; b++) gamma_table[e][b] = gammas[b];
      gamma_bad[e] = 1'b0;
    end
    random_gammas(junk);
    write_entry(1, junk, -1, 11);
    for (int k = 0; k < EntryWords; k++) begin
      if (k != 6) table_word(4, k, (k < 32) ? gamma_word(junk, k, 1'b0) : 32'd3);
    end
    for (int k = 0; k < 6; k++) table_word(2, k, gamma_word(junk, k, 1'b0));
    table_word(2, 7, gamma_word(junk, 7, 1'b0));
    for (int k = 6; k < EntryWords; k++) begin
      table_word(2, k, (k < 32) ? gamma_word(junk, k, 1'b0) : 32'd3);
    end
    random_gammas(gammas);
    write_entry(3, gammas, 17);
    for (int b = 0; b < NumBanks; b++) gamma_table[3][b] = gammas[b];
    gamma_bad[3] = 1'b1;
    random_gammas(junk);
    write_entry(0, junk, -1, 32);

    // load, run two legs, export and load, run, export zeros, export alone
    sweep(0, 1'b0, 0, 20, 1);
    start_leg(1);
    traffic(600, 20);
    sweep(20, 1'b0, 2, 17, 0);
    start_leg(3);
    traffic(300, 17);
    start_leg(4);
    traffic(300, 17);
    sweep(17, 1'b1, 1, 0, 0);
    sweep(0, 1'b0, 0, 0, 0);
    sweep(17, 1'b0, 3, 0, 0);
    sweep(0, 1'b0, 0, SlotWords, 1);
    start_leg(0);
    traffic(600, SlotWords);
    start_leg(2);
    traffic(300, SlotWords);
    sweep(SlotWords, 1'b0, 0, 5, 0);

    // bank 1 of the leg table in one load of four-word writes, then legs that restart from the
    // posteriors of the leg before, and a last leg-end sweep that only weighs
    begin
      load_word_t words[$];
      for (int e = 0; e < MaxLegs; e++) begin
        random_gammas(gammas);
        limit_table[1][e] = $urandom_range(255, 0);
        for (int k = 0; k < EntryWords; k++) begin
          load_word_t w;
          w.entry = e;
          w.word = k;
          w.data = (k < 32) ? gamma_word(gammas, k, k % 3 == 1) :
              {24'($urandom), 8'(limit_table[1][e])};
          words.push_back(w);
        end
        for (int b = 0; b < NumBanks; b++) bank1_gamma[e][b] = gammas[b];
      end
      table_load(words, 1'b1);
    end
    sweep(SlotWords, 1'b0, 1, SlotWords, 1);
    start_leg(0);
    traffic(400, SlotWords);
    leg_end_sweep(SlotWords, 2, 1, 1'b1, 1, 1'b1, 1'b1);
    traffic(400, SlotWords);
    leg_end_sweep(SlotWords, 3, 1, 1'b1, 2, 1'b0, 1'b1);
    traffic(300, SlotWords);
    leg_end_sweep(SlotWords, 0, 1, 1'b1, 4, 1'b1);
    traffic(300, SlotWords);
    leg_end_sweep(SlotWords - 3, 1, 1, 1'b0, 0, 1'b0);
    traffic(200, SlotWords);
    sweep(SlotWords, 1'b0, 2, SlotWords, 0);
    traffic(200, SlotWords);

    osd_steps();

    $display(
        "leg-end sweeps %0d, weights %0d, restart values clamped high %0d low %0d, early reads %0d",
        leg_end_sweeps, checked_weights, restart_high, restart_low, early_reads);
    if (checked_weights != leg_end_sweeps || restart_high == 0 || restart_low == 0 ||
        early_reads != 2) begin
      errors++;
      $error("restart sweeps missed a weight, a saturation bound or an early read");
    end

    if (parity_events != 1) begin
      errors++;
      $error("%0d parity events, expected 1", parity_events);
    end
    $display("reads %0d (forwarded %0d, memory term %0d), lane beats %0d, exported words %0d",
             checked_reads, forwarded_reads, applied_terms, checked_lanes, checked_exports);
    if (forwarded_reads < 100 || applied_terms < 1000 ||
        checked_exports != 20 + 17 * 2 + SlotWords * 7 - 3)
    begin
      errors++;
      $error("coverage of the run is too thin");
    end
    if (errors != 0) $fatal(1, "FAIL tb_vnu: %0d errors", errors);
    $display("PASS tb_vnu");
    $finish;
  end

  // WATCHDOG
  int watchdog_count = 0;
  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count > Watchdog) $fatal(1, "FAIL tb_vnu: watchdog");
  end

endmodule
