// Check-node processor: one 16-lane row or two 8-lane rows per cycle, layered min-sum update.
module lbv_cnp
  import lbv_pkg::*;
#(
    parameter int unsigned CsWords = 512
) (
    input logic clk,
    input logic rst_n,

    input logic [AlphaW-1:0] regs_cnp_alpha,
    input logic [ BetaW-1:0] regs_cnp_beta,

    input logic     gs_cnp_valid,
    input cnp_ctl_t gs_cnp_ctl,
    input logic     gs_cnp_first_iter,
    input osd_pass_e gs_cnp_pass,

    input lane_rd_t [CnpLanes-1:0] rdn_cnp_lane,

    output logic                       cnp_vnu_valid,
    output post_t       [CnpLanes-1:0] cnp_vnu_q,
    output llr_t        [CnpLanes-1:0] cnp_vnu_r,
    output logic        [CnpLanes-1:0] cnp_vnu_lane_valid,
    output logic        [CnpLanes-1:0] cnp_vnu_sign,
    output logic        [CnpLanes-1:0] cnp_vnu_row_flag,
    output seg_result_t [         1:0] cnp_conv_seg
);

  // PIPELINE POSITIONS (cycles after issue)
  localparam int unsigned StageRead = 4;  // check-state read address
  localparam int unsigned StageLanes = 6;  // lanes arrive
  localparam int unsigned StageOut = 14;  // outputs and check-state write
  localparam int unsigned StageLast = StageOut - 1;

  localparam int unsigned CsAddrW = (CsWords > 1) ? $clog2(CsWords) : 1;
  localparam int unsigned LaneW = $clog2(CnpLanes);
  localparam int unsigned SegIdxW = $clog2(SegLanes);
  localparam int unsigned ProductW = AlphaW + MagW;
  localparam int unsigned ScaledW = ProductW - AlphaFrac;
  localparam mag_t MagMax = mag_t'(LlrMax);
  localparam logic signed [ScaledW+1:0] OffsetMax = (ScaledW + 2)'(LlrMax);

  if (StageOut - StageLanes != LatCnp) begin : g_latency_check
    $error("lbv_cnp pipeline does not match LatCnp");
  end

  // CHECK-STATE WORD
  typedef struct packed {
    logic                 syn;
    logic [MaxRowDeg-1:0] sign;  // by lane position, first record in the low half
    logic [EdgeW-1:0]     idx;
    mag_t                 n2;
    mag_t                 n1;
  } cs_row_t;

  typedef struct packed {
    logic                syn;
    logic [SegLanes-1:0] sign;
    logic [SegIdxW-1:0]  idx;
    mag_t                n2;
    mag_t                n1;
  } cs_short_t;

  typedef union packed {
    cs_row_t row;
    cs_short_t [1:0] half;
  } cs_word_t;

  localparam int unsigned CsHalfW = $bits(cs_short_t);

  // PIPELINE TYPES
  typedef struct packed {
    osd_pass_e pass;
    logic      first_iter;
    cnp_ctl_t  ctl;
  } rec_ctl_t;

  typedef struct packed {
    logic valid;
    logic sign_stored;  // the mark in a pass
    logic in_row;  // a valid lane of a valid row
    post_t q;
  } lane_q_t;

  typedef struct packed {
    mag_t             min1;
    mag_t             min2;
    logic [EdgeW-1:0] idx;   // record of the row, then lane
  } min_node_t;

  typedef struct packed {
    min_node_t node;
    logic      sign_par;
    logic      stored_par;
    logic      reads_gen0;  // a marked lane of generation 0
  } row_part_t;

  typedef struct packed {
    logic [ScaledW-1:0] min1;
    logic [ScaledW-1:0] min2;
  } scaled_t;

  // ARITHMETIC
  function automatic min_node_t merge_nodes(input min_node_t low, input min_node_t high);
    min_node_t merged;
    if (high.min1 < low.min1) begin
      merged.min1 = high.min1;
      merged.idx  = high.idx;
      merged.min2 = (low.min1 < high.min2) ? low.min1 : high.min2;
    end else begin
      merged.min1 = low.min1;
      merged.idx  = low.idx;
      merged.min2 = (high.min1 < low.min2) ? high.min1 : low.min2;
    end
    return merged;
  endfunction

  function automatic logic [ScaledW-1:0] scale(input mag_t magnitude,
                                               input logic [AlphaW-1:0] alpha);
    return ScaledW'((ProductW'(alpha) * ProductW'(magnitude)) >> AlphaFrac);
  endfunction

  // Both signs of the offset result are formed in parallel to keep the negate off the last stage.
  function automatic llr_t offset_pos(input logic [ScaledW-1:0] scaled,
                                      input logic [BetaW-1:0] beta);
    logic signed [ScaledW+1:0] value;
    value = $signed({2'b00, scaled}) - $signed((ScaledW + 2)'(beta));
    if (value < 0) return '0;
    if (value > OffsetMax) return llr_t'(LlrMax);
    return llr_t'(value);
  endfunction

  function automatic llr_t offset_neg(input logic [ScaledW-1:0] scaled,
                                      input logic [BetaW-1:0] beta);
    logic signed [ScaledW+1:0] value;
    value = $signed((ScaledW + 2)'(beta)) - $signed({2'b00, scaled});
    if (value > 0) return '0;
    if (value < -OffsetMax) return llr_t'(-LlrMax);
    return llr_t'(value);
  endfunction

  function automatic logic first_of_two(input cnp_ctl_t ctl);
    return !ctl.pair && ctl.seg[0].valid && ctl.seg[0].first && !ctl.seg[0].last;
  endfunction

  function automatic logic second_of_two(input cnp_ctl_t ctl);
    return !ctl.pair && ctl.seg[0].valid && !ctl.seg[0].first;
  endfunction

  function automatic logic lane_in_row(input cnp_ctl_t ctl, input int unsigned lane);
    return ctl.pair ? ctl.seg[lane/SegLanes].valid : ctl.seg[0].valid;
  endfunction

  // CONTROL PIPELINE
  logic     [StageLast:1] stage_valid;
  rec_ctl_t               stage_ctl   [         StageLast:1];
  logic     [        1:0] stage_syn   [StageLast:StageLanes];  // syndrome bit per half

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[StageLast-1:1], gs_cnp_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (gs_cnp_valid) begin
      stage_ctl[1] <= '{pass: gs_cnp_pass, first_iter: gs_cnp_first_iter, ctl: gs_cnp_ctl};
    end
    for (int k = 2; k <= StageLast; k++) begin
      if (stage_valid[k-1]) begin
        stage_ctl[k] <= stage_ctl[k-1];
      end
    end
  end

  // CHECK-STATE RAM
  logic [1:0]              cs_rd_en_t4;
  logic [1:0][CsAddrW-1:0] cs_rd_addr_t4;
  logic [1:0][CsHalfW-1:0] cs_rd_data_t5;
  logic [1:0]              cs_wr_en_t14;
  logic [1:0][CsAddrW-1:0] cs_wr_addr_t14;
  logic [1:0][CsHalfW-1:0] cs_wr_data_t14;

  // The read waits until the cycle before the lanes, which also keeps it well clear of the
  // previous iteration's write of the same row.
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      if (stage_ctl[StageRead].ctl.pair) begin
        cs_rd_en_t4[h]   = stage_ctl[StageRead].ctl.seg[h].valid;
        cs_rd_addr_t4[h] = CsAddrW'(stage_ctl[StageRead].ctl.seg[h].slot);
      end else begin
        cs_rd_en_t4[h]   = stage_ctl[StageRead].ctl.seg[0].valid;
        cs_rd_addr_t4[h] = CsAddrW'(stage_ctl[StageRead].ctl.seg[0].slot);
      end
      cs_rd_en_t4[h] = cs_rd_en_t4[h] && stage_valid[StageRead] && !stage_ctl[StageRead].first_iter;
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_cs_ram
    lbv_ram_1r1w #(
        .Depth(CsWords),
        .Width(CsHalfW)
    ) u_cs_ram (
        .clk    (clk),
        .wr_en  (cs_wr_en_t14[h]),
        .wr_addr(cs_wr_addr_t14[h]),
        .wr_data(cs_wr_data_t14[h]),
        .rd_en  (cs_rd_en_t4[h]),
        .rd_addr(cs_rd_addr_t4[h]),
        .rd_data(cs_rd_data_t5[h])
    );
  end

  // OLD MESSAGES
  cs_word_t                cs_word_t5;
  cnp_ctl_t                ctl_t5;
  logic     [         1:0] half_flip_t5;
  logic                    row_flip_t5;
  logic     [         1:0] syn_t5;
  llr_t     [CnpLanes-1:0] r_old_t5;
  llr_t     [CnpLanes-1:0] r_old_t6;

  assign cs_word_t5 = cs_rd_data_t5;
  assign ctl_t5 = stage_ctl[5].ctl;

  // The syndrome bit comes from the record in every iteration, not from the check state. A row
  // of no edges names no column, so no hold keeps its read behind the write of its previous
  // issue, and the stored bit could be another window's.
  always_comb begin
    row_flip_t5 = cs_word_t5.row.syn ^ (^cs_word_t5.row.sign);
    for (int h = 0; h < 2; h++) begin
      half_flip_t5[h] = cs_word_t5.half[h].syn ^ (^cs_word_t5.half[h].sign);
      syn_t5[h] = ctl_t5.seg[h].syn;
    end

    for (int lane = 0; lane < CnpLanes; lane++) begin
      int unsigned             h;
      logic        [EdgeW-1:0] edge_idx;
      mag_t                    magnitude;
      logic                    negative;
      h = lane / SegLanes;
      edge_idx = {second_of_two(ctl_t5), LaneW'(lane)};
      if (ctl_t5.pair) begin
        if (SegIdxW'(lane) == cs_word_t5.half[h].idx) begin
          magnitude = cs_word_t5.half[h].n2;
        end else begin
          magnitude = cs_word_t5.half[h].n1;
        end
        negative = half_flip_t5[h] ^ cs_word_t5.half[h].sign[lane%SegLanes];
      end else begin
        magnitude = (edge_idx == cs_word_t5.row.idx) ? cs_word_t5.row.n2 : cs_word_t5.row.n1;
        negative  = row_flip_t5 ^ cs_word_t5.row.sign[edge_idx];
      end
      if (stage_ctl[5].first_iter || !lane_in_row(ctl_t5, lane)) begin
        r_old_t5[lane] = '0;
      end else begin
        r_old_t5[lane] = negative ? -llr_t'({1'b0, magnitude}) : llr_t'({1'b0, magnitude});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      r_old_t6 <= r_old_t5;
      stage_syn[StageLanes] <= syn_t5;
    end
    for (int k = StageLanes + 1; k <= StageLast; k++) begin
      if (stage_valid[k-1]) begin
        stage_syn[k] <= stage_syn[k-1];
      end
    end
  end

  // Q AND ITS DELAY LINE
  lane_q_t [CnpLanes-1:0] lane_t6;
  lane_q_t [CnpLanes-1:0] lane_pipe[StageLast:StageLanes+1];

  always_comb begin
    for (int lane = 0; lane < CnpLanes; lane++) begin
      logic  edge_lane;
      post_t p_eff;
      llr_t  r_old;
      edge_lane = rdn_cnp_lane[lane].valid && lane_in_row(stage_ctl[6].ctl, lane);
      p_eff = rdn_cnp_lane[lane].post;
      r_old = edge_lane ? r_old_t6[lane] : '0;
      lane_t6[lane].valid = rdn_cnp_lane[lane].valid;
      lane_t6[lane].sign_stored = rdn_cnp_lane[lane].sign_stored;
      lane_t6[lane].in_row = edge_lane;
      // A pass carries marked words through Q, and their bits must survive the saturation.
      if (stage_ctl[6].pass != PassNone) begin
        lane_t6[lane].q = p_eff;
      end else begin
        lane_t6[lane].q = sat_post(16'(p_eff) - 16'(r_old));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      lane_pipe[StageLanes+1] <= lane_t6;
    end
    for (int k = StageLanes + 2; k <= StageLast; k++) begin
      if (stage_valid[k-1]) begin
        lane_pipe[k] <= lane_pipe[k-1];
      end
    end
  end

  // MAGNITUDES AND PARITIES
  mag_t [CnpLanes-1:0] mag_t7;
  mag_t [CnpLanes-1:0] mag_t8;
  logic [         1:0] sign_par_t7;
  logic [         1:0] stored_par_t7;
  logic [         1:0] gen0_t7;
  logic [         1:0] sign_par_t8;
  logic [         1:0] stored_par_t8;
  logic [         1:0] gen0_t8;

  // In a pass the row parity comes from the posterior signs, because the stored sign field
  // holds the mark.
  always_comb begin
    sign_par_t7   = '0;
    stored_par_t7 = '0;
    gen0_t7       = '0;
    for (int lane = 0; lane < CnpLanes; lane++) begin
      llr_t q_llr;
      logic stored;
      logic gen;
      q_llr = sat_llr(16'(lane_pipe[7][lane].q));
      gen = lane_pipe[7][lane].q[PostW-2];  // osd_word_t.gen of a marked word
      stored = (stage_ctl[7].pass != PassNone) ? lane_pipe[7][lane].q[PostW-1]
          : lane_pipe[7][lane].sign_stored;
      if (!lane_pipe[7][lane].in_row) begin
        // Idle lanes enter the tree at the top value, which also gives min2 = 127 for one edge.
        mag_t7[lane] = MagMax;
      end else if (q_llr[LlrW-1]) begin
        mag_t7[lane] = MagW'(-q_llr);
      end else begin
        mag_t7[lane] = MagW'(q_llr);
      end
      sign_par_t7[lane/SegLanes] ^= lane_pipe[7][lane].in_row && lane_pipe[7][lane].q[PostW-1];
      stored_par_t7[lane/SegLanes] ^= lane_pipe[7][lane].in_row && stored;
      gen0_t7[lane/SegLanes] |= lane_pipe[7][lane].in_row && lane_pipe[7][lane].sign_stored
          && !gen;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      mag_t8        <= mag_t7;
      sign_par_t8   <= sign_par_t7;
      stored_par_t8 <= stored_par_t7;
      gen0_t8       <= gen0_t7;
    end
  end

  // MIN TREE, LANE PAIRS AND QUADS
  min_node_t [CnpLanes/2-1:0] pair_node_t8;
  min_node_t [CnpLanes/4-1:0] quad_node_t8;
  min_node_t [CnpLanes/4-1:0] quad_node_t9;
  logic      [           1:0] sign_par_t9;
  logic      [           1:0] stored_par_t9;
  logic      [           1:0] gen0_t9;

  always_comb begin
    for (int i = 0; i < CnpLanes / 2; i++) begin
      min_node_t low;
      min_node_t high;
      low.min1 = mag_t8[2*i];
      low.min2 = MagMax;
      low.idx = {second_of_two(stage_ctl[8].ctl), LaneW'(2 * i)};
      high.min1 = mag_t8[2*i+1];
      high.min2 = MagMax;
      high.idx = {second_of_two(stage_ctl[8].ctl), LaneW'(2 * i + 1)};
      pair_node_t8[i] = merge_nodes(low, high);
    end
    for (int i = 0; i < CnpLanes / 4; i++) begin
      quad_node_t8[i] = merge_nodes(pair_node_t8[2*i], pair_node_t8[2*i+1]);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      quad_node_t9  <= quad_node_t8;
      sign_par_t9   <= sign_par_t8;
      stored_par_t9 <= stored_par_t8;
      gen0_t9       <= gen0_t8;
    end
  end

  // MIN TREE, HALVES AND ROW
  min_node_t [1:0] half_node_t9;
  min_node_t       lanes_node_t9;
  row_part_t [1:0] part_t9;
  row_part_t [1:0] part_t10;

  always_comb begin
    half_node_t9[0] = merge_nodes(quad_node_t9[0], quad_node_t9[1]);
    half_node_t9[1] = merge_nodes(quad_node_t9[2], quad_node_t9[3]);
    lanes_node_t9 = merge_nodes(half_node_t9[0], half_node_t9[1]);

    part_t9[1] = '{
        node: half_node_t9[1],
        sign_par: sign_par_t9[1],
        stored_par: stored_par_t9[1],
        reads_gen0: gen0_t9[1]
    };
    if (stage_ctl[9].ctl.pair) begin
      part_t9[0] = '{
          node: half_node_t9[0],
          sign_par: sign_par_t9[0],
          stored_par: stored_par_t9[0],
          reads_gen0: gen0_t9[0]
      };
    end else begin
      part_t9[0] = '{
          node: lanes_node_t9,
          sign_par: ^sign_par_t9,
          stored_par: ^stored_par_t9,
          reads_gen0: |gen0_t9
      };
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[9]) begin
      part_t10 <= part_t9;
    end
  end

  // RECORD MERGE
  // The second record of a 32-edge row merges with the first, which sits one stage ahead.
  row_part_t [1:0] part_t10_merged;
  row_part_t [1:0] part_t11;
  row_part_t [1:0] part_t12;

  always_comb begin
    part_t10_merged = part_t10;
    if (second_of_two(stage_ctl[10].ctl)) begin
      part_t10_merged[0].node = merge_nodes(part_t11[0].node, part_t10[0].node);
      part_t10_merged[0].sign_par = part_t11[0].sign_par ^ part_t10[0].sign_par;
      part_t10_merged[0].stored_par = part_t11[0].stored_par ^ part_t10[0].stored_par;
      part_t10_merged[0].reads_gen0 = part_t11[0].reads_gen0 | part_t10[0].reads_gen0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[10]) begin
      part_t11 <= part_t10_merged;
    end
    if (stage_valid[11]) begin
      part_t12 <= part_t11;
    end
  end

  // NORMALIZATION PRODUCTS
  // The first record of a 32-edge row takes the merged row from the second record, which is
  // one stage behind and has just completed the merge.
  row_part_t [1:0]            row_t12;
  logic      [1:0]            row_syn_t12;
  scaled_t   [1:0]            scaled_t12;
  scaled_t   [1:0]            scaled_t13;
  logic      [1:0]            flip_t12;
  logic      [1:0]            flip_t13;
  logic      [1:0]            satisfied_t12;
  logic      [1:0]            satisfied_t13;
  logic      [1:0]            row_flag_t12;
  logic      [1:0]            row_flag_t13;
  logic      [1:0][EdgeW-1:0] idx_t13;

  always_comb begin
    row_t12 = part_t12;
    row_syn_t12 = stage_syn[12];
    if (first_of_two(stage_ctl[12].ctl)) begin
      row_t12[0] = part_t11[0];
      row_syn_t12[0] = stage_syn[11][0];
    end
    for (int h = 0; h < 2; h++) begin
      scaled_t12[h].min1 = scale(row_t12[h].node.min1, regs_cnp_alpha);
      scaled_t12[h].min2 = scale(row_t12[h].node.min2, regs_cnp_alpha);
      flip_t12[h] = row_syn_t12[h] ^ row_t12[h].sign_par;
      satisfied_t12[h] = !(stage_syn[12][h] ^ part_t12[h].stored_par);
      // In a pass the flip is the row residual, because Q is the posterior.
      if (stage_ctl[12].pass == PassGrow) begin
        row_flag_t12[h] = row_t12[h].reads_gen0;
      end else begin
        row_flag_t12[h] = flip_t12[h];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[12]) begin
      scaled_t13    <= scaled_t12;
      flip_t13      <= flip_t12;
      satisfied_t13 <= satisfied_t12;
      row_flag_t13  <= row_flag_t12;
      idx_t13[0]    <= row_t12[0].node.idx;
      idx_t13[1]    <= row_t12[1].node.idx;
    end
  end

  // NEW MESSAGES
  cnp_ctl_t                   ctl_t13;
  llr_t        [         1:0] n1_pos_t13;
  llr_t        [         1:0] n1_neg_t13;
  llr_t        [         1:0] n2_pos_t13;
  llr_t        [         1:0] n2_neg_t13;
  llr_t        [CnpLanes-1:0] r_new_t13;
  logic        [CnpLanes-1:0] sign_t13;
  logic        [CnpLanes-1:0] sign_t14;
  seg_result_t [         1:0] seg_t13;

  assign ctl_t13 = stage_ctl[StageLast].ctl;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      n1_pos_t13[h] = offset_pos(scaled_t13[h].min1, regs_cnp_beta);
      n1_neg_t13[h] = offset_neg(scaled_t13[h].min1, regs_cnp_beta);
      n2_pos_t13[h] = offset_pos(scaled_t13[h].min2, regs_cnp_beta);
      n2_neg_t13[h] = offset_neg(scaled_t13[h].min2, regs_cnp_beta);
    end

    for (int lane = 0; lane < CnpLanes; lane++) begin
      int unsigned             h;
      logic        [EdgeW-1:0] edge_idx;
      logic                    negative;
      h = ctl_t13.pair ? lane / SegLanes : 0;
      edge_idx = {second_of_two(ctl_t13), LaneW'(lane)};
      sign_t13[lane] = lane_pipe[StageLast][lane].in_row && lane_pipe[StageLast][lane].q[PostW-1];
      negative = flip_t13[h] ^ sign_t13[lane];
      if (!lane_pipe[StageLast][lane].in_row) begin
        r_new_t13[lane] = '0;
      end else if (edge_idx == idx_t13[h]) begin
        r_new_t13[lane] = negative ? n2_neg_t13[h] : n2_pos_t13[h];
      end else begin
        r_new_t13[lane] = negative ? n1_neg_t13[h] : n1_pos_t13[h];
      end
    end

    for (int h = 0; h < 2; h++) begin
      seg_t13[h].valid = stage_valid[StageLast] && ctl_t13.seg[h].valid && ctl_t13.seg[h].last
          && (ctl_t13.pair || h == 0);
      seg_t13[h].satisfied = seg_t13[h].valid && satisfied_t13[h];
      seg_t13[h].last = seg_t13[h].valid;
    end
  end

  // OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnp_vnu_valid      <= 1'b0;
      cnp_vnu_lane_valid <= '0;
      cnp_conv_seg       <= '0;
    end else begin
      cnp_vnu_valid <= stage_valid[StageLast];
      for (int lane = 0; lane < CnpLanes; lane++) begin
        cnp_vnu_lane_valid[lane] <= stage_valid[StageLast] && lane_pipe[StageLast][lane].in_row;
      end
      cnp_conv_seg <= seg_t13;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[StageLast]) begin
      for (int lane = 0; lane < CnpLanes; lane++) begin
        cnp_vnu_q[lane]        <= lane_pipe[StageLast][lane].q;
        cnp_vnu_sign[lane]     <= lane_pipe[StageLast][lane].sign_stored;
        cnp_vnu_row_flag[lane] <= row_flag_t13[ctl_t13.pair ? lane / SegLanes : 0];
      end
      cnp_vnu_r <= r_new_t13;
      sign_t14  <= sign_t13;
    end
  end

  // CHECK-STATE WRITE
  // The first record of a 32-edge row has its signs in the output stage when the second
  // record forms the word.
  cs_word_t                    cs_word_t13;
  logic     [1:0]              cs_wr_en_t13;
  logic     [1:0][CsAddrW-1:0] cs_wr_addr_t13;

  always_comb begin
    if (ctl_t13.pair) begin
      for (int h = 0; h < 2; h++) begin
        cs_word_t13.half[h].syn  = stage_syn[StageLast][h];
        cs_word_t13.half[h].sign = sign_t13[h*SegLanes+:SegLanes];
        cs_word_t13.half[h].idx  = SegIdxW'(idx_t13[h]);
        cs_word_t13.half[h].n2   = MagW'(n2_pos_t13[h]);
        cs_word_t13.half[h].n1   = MagW'(n1_pos_t13[h]);
      end
    end else begin
      cs_word_t13.row.syn = stage_syn[StageLast][0];
      if (second_of_two(ctl_t13)) begin
        cs_word_t13.row.sign = {sign_t13, sign_t14};
      end else begin
        cs_word_t13.row.sign = {CnpLanes'(0), sign_t13};
      end
      cs_word_t13.row.idx = idx_t13[0];
      cs_word_t13.row.n2  = MagW'(n2_pos_t13[0]);
      cs_word_t13.row.n1  = MagW'(n1_pos_t13[0]);
    end
    for (int h = 0; h < 2; h++) begin
      if (ctl_t13.pair) begin
        cs_wr_en_t13[h]   = ctl_t13.seg[h].valid && ctl_t13.seg[h].last;
        cs_wr_addr_t13[h] = CsAddrW'(ctl_t13.seg[h].slot);
      end else begin
        cs_wr_en_t13[h]   = ctl_t13.seg[0].valid && ctl_t13.seg[0].last;
        cs_wr_addr_t13[h] = CsAddrW'(ctl_t13.seg[0].slot);
      end
      cs_wr_en_t13[h] = cs_wr_en_t13[h] && stage_valid[StageLast];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_wr_en_t14 <= '0;
    end else begin
      cs_wr_en_t14 <= cs_wr_en_t13;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[StageLast]) begin
      cs_wr_addr_t14 <= cs_wr_addr_t13;
      cs_wr_data_t14 <= cs_word_t13;
    end
  end

endmodule
