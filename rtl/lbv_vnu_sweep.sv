// Window sweep: exports hard decisions, loads priors, weighs and restarts legs, and walks marked columns.
module lbv_vnu_sweep
  import lbv_pkg::*;
#(
    parameter bit HasRelay = 1'b1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  sweep_cmd_t                 eng_vnu_sweep,
    input  gamma_t      [NumBanks-1:0] legs_sweep_gamma,
    output sweep_status_t              vnu_eng_sweep,
    output logic                       sweep_active,
    // prior reads
    output logic                       vnu_pg_rd_en,
    output logic                       vnu_pg_rd_half,
    output logic        [   WordW-1:0] vnu_pg_rd_word,
    input  llr_t        [NumBanks-1:0] pg_vnu_rd_prior,
    // solution store
    output logic                       vnu_sol_wr_en,
    output logic                       vnu_sol_wr_spare,
    output logic        [         1:0] vnu_sol_wr_buf,
    output logic        [   WordW-1:0] vnu_sol_wr_word,
    output logic        [NumBanks-1:0] vnu_sol_wr_bits,
    // posterior and memory banks
    output logic                       sweep_rd_en,
    output logic        [   WordW-1:0] sweep_rd_word,
    input  post_word_t  [NumBanks-1:0] pm_vnu_rd_data,
    output logic                       sweep_wr_en,
    output logic        [   WordW-1:0] sweep_wr_word,
    output logic                       sweep_wr_next_en,
    output logic        [   WordW-1:0] sweep_wr_next_word,
    output post_word_t  [NumBanks-1:0] sweep_wr_data,
    output post_t       [NumBanks-1:0] sweep_wr_memory,
    // post-processor steps
    input  osd_step_t                  eng_vnu_osd,
    output osd_step_status_t           vnu_eng_osd,
    input  logic        [   OsdColW:0] osd_vnu_col_count,
    output logic                       vnu_osd_col_valid,
    output osd_col_t                   vnu_osd_col,
    input  logic                       osd_vnu_flip_valid,
    input  osd_col_t                   osd_vnu_flip,
    output logic                       osd_active,
    output logic        [NumBanks-1:0] osd_rd_en,
    output logic        [   WordW-1:0] osd_rd_word,
    output logic        [NumBanks-1:0] osd_wr_en,
    output logic        [   WordW-1:0] osd_wr_word,
    output post_word_t  [NumBanks-1:0] osd_wr_data
);

  localparam int unsigned ProductW = GammaW + PostW;
  localparam int unsigned SumW = PostW + 2;
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned Groups = NumBanks / GroupLanes;  // 16
  localparam int unsigned GroupSumW = LlrW + $clog2(GroupLanes);  // 11
  localparam int unsigned WordSumW = GroupSumW + $clog2(Groups);  // 15
  localparam int unsigned ScanGroups = 8;  // index walk
  localparam int unsigned GroupBanks = NumBanks / ScanGroups;

  // SEQUENCER
  // One word per cycle over the longer of the two ranges. A sweep with nothing
  // to move still sends one empty beat so that done follows every start.
  logic [WordW:0] count;
  logic [WordW:0] word;
  logic [WordW:0] export_words;
  logic [WordW:0] load_words;
  logic           export_zero;
  logic [    1:0] export_sol;
  logic           load_half;
  logic           leg_end;
  logic           restart;
  logic           issue;
  logic           issue_last;

  assign issue = sweep_active;
  assign issue_last = issue && (word + 1'b1 >= count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b0;
      word         <= '0;
      count        <= '0;
      export_words <= '0;
      load_words   <= '0;
      export_zero  <= 1'b0;
      export_sol   <= '0;
      load_half    <= 1'b0;
      leg_end      <= 1'b0;
      restart      <= 1'b0;
    end else if (eng_vnu_sweep.start) begin
      sweep_active <= 1'b1;
      word <= '0;
      count        <= (eng_vnu_sweep.export_words > eng_vnu_sweep.load_words) ?
          eng_vnu_sweep.export_words : eng_vnu_sweep.load_words;
      export_words <= eng_vnu_sweep.export_words;
      load_words <= eng_vnu_sweep.load_words;
      export_zero <= eng_vnu_sweep.export_zero;
      export_sol <= eng_vnu_sweep.export_sol;
      load_half <= eng_vnu_sweep.load_half;
      leg_end <= HasRelay && eng_vnu_sweep.leg_end;
      restart <= HasRelay && eng_vnu_sweep.leg_end && eng_vnu_sweep.restart;
    end else if (issue) begin
      word <= word + 1'b1;
      if (issue_last) sweep_active <= 1'b0;
    end
  end

  // READ STAGE
  // A leg-end sweep reads the window's own priors beside its posteriors.
  logic do_export;
  logic do_load;

  assign do_export = issue && (word < export_words);
  assign do_load = issue && (word < load_words);

  assign sweep_rd_en = do_export && !export_zero;
  assign sweep_rd_word = word[WordW-1:0];
  assign vnu_pg_rd_en = do_load;
  assign vnu_pg_rd_half = load_half;
  assign vnu_pg_rd_word = word[WordW-1:0];

  // DATA STAGE
  logic             valid_s1;
  logic             last_s1;
  logic             export_s1;
  logic             zero_s1;
  logic             load_s1;
  logic             write_s1;
  logic [WordW-1:0] word_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      last_s1   <= 1'b0;
      export_s1 <= 1'b0;
      zero_s1   <= 1'b0;
      load_s1   <= 1'b0;
      write_s1  <= 1'b0;
    end else begin
      valid_s1  <= issue;
      last_s1   <= issue_last;
      export_s1 <= do_export;
      zero_s1   <= export_zero;
      load_s1   <= do_load;
      write_s1  <= do_load && (!leg_end || restart);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) word_s1 <= word[WordW-1:0];
  end

  // EXPORT STAGE
  logic                valid_s2;
  logic                last_s2;
  logic                export_s2;
  logic                weigh_s2;
  logic [   WordW-1:0] word_s2;
  logic [NumBanks-1:0] signs_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2  <= 1'b0;
      last_s2   <= 1'b0;
      export_s2 <= 1'b0;
      weigh_s2  <= 1'b0;
    end else begin
      valid_s2  <= valid_s1;
      last_s2   <= last_s1;
      export_s2 <= export_s1;
      weigh_s2  <= export_s1 && load_s1 && leg_end;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) word_s2 <= word_s1;
    if (export_s1) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        signs_s2[b] <= !zero_s1 && pm_vnu_rd_data[b].post[PostW-1];
      end
    end
  end

  // BANK WRITE
  // P and M are written in the export stage, two cycles after the read. The
  // restart product is registered on the way, because the bank read, the
  // product, the sum and the saturation do not fit one cycle. The next leg's
  // first record may read the last word in the cycle before its write, so the
  // data stage's write is announced (sweep_wr_next_*) and the VNU forwards the
  // written P to that read. Each word is read once, so neither path ever hands
  // a new value to the sweep itself.
  logic                 write_s2;
  post_t [NumBanks-1:0] memory_s2;
  llr_t  [NumBanks-1:0] prior_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_s2 <= 1'b0;
    else write_s2 <= write_s1;
  end

  // Free-running: the product is zero outside a restart sweep, and the prior
  // read data holds between reads.
  always_ff @(posedge clk) begin
    prior_s2 <= pg_vnu_rd_prior;
  end

  if (HasRelay) begin : g_restart
    // g = floor(gamma * P / 32) of the new leg's gamma and the P the last leg ended with
    always_ff @(posedge clk) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        logic signed [ProductW-1:0] product;
        product = ProductW'(legs_sweep_gamma[b]) * ProductW'(pm_vnu_rd_data[b].post);
        memory_s2[b] <= restart ? post_t'(product >>> GammaFrac) : '0;
      end
    end
  end else begin : g_no_restart
    logic unused_gamma;

    assign unused_gamma = ^legs_sweep_gamma;
    assign memory_s2 = '0;
  end

  assign sweep_wr_en = write_s2;
  assign sweep_wr_word = word_s2;
  assign sweep_wr_next_en = write_s1;
  assign sweep_wr_next_word = word_s1;
  assign sweep_wr_memory = memory_s2;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic signed [SumW-1:0] sum;
      sum = SumW'(prior_s2[b]) + SumW'(memory_s2[b]);
      sweep_wr_data[b].post = sat_post(16'(sum));
      sweep_wr_data[b].tag = 1'b0;
    end
  end

  assign vnu_sol_wr_en = export_s2;
  assign vnu_sol_wr_spare = leg_end;
  assign vnu_sol_wr_buf = export_sol;
  assign vnu_sol_wr_word = word_s2;
  assign vnu_sol_wr_bits = signs_s2;

  assign vnu_eng_sweep.done = valid_s2 && last_s2;

  // SOLUTION WEIGHT
  // Sum of the priors whose decision is 1. The masked priors are registered
  // beside the export signs, then summed in balanced trees: groups of eight,
  // the sixteen groups, and the running total.
  logic                      weight_valid;
  logic signed [WeightW-1:0] weight;

  if (HasRelay) begin : g_weight
    typedef logic signed [GroupSumW-1:0] group_sum_t;
    typedef logic signed [WordSumW-1:0] word_sum_t;

    logic       [Groups-1:0]                 weigh_s1;  // one copy per group
    llr_t       [Groups-1:0][GroupLanes-1:0] masked_s2;
    logic                                    weigh_s3;
    logic                                    first_s3;
    logic                                    last_s3;
    group_sum_t [Groups-1:0]                 group_s3;
    logic                                    weigh_s4;
    logic                                    first_s4;
    logic                                    last_s4;
    word_sum_t                               word_s4;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weigh_s1             <= '0;
        weigh_s3             <= 1'b0;
        first_s3             <= 1'b0;
        last_s3              <= 1'b0;
        weigh_s4             <= 1'b0;
        first_s4             <= 1'b0;
        last_s4              <= 1'b0;
        weight_valid         <= 1'b0;
      end else begin
        weigh_s1             <= {Groups{do_export && do_load && leg_end && !export_zero}};
        weigh_s3             <= weigh_s2;
        first_s3             <= weigh_s2 && (word_s2 == '0);
        last_s3              <= weigh_s2 && last_s2;
        weigh_s4             <= weigh_s3;
        first_s4             <= first_s3;
        last_s4              <= last_s3;
        weight_valid         <= last_s4;
      end
    end

    // Masked priors
    // The tree registers load in every cycle and carry no reset. Outside a
    // leg-end sweep the masked priors are zero, so the tree holds still
    // without an enable, and no wide enable net sits on the adder paths.
    always_ff @(posedge clk) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        for (int unsigned i = 0; i < GroupLanes; i++) begin
          masked_s2[g][i] <= (weigh_s1[g] && pm_vnu_rd_data[g*GroupLanes+i].post[PostW-1]) ?
              pg_vnu_rd_prior[g*GroupLanes+i] : '0;
        end
      end
    end

    // Group sums
    always_ff @(posedge clk) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        group_s3[g] <= ((GroupSumW'(masked_s2[g][0]) + GroupSumW'(masked_s2[g][1])) +
                        (GroupSumW'(masked_s2[g][2]) + GroupSumW'(masked_s2[g][3]))) +
                       ((GroupSumW'(masked_s2[g][4]) + GroupSumW'(masked_s2[g][5])) +
                        (GroupSumW'(masked_s2[g][6]) + GroupSumW'(masked_s2[g][7])));
      end
    end

    // Word sum
    always_ff @(posedge clk) begin
      word_sum_t pair_sum [Groups/2];
      word_sum_t quad_sum [Groups/4];
      word_sum_t octet_sum[Groups/8];
      for (int unsigned p = 0; p < Groups / 2; p++) begin
        pair_sum[p] = WordSumW'(group_s3[2*p]) + WordSumW'(group_s3[2*p+1]);
      end
      for (int unsigned q = 0; q < Groups / 4; q++) begin
        quad_sum[q] = pair_sum[2*q] + pair_sum[2*q+1];
      end
      for (int unsigned o = 0; o < Groups / 8; o++) begin
        octet_sum[o] = quad_sum[2*o] + quad_sum[2*o+1];
      end
      word_s4 <= octet_sum[0] + octet_sum[1];
    end

    // Running total
    // The total restarts at word 0 and holds after the last word until the
    // next leg-end sweep, because the next sweep may start before it is taken.
    // The restart selects after the adder, so the first flag stays off the
    // carry chain.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight <= '0;
      end else if (weigh_s4) begin
        weight <= first_s4 ? WeightW'(word_s4) : weight + WeightW'(word_s4);
      end
    end
  end else begin : g_no_weight
    logic unused_weigh;

    assign unused_weigh = weigh_s2;
    assign weight = '0;
    assign weight_valid = 1'b0;
  end

  assign vnu_eng_sweep.weight_valid = weight_valid;
  assign vnu_eng_sweep.weight = weight;

  // POST-PROCESSOR STEPS
  // The tag clear, the index walks and the flip write own the bank ports while
  // the pipeline is empty. Each has its own state, and the engine control
  // starts one at a time.
  logic             clear_active;
  logic             walk_active;
  logic             flip_active;
  logic [WordW:0]   osd_words;
  logic             mark_parity;
  logic             walk_gen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osd_words   <= '0;
      mark_parity <= 1'b0;
      walk_gen    <= 1'b0;
    end else if (eng_vnu_osd.clear_start || eng_vnu_osd.walk_start) begin
      osd_words   <= eng_vnu_sweep.export_words;
      mark_parity <= eng_vnu_osd.mark_parity;
      walk_gen    <= eng_vnu_osd.walk_gen;
    end
  end

  // TAG CLEAR
  // Every slot of the window's words is written back with the tag opposite to
  // the mark parity, one word a cycle, so that slots that no record names read
  // as unmarked in the walks.
  logic [WordW:0]   clear_word;
  logic             clear_issue;
  logic             clear_last;
  logic             clear_wr;
  logic             clear_wr_last;
  logic             clear_done;
  logic [WordW-1:0] clear_wr_word;

  assign clear_issue = clear_active && (clear_word < osd_words);
  assign clear_last  = clear_active && (clear_word + 1'b1 >= osd_words);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active       <= 1'b0;
      clear_word         <= '0;
      clear_wr           <= 1'b0;
      clear_wr_last      <= 1'b0;
      clear_done         <= 1'b0;
    end else begin
      if (eng_vnu_osd.clear_start) begin
        clear_active <= 1'b1;
        clear_word   <= '0;
      end else if (clear_active) begin
        clear_word <= clear_word + 1'b1;
        if (clear_last) clear_active <= 1'b0;
      end
      clear_wr      <= clear_issue;
      clear_wr_last <= clear_last;
      clear_done    <= clear_wr_last;
    end
  end

  assign vnu_eng_osd.clear_done = clear_done;

  always_ff @(posedge clk) begin
    if (clear_issue) clear_wr_word <= clear_word[WordW-1:0];
  end

  // INDEX WALK, READS
  // Words are read one a cycle ahead of the scan. A word with matching slots
  // that arrives while the scan still holds the word before is dropped and
  // read again, so the read side needs no stall path from the read data.
  logic [WordW:0]      walk_rd_word;
  logic                walk_rd_issue;
  logic                walk_stop;  // a slot past index 127 was found
  logic                data_valid;
  logic [WordW-1:0]    data_word;
  logic [NumBanks-1:0] data_match;
  logic                data_any;
  logic                data_take;
  logic                data_drop;
  logic [NumBanks-1:0] hold_mask;
  logic [ScanGroups-1:0] hold_groups;  // groups of hold_mask with a bank set
  logic                hold_empty;
  logic                walk_end;

  assign walk_rd_issue = walk_active && !walk_stop && (walk_rd_word < osd_words);

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      data_match[b] = (pm_vnu_rd_data[b].tag == mark_parity)
          && (pm_vnu_rd_data[b].post[PostW-2] == walk_gen);
    end
  end

  assign data_any   = |data_match;
  assign hold_empty = !(|hold_groups);
  assign data_take  = data_valid && data_any && hold_empty && !walk_stop;
  assign data_drop  = data_valid && data_any && !hold_empty && !walk_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_rd_word <= '0;
      data_valid   <= 1'b0;
    end else if (eng_vnu_osd.walk_start) begin
      walk_rd_word <= '0;
      data_valid   <= 1'b0;
    end else begin
      if (data_drop) begin
        walk_rd_word <= {1'b0, data_word};
      end else if (walk_rd_issue) begin
        walk_rd_word <= walk_rd_word + 1'b1;
      end
      data_valid <= walk_rd_issue && !data_drop && !walk_end;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_rd_issue) data_word <= walk_rd_word[WordW-1:0];
  end

  // INDEX WALK, SCAN
  // One matching slot a cycle, lowest bank first. The index goes into the slot
  // in the next cycle, and the column leaves the cycle after.
  // The lowest bank is found in two levels, the lowest group from a register of
  // the groups that hold a bank and the lowest bank within each group, because
  // synthesis built one priority over all 128 banks as a chain.
  logic [ScanGroups-1:0][GroupBanks-1:0] hold_local;  // lowest bank of each group
  logic [ScanGroups-1:0]           hold_many;  // the group holds two banks or more
  logic [ScanGroups-1:0]           group_first;
  logic [ScanGroups-1:0]           match_groups;
  logic [NumBanks-1:0]             hold_first;
  logic [WordW-1:0]                hold_word;
  osd_word_t [NumBanks-1:0]        hold_data;
  logic [OsdColW:0]                walk_count;
  logic                            scan_valid;
  logic                            scan_overflow;
  logic                            index_valid;
  logic [NumBanks-1:0]             index_bank;
  logic [WordW-1:0]                index_word;
  logic [OsdColW-1:0]              index_value;

  function automatic logic [GroupBanks-1:0] lowest_bank(input logic [GroupBanks-1:0] banks);
    logic [GroupBanks-1:0] below;
    below = banks << 1;
    for (int unsigned step = 1; step < GroupBanks; step = step * 2) begin
      below = below | (below << step);
    end
    return banks & ~below;
  endfunction

  always_comb begin
    group_first = hold_groups & ~(hold_groups - 1'b1);
    for (int unsigned g = 0; g < ScanGroups; g++) begin
      hold_local[g]   = lowest_bank(hold_mask[g*GroupBanks+:GroupBanks]);
      hold_many[g]    = |(hold_mask[g*GroupBanks+:GroupBanks] & ~hold_local[g]);
      match_groups[g] = |data_match[g*GroupBanks+:GroupBanks];
      hold_first[g*GroupBanks+:GroupBanks] = group_first[g] ? hold_local[g] : '0;
    end
  end

  assign scan_valid    = walk_active && !walk_stop && !hold_empty && (walk_count < (OsdColW + 1)'(OsdCols));
  assign scan_overflow = walk_active && !walk_stop && !hold_empty && (walk_count >= (OsdColW + 1)'(OsdCols));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_mask   <= '0;
      hold_groups <= '0;
      walk_count  <= '0;
      walk_stop   <= 1'b0;
      index_valid <= 1'b0;
    end else begin
      if (eng_vnu_osd.walk_start) begin
        hold_mask   <= '0;
        hold_groups <= '0;
        walk_count  <= osd_vnu_col_count;
        walk_stop   <= 1'b0;
      end else begin
        if (data_take) begin
          hold_mask   <= data_match;
          hold_groups <= match_groups;
        end else if (scan_valid) begin
          hold_mask   <= hold_mask & ~hold_first;
          hold_groups <= (hold_groups & ~group_first) | (group_first & hold_many);
        end else if (walk_stop || walk_end) begin
          hold_mask   <= '0;
          hold_groups <= '0;
        end
        if (scan_valid) walk_count <= walk_count + 1'b1;
        if (scan_overflow) walk_stop <= 1'b1;
      end
      index_valid <= scan_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (data_take) begin
      hold_word <= data_word;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        hold_data[b] <= osd_word_t'(pm_vnu_rd_data[b].post);
      end
    end
    if (scan_valid) begin
      index_bank  <= hold_first;
      index_word  <= hold_word;
      index_value <= walk_count[OsdColW-1:0];
    end
  end

  // INDEX WALK, COLUMN OUT
  // The held word stays until the scan has emptied it, so the index stage can
  // still read it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vnu_osd_col_valid <= 1'b0;
    else vnu_osd_col_valid <= index_valid;
  end

  always_ff @(posedge clk) begin
    if (index_valid) begin
      osd_col_t column;
      column = '0;
      column.word = index_word;
      // index_bank is one-hot, so the fields are ORed rather than picked in bank order, which
      // synthesis built as a chain through all 128 banks
      for (int unsigned b = 0; b < NumBanks; b++) begin
        column.bank = column.bank | (BankW'(b) & {BankW{index_bank[b]}});
        column.sign = column.sign | (hold_data[b].sign & index_bank[b]);
        column.gen  = column.gen | (hold_data[b].gen & index_bank[b]);
        column.rel  = column.rel | (hold_data[b].rel_idx & {$bits(column.rel){index_bank[b]}});
      end
      vnu_osd_col <= column;
    end
  end

  // INDEX WALK, END
  logic walk_done;
  logic walk_overflow;

  assign walk_end = walk_active && !index_valid && (walk_stop ||
      (!walk_rd_issue && !data_valid && hold_empty));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active   <= 1'b0;
      walk_done     <= 1'b0;
      walk_overflow <= 1'b0;
    end else begin
      if (eng_vnu_osd.walk_start) walk_active <= 1'b1;
      else if (walk_end) walk_active <= 1'b0;
      walk_done     <= walk_end;
      walk_overflow <= walk_end && walk_stop;
    end
  end

  assign vnu_eng_osd.walk_done = walk_done;
  assign vnu_eng_osd.walk_overflow = walk_overflow;

  // FLIP WRITE
  // Each column is read in its cycle and written back one cycle later with the
  // sign inverted. Columns are distinct slots, so a read never meets the write
  // of an earlier column.
  logic                flip_take;
  logic                flip_wr;
  logic [NumBanks-1:0] flip_wr_bank;
  logic [WordW-1:0]    flip_wr_word;

  assign flip_take = (flip_active || eng_vnu_osd.flip_start) && osd_vnu_flip_valid;

  // The word is read back, so the column's own fields are not needed.
  logic unused_flip;

  assign unused_flip = ^{osd_vnu_flip.sign, osd_vnu_flip.gen, osd_vnu_flip.rel};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_active <= 1'b0;
      flip_wr     <= 1'b0;
    end else begin
      if (eng_vnu_osd.flip_start) flip_active <= 1'b1;
      else if (eng_vnu_sweep.start || eng_vnu_osd.clear_start || eng_vnu_osd.walk_start)
        flip_active <= 1'b0;
      flip_wr <= flip_take;
    end
  end

  always_ff @(posedge clk) begin
    if (flip_take) begin
      flip_wr_word <= osd_vnu_flip.word;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        flip_wr_bank[b] <= osd_vnu_flip.bank == BankW'(b);
      end
    end
  end

  // BANK PORTS OF THE STEPS
  assign osd_active = clear_active || walk_active || flip_take;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      osd_rd_en[b] = clear_issue || walk_rd_issue || (flip_take && (osd_vnu_flip.bank == BankW'(b)));
    end
    if (flip_take) osd_rd_word = osd_vnu_flip.word;
    else if (walk_active) osd_rd_word = walk_rd_word[WordW-1:0];
    else osd_rd_word = clear_word[WordW-1:0];
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      osd_wr_en[b] = clear_wr || (index_valid && index_bank[b]) || (flip_wr && flip_wr_bank[b]);
      if (clear_wr) begin
        osd_wr_data[b].post = pm_vnu_rd_data[b].post;
        osd_wr_data[b].tag  = !mark_parity;
      end else if (index_valid) begin
        osd_wr_data[b].post = post_t'({hold_data[b].sign, hold_data[b].gen, 1'b0, index_value});
        osd_wr_data[b].tag  = mark_parity;
      end else begin
        osd_wr_data[b].post = {!pm_vnu_rd_data[b].post[PostW-1], pm_vnu_rd_data[b].post[PostW-2:0]};
        osd_wr_data[b].tag  = pm_vnu_rd_data[b].tag;
      end
    end
    if (clear_wr) osd_wr_word = clear_wr_word;
    else if (index_valid) osd_wr_word = index_word;
    else osd_wr_word = flip_wr_word;
  end

endmodule
