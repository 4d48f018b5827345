// Variable-node update: memory term on the banks, P_new and flips on the lanes, window sweep.
module lbv_vnu
  import lbv_pkg::*;
#(
    parameter int unsigned SlotWords = 160,
    parameter bit          HasRelay  = 1'b1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // table bus
    input  logic                                  regs_all_tbl_valid,
    input  tbl_wr_t                               regs_all_tbl,
    // leg control
    input  logic                                  eng_vnu_leg_load,
    input  logic        [    LegW-1:0]            eng_vnu_leg,
    input  logic                                  eng_vnu_leg_bank,
    output logic        [   IterW-1:0]            vnu_eng_max_iter,
    output logic                                  vnu_eng_parity_event,
    output logic        [        15:0]            vnu_eng_parity_entry,
    // bank reads at t
    input  logic                                  eng_vnu_rd_valid,
    input  bank_addr_t  [NumBanks-1:0]            eng_vnu_rd_bank,
    input  logic                                  eng_vnu_first_iter,
    input  logic                                  eng_vnu_iter_parity,
    input  osd_pass_e                             eng_vnu_pass,
    // memory term result at t+3, bank order
    output lane_rd_t    [NumBanks-1:0]            vnu_rdn_bank,
    // lanes at t+14
    input  logic                                  cnp_vnu_valid,
    input  post_t       [NumLanes-1:0]            cnp_vnu_q,
    input  llr_t        [NumLanes-1:0]            cnp_vnu_r,
    input  logic        [NumLanes-1:0]            cnp_vnu_lane_valid,
    input  logic        [NumLanes-1:0]            cnp_vnu_sign,
    input  logic        [NumLanes-1:0]            cnp_vnu_row_flag,
    input  osd_pass_e                             pipe_vnu_pass_t14,
    // lane results at t+15
    output lane_wr_t    [NumLanes-1:0]            vnu_wnb_lane,
    output logic        [NumLanes-1:0]            vnu_conv_flip,
    // bank write at t+19
    input  logic                                  eng_vnu_wr_valid,
    input  logic                                  eng_vnu_wr_kill,
    input  logic                                  eng_vnu_wr_tag,
    input  bank_addr_t  [NumBanks-1:0]            eng_vnu_wr_bank,
    input  post_t       [NumBanks-1:0]            eng_vnu_wr_post,
    input  osd_pass_e                             pipe_vnu_wr_pass,
    input  logic        [NumBanks-1:0]            pipe_vnu_wr_keep,
    // sweep
    input  sweep_cmd_t                            eng_vnu_sweep,
    output sweep_status_t                         vnu_eng_sweep,
    // post-processor steps
    input  osd_step_t                             eng_vnu_osd,
    output osd_step_status_t                      vnu_eng_osd,
    input  logic        [   OsdColW:0]            osd_vnu_col_count,
    output logic                                  vnu_osd_col_valid,
    output osd_col_t                              vnu_osd_col,
    input  logic                                  osd_vnu_flip_valid,
    input  osd_col_t                              osd_vnu_flip,
    // prior reads
    output logic                                  vnu_pg_rd_en,
    output logic                                  vnu_pg_rd_half,
    output logic        [   WordW-1:0]            vnu_pg_rd_word,
    input  llr_t        [NumBanks-1:0]            pg_vnu_rd_prior,
    // solution store
    output logic                                  vnu_sol_wr_en,
    output logic                                  vnu_sol_wr_spare,
    output logic        [         1:0]            vnu_sol_wr_buf,
    output logic        [   WordW-1:0]            vnu_sol_wr_word,
    output logic        [NumBanks-1:0]            vnu_sol_wr_bits,
    // posterior banks
    output logic        [NumBanks-1:0]            vnu_pm_rd_en,
    output logic        [NumBanks-1:0][WordW-1:0] vnu_pm_rd_word,
    input  post_word_t  [NumBanks-1:0]            pm_vnu_rd_data,
    output logic        [NumBanks-1:0]            vnu_pm_wr_en,
    output logic        [NumBanks-1:0][WordW-1:0] vnu_pm_wr_word,
    output post_word_t  [NumBanks-1:0]            vnu_pm_wr_data
);

  localparam int unsigned AddrW = (SlotWords > 1) ? $clog2(SlotWords) : 1;
  localparam int unsigned ProductW = GammaW + PostW;
  localparam int unsigned SumW = PostW + 2;

  // SWEEP
  logic                      sweep_active;
  logic                      sweep_rd_en;
  logic       [   WordW-1:0] sweep_rd_word;
  logic                      sweep_wr_en;
  logic       [   WordW-1:0] sweep_wr_word;
  logic                      sweep_wr_next_en;
  logic       [   WordW-1:0] sweep_wr_next_word;
  post_word_t [NumBanks-1:0] sweep_wr_data;
  post_t      [NumBanks-1:0] sweep_wr_memory;
  gamma_t     [NumBanks-1:0] gamma;
  logic                      osd_active;
  logic       [NumBanks-1:0] osd_rd_en;
  logic       [   WordW-1:0] osd_rd_word;
  logic       [NumBanks-1:0] osd_wr_en;
  logic       [   WordW-1:0] osd_wr_word;
  post_word_t [NumBanks-1:0] osd_wr_data;

  lbv_vnu_sweep #(
      .HasRelay(HasRelay)
  ) u_sweep (
      .clk                  (clk),
      .rst_n                (rst_n),
      .eng_vnu_sweep        (eng_vnu_sweep),
      .legs_sweep_gamma     (gamma),
      .vnu_eng_sweep        (vnu_eng_sweep),
      .sweep_active         (sweep_active),
      .vnu_pg_rd_en         (vnu_pg_rd_en),
      .vnu_pg_rd_half       (vnu_pg_rd_half),
      .vnu_pg_rd_word       (vnu_pg_rd_word),
      .pg_vnu_rd_prior      (pg_vnu_rd_prior),
      .vnu_sol_wr_en        (vnu_sol_wr_en),
      .vnu_sol_wr_spare     (vnu_sol_wr_spare),
      .vnu_sol_wr_buf       (vnu_sol_wr_buf),
      .vnu_sol_wr_word      (vnu_sol_wr_word),
      .vnu_sol_wr_bits      (vnu_sol_wr_bits),
      .sweep_rd_en          (sweep_rd_en),
      .sweep_rd_word        (sweep_rd_word),
      .pm_vnu_rd_data       (pm_vnu_rd_data),
      .sweep_wr_en          (sweep_wr_en),
      .sweep_wr_word        (sweep_wr_word),
      .sweep_wr_next_en     (sweep_wr_next_en),
      .sweep_wr_next_word   (sweep_wr_next_word),
      .sweep_wr_data        (sweep_wr_data),
      .sweep_wr_memory      (sweep_wr_memory),
      .eng_vnu_osd          (eng_vnu_osd),
      .vnu_eng_osd          (vnu_eng_osd),
      .osd_vnu_col_count    (osd_vnu_col_count),
      .vnu_osd_col_valid    (vnu_osd_col_valid),
      .vnu_osd_col          (vnu_osd_col),
      .osd_vnu_flip_valid   (osd_vnu_flip_valid),
      .osd_vnu_flip         (osd_vnu_flip),
      .osd_active           (osd_active),
      .osd_rd_en            (osd_rd_en),
      .osd_rd_word          (osd_rd_word),
      .osd_wr_en            (osd_wr_en),
      .osd_wr_word          (osd_wr_word),
      .osd_wr_data          (osd_wr_data)
  );

  // BANK PORTS
  // A sweep reads from the cycle of the last pipeline write on, and the next
  // leg's first read follows the sweep's last read, so the ports are never
  // wanted by both. The post-processor steps run with the pipeline empty.
  // In a pass a bank writes only where the write network carried a marked lane.
  logic wr_pass;

  assign wr_pass = pipe_vnu_wr_pass != PassNone;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (sweep_active) begin
        vnu_pm_rd_en[b]   = sweep_rd_en;
        vnu_pm_rd_word[b] = sweep_rd_word;
      end else if (osd_active) begin
        vnu_pm_rd_en[b]   = osd_rd_en[b];
        vnu_pm_rd_word[b] = osd_rd_word;
      end else begin
        vnu_pm_rd_en[b]   = eng_vnu_rd_valid && eng_vnu_rd_bank[b].valid;
        vnu_pm_rd_word[b] = eng_vnu_rd_bank[b].word;
      end
      if (sweep_wr_en) begin
        vnu_pm_wr_en[b]   = 1'b1;
        vnu_pm_wr_word[b] = sweep_wr_word;
        vnu_pm_wr_data[b] = sweep_wr_data[b];
      end else if (osd_wr_en[b]) begin
        vnu_pm_wr_en[b]   = 1'b1;
        vnu_pm_wr_word[b] = osd_wr_word;
        vnu_pm_wr_data[b] = osd_wr_data[b];
      end else begin
        vnu_pm_wr_en[b] = eng_vnu_wr_valid && !eng_vnu_wr_kill && eng_vnu_wr_bank[b].valid
            && (!wr_pass || pipe_vnu_wr_keep[b]);
        vnu_pm_wr_word[b]      = eng_vnu_wr_bank[b].word;
        vnu_pm_wr_data[b].post = eng_vnu_wr_post[b];
        vnu_pm_wr_data[b].tag  = eng_vnu_wr_tag;
      end
    end
  end

  // MEMORY TERM, READ STAGE (t)
  logic                           valid_s1;
  logic                           term_on_s1;
  logic                           pass_s1;
  logic                           parity_s1;
  logic                           term_read;
  logic [NumBanks-1:0]            bank_valid_s1;
  logic [NumBanks-1:0][WordW-1:0] word_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= eng_vnu_rd_valid;
    end
  end

  assign term_read = !eng_vnu_first_iter && (eng_vnu_pass == PassNone);

  always_ff @(posedge clk) begin
    if (eng_vnu_rd_valid) begin
      term_on_s1 <= term_read;
      pass_s1    <= eng_vnu_pass != PassNone;
      parity_s1  <= eng_vnu_iter_parity;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        bank_valid_s1[b] <= eng_vnu_rd_bank[b].valid;
        word_s1[b]       <= eng_vnu_rd_bank[b].word;
      end
    end
  end

  // RESTART FORWARD
  // A restarted leg's first record reads its banks in the cycle after the
  // sweep's last read, one cycle before the sweep writes that word. A slot
  // whose sweep write is due next cycle takes the written P in the multiply
  // stage instead of the bank's old word. The match is registered here, so
  // only a select sits behind the read data. Such a read is always a first
  // iteration outside a pass, which uses neither the tag nor the memory term.
  logic [NumBanks-1:0] forward_s1;

  if (HasRelay) begin : g_forward
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        forward_s1 <= '0;
      end else begin
        for (int unsigned b = 0; b < NumBanks; b++) begin
          forward_s1[b] <= eng_vnu_rd_valid && eng_vnu_rd_bank[b].valid && sweep_wr_next_en &&
              (eng_vnu_rd_bank[b].word == sweep_wr_next_word);
        end
      end
    end
  end else begin : g_no_forward
    logic unused_forward;

    assign unused_forward = ^{sweep_wr_next_en, sweep_wr_next_word};
    assign forward_s1 = '0;
  end

  // MEMORY TERM, MULTIPLY STAGE (t+1)
  logic                 valid_s2;
  logic                 pass_s2;
  logic  [NumBanks-1:0] mark_s2;
  logic  [NumBanks-1:0] bank_valid_s2;
  post_t [NumBanks-1:0] post_s2;
  logic  [NumBanks-1:0] apply_s2;
  post_t [NumBanks-1:0] memory_s2;
  post_t [NumBanks-1:0] term_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      pass_s2 <= pass_s1;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        bank_valid_s2[b] <= bank_valid_s1[b];
        post_s2[b]       <= forward_s1[b] ? sweep_wr_data[b].post : pm_vnu_rd_data[b].post;
        mark_s2[b]       <= pm_vnu_rd_data[b].tag == parity_s1;
      end
    end
  end

  if (HasRelay) begin : g_term
    logic  [NumBanks-1:0][WordW-1:0] word_s2;
    post_t [NumBanks-1:0]            memory_rd_data;

    lbv_vnu_legs u_legs (
        .clk                 (clk),
        .rst_n               (rst_n),
        .regs_all_tbl_valid  (regs_all_tbl_valid),
        .regs_all_tbl        (regs_all_tbl),
        .eng_vnu_leg_load    (eng_vnu_leg_load),
        .eng_vnu_leg         (eng_vnu_leg),
        .eng_vnu_leg_bank    (eng_vnu_leg_bank),
        .legs_vnu_gamma      (gamma),
        .legs_eng_max_iter   (vnu_eng_max_iter),
        .vnu_eng_parity_event(vnu_eng_parity_event),
        .vnu_eng_parity_entry(vnu_eng_parity_entry)
    );

    // The term applies on the first read of a slot in an iteration other than a
    // leg's first, seen as a stored tag that differs from the iteration parity.
    always_ff @(posedge clk) begin
      if (valid_s1) begin
        for (int unsigned b = 0; b < NumBanks; b++) begin
          logic signed [ProductW-1:0] product;
          product = ProductW'(gamma[b]) * ProductW'(pm_vnu_rd_data[b].post);
          apply_s2[b]  <= bank_valid_s1[b] && term_on_s1 && (pm_vnu_rd_data[b].tag != parity_s1);
          word_s2[b]   <= word_s1[b];
          memory_s2[b] <= memory_rd_data[b];
          term_s2[b]   <= post_t'(product >>> GammaFrac);
        end
      end
    end

    // MEMORY VALUE BANKS
    // M is written when it is formed, two cycles after the read. The scoreboard
    // keeps any later read of the slot behind the write-back, long after this.
    for (genvar b = 0; b < NumBanks; b++) begin : g_memory
      logic              memory_wr_en;
      logic  [AddrW-1:0] memory_wr_addr;
      post_t             memory_wr_data;

      always_comb begin
        if (sweep_wr_en) begin
          memory_wr_en   = 1'b1;
          memory_wr_addr = sweep_wr_word[AddrW-1:0];
          memory_wr_data = sweep_wr_memory[b];
        end else begin
          memory_wr_en   = valid_s2 && apply_s2[b];
          memory_wr_addr = word_s2[b][AddrW-1:0];
          memory_wr_data = term_s2[b];
        end
      end

      lbv_ram_1r1w #(
          .Depth(SlotWords),
          .Width(PostW)
      ) u_memory (
          .clk    (clk),
          .wr_en  (memory_wr_en),
          .wr_addr(memory_wr_addr),
          .wr_data(memory_wr_data),
          .rd_en  (eng_vnu_rd_valid && eng_vnu_rd_bank[b].valid && term_read),
          .rd_addr(eng_vnu_rd_bank[b].word[AddrW-1:0]),
          .rd_data(memory_rd_data[b])
      );
    end
  end else begin : g_no_term
    // Without the relay there is no memory term, so P' is the stored P.
    logic unused_term;

    assign unused_term = ^{regs_all_tbl_valid, regs_all_tbl, eng_vnu_leg_load, eng_vnu_leg,
                           eng_vnu_leg_bank, term_on_s1, word_s1, sweep_wr_memory};
    assign gamma = '0;
    assign vnu_eng_max_iter = '0;
    assign apply_s2 = '0;
    assign memory_s2 = '0;
    assign term_s2 = '0;
    assign vnu_eng_parity_event = 1'b0;
    assign vnu_eng_parity_entry = '0;
  end

  // MEMORY TERM, SUM STAGE (t+2)
  // A pass sends the mark (stored tag equal to the pass parity) in the stored sign field.
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        logic signed [SumW-1:0] sum;
        sum = SumW'(post_s2[b]) - SumW'(memory_s2[b]) + SumW'(term_s2[b]);
        vnu_rdn_bank[b].valid       <= bank_valid_s2[b];
        vnu_rdn_bank[b].sign_stored <= pass_s2 ? mark_s2[b] : post_s2[b][PostW-1];
        vnu_rdn_bank[b].post        <= apply_s2[b] ? sat_post(16'(sum)) : post_s2[b];
      end
    end
  end

  // LANE SIDE (t+14)
  // A mark or grow pass writes only the unmarked lanes of flagged rows, and a
  // gather pass writes none. The lanes carry Q = P in a pass.
  logic lane_pass;
  logic lane_marks;
  logic lane_gen;

  assign lane_pass  = pipe_vnu_pass_t14 != PassNone;
  assign lane_marks = (pipe_vnu_pass_t14 == PassMark) || (pipe_vnu_pass_t14 == PassGrow);
  assign lane_gen   = pipe_vnu_pass_t14 == PassGrow;

  always_ff @(posedge clk) begin
    if (cnp_vnu_valid) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        post_t     post_new;
        osd_word_t marked;
        logic [PostW-1:0] magnitude;
        post_new = sat_post(16'(cnp_vnu_q[l]) + 16'(cnp_vnu_r[l]));
        magnitude = cnp_vnu_q[l][PostW-1] ? PostW'(-cnp_vnu_q[l]) : PostW'(cnp_vnu_q[l]);
        marked.sign = cnp_vnu_q[l][PostW-1];
        marked.gen = lane_gen;
        marked.rel_idx = (magnitude > PostW'(255)) ? OsdRelW'(255) : OsdRelW'(magnitude);
        if (lane_pass) begin
          vnu_wnb_lane[l].valid <= lane_marks && cnp_vnu_lane_valid[l] && !cnp_vnu_sign[l]
              && cnp_vnu_row_flag[l];
          vnu_wnb_lane[l].post <= post_t'(marked);
        end else begin
          vnu_wnb_lane[l].valid <= cnp_vnu_lane_valid[l];
          vnu_wnb_lane[l].post  <= post_new;
        end
        vnu_conv_flip[l] <= !lane_pass && cnp_vnu_lane_valid[l]
            && (post_new[PostW-1] != cnp_vnu_sign[l]);
      end
    end
  end

endmodule
