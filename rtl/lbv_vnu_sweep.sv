// Window sweep: exports hard decisions, loads priors, and at a leg end weighs the solution and restarts.
module lbv_vnu_sweep
  import lbv_pkg::*;
#(
    parameter bit HasRelay = 1'b1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       eng_vnu_sweep_start,
    input  logic                       eng_vnu_sweep_leg_end,
    input  logic                       eng_vnu_sweep_restart,
    input  logic        [     WordW:0] eng_vnu_export_words,
    input  logic                       eng_vnu_export_zero,
    input  logic        [         1:0] eng_vnu_export_sol,
    input  logic        [     WordW:0] eng_vnu_load_words,
    input  logic                       eng_vnu_load_half,
    input  gamma_t      [NumBanks-1:0] legs_sweep_gamma,
    output logic                       vnu_eng_sweep_done,
    output logic                       vnu_eng_weight_valid,
    output logic signed [ WeightW-1:0] vnu_eng_weight,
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
    output post_word_t  [NumBanks-1:0] sweep_wr_data,
    output post_t       [NumBanks-1:0] sweep_wr_memory
);

  localparam int unsigned ProductW = GammaW + PostW;
  localparam int unsigned SumW = PostW + 2;
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned Groups = NumBanks / GroupLanes;  // 16
  localparam int unsigned GroupSumW = LlrW + $clog2(GroupLanes);  // 11
  localparam int unsigned WordSumW = GroupSumW + $clog2(Groups);  // 15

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
    end else if (eng_vnu_sweep_start) begin
      sweep_active <= 1'b1;
      word <= '0;
      count        <= (eng_vnu_export_words > eng_vnu_load_words) ?
          eng_vnu_export_words : eng_vnu_load_words;
      export_words <= eng_vnu_export_words;
      load_words <= eng_vnu_load_words;
      export_zero <= eng_vnu_export_zero;
      export_sol <= eng_vnu_export_sol;
      load_half <= eng_vnu_load_half;
      leg_end <= HasRelay && eng_vnu_sweep_leg_end;
      restart <= HasRelay && eng_vnu_sweep_leg_end && eng_vnu_sweep_restart;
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
  // first record reads its banks in the cycle of the last write and takes it
  // through the forwarding path. Each word is read once, so the forwarding path
  // never hands a new value to the sweep itself.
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

  assign vnu_eng_sweep_done = valid_s2 && last_s2;

  // SOLUTION WEIGHT
  // Sum of the priors whose decision is 1. The masked priors are registered
  // beside the export signs, then summed in balanced trees: groups of eight,
  // the sixteen groups, and the running total.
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
        vnu_eng_weight_valid <= 1'b0;
      end else begin
        weigh_s1             <= {Groups{do_export && do_load && leg_end && !export_zero}};
        weigh_s3             <= weigh_s2;
        first_s3             <= weigh_s2 && (word_s2 == '0);
        last_s3              <= weigh_s2 && last_s2;
        weigh_s4             <= weigh_s3;
        first_s4             <= first_s3;
        last_s4              <= last_s3;
        vnu_eng_weight_valid <= last_s4;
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
        vnu_eng_weight <= '0;
      end else if (weigh_s4) begin
        vnu_eng_weight <= first_s4 ? WeightW'(word_s4) : vnu_eng_weight + WeightW'(word_s4);
      end
    end
  end else begin : g_no_weight
    logic unused_weigh;

    assign unused_weigh = weigh_s2;
    assign vnu_eng_weight = '0;
    assign vnu_eng_weight_valid = 1'b0;
  end

endmodule
