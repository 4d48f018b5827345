// Leg table in two banks: memory weights per bank and iteration limit of each leg.
module lbv_vnu_legs
  import lbv_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   regs_all_tbl_valid,
    input  tbl_wr_t                regs_all_tbl,
    input  logic                   eng_vnu_leg_load,
    input  logic    [    LegW-1:0] eng_vnu_leg,
    input  logic                   eng_vnu_leg_bank,
    output gamma_t  [NumBanks-1:0] legs_vnu_gamma,
    output logic    [   IterW-1:0] legs_eng_max_iter,
    output logic                   vnu_eng_parity_event,
    output logic    [        15:0] vnu_eng_parity_entry
);

  localparam int unsigned Entries = MaxLegs;
  localparam int unsigned TableBanks = 2;
  localparam int unsigned GammaWords = NumBanks / 4;  // four gammas per word
  localparam int unsigned EntryWords = GammaWords + 1;  // last word holds the iteration limit
  localparam int unsigned WordIdxW = $clog2(EntryWords);
  localparam int unsigned GammaIdxW = $clog2(GammaWords);
  localparam int unsigned EntryIdxW = (Entries > 1) ? $clog2(Entries) : 1;

  // Four gammas of one word and a parity bit that covers them. The bits between
  // the gamma fields are folded into the parity when the word is stored.
  typedef struct packed {
    logic         parity;
    gamma_t [3:0] gamma;
  } gamma_word_t;

  typedef struct packed {
    logic             parity;
    logic [IterW-1:0] max_iter;
  } limit_word_t;

  typedef struct packed {
    limit_word_t                  limit;
    gamma_word_t [GammaWords-1:0] gammas;
  } leg_entry_t;

  function automatic gamma_word_t pack_word(input logic [31:0] data, input logic parity);
    gamma_word_t packed_word;
    logic        spare;
    spare = 1'b0;
    for (int unsigned i = 0; i < 4; i++) begin
      packed_word.gamma[i] = data[8*i+:GammaW];
      spare ^= ^data[8*i+GammaW+:8-GammaW];
    end
    packed_word.parity = parity ^ spare;
    return packed_word;
  endfunction

  function automatic limit_word_t pack_limit(input logic [31:0] data, input logic parity);
    limit_word_t packed_word;
    packed_word.max_iter = data[IterW-1:0];
    packed_word.parity   = parity ^ (^data[31:IterW]);
    return packed_word;
  endfunction

  // STAGING
  // An entry is stored only when its last word arrives in order, so a partly
  // written entry never replaces the stored one.
  logic                         leg_write;
  logic                         stage_ok;
  logic        [  WordIdxW-1:0] stage_next;
  logic        [          15:0] stage_entry;
  logic                         stage_bank;
  gamma_word_t [GammaWords-1:0] stage_words;
  logic                         stage_in_order;
  logic                         stage_commit;

  assign leg_write = regs_all_tbl_valid && (regs_all_tbl.table_id == TblLeg);
  assign stage_in_order = stage_ok && (regs_all_tbl.entry == stage_entry) &&
      (regs_all_tbl.bank == stage_bank) && (regs_all_tbl.word == 7'(stage_next));
  assign stage_commit = leg_write && regs_all_tbl.last && (regs_all_tbl.word == 7'(GammaWords)) &&
      stage_in_order && (regs_all_tbl.entry < 16'(Entries));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_ok    <= 1'b0;
      stage_next  <= '0;
      stage_entry <= '0;
      stage_bank  <= 1'b0;
    end else if (leg_write) begin
      if (regs_all_tbl.word == '0) begin
        stage_ok    <= 1'b1;
        stage_next  <= WordIdxW'(1);
        stage_entry <= regs_all_tbl.entry;
        stage_bank  <= regs_all_tbl.bank;
      end else if (stage_in_order && !regs_all_tbl.last) begin
        stage_next <= stage_next + 1'b1;
      end else begin
        stage_ok <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (leg_write && (regs_all_tbl.word < 7'(GammaWords)) &&
        ((regs_all_tbl.word == '0) || stage_in_order)) begin
      stage_words[regs_all_tbl.word[GammaIdxW-1:0]] <=
          pack_word(regs_all_tbl.data, regs_all_tbl.parity);
    end
  end

  // The limit word is the last word and goes straight into the table with the
  // staged gammas.
  leg_entry_t commit_entry;

  always_comb begin
    commit_entry.gammas = stage_words;
    commit_entry.limit  = pack_limit(regs_all_tbl.data, regs_all_tbl.parity);
  end

  // TABLE
  leg_entry_t [TableBanks-1:0][Entries-1:0] table_words;

  for (genvar k = 0; k < TableBanks; k++) begin : g_bank
    for (genvar e = 0; e < Entries; e++) begin : g_entry
      always_ff @(posedge clk) begin
        if (stage_commit && (regs_all_tbl.bank == 1'(k)) &&
            (regs_all_tbl.entry[EntryIdxW-1:0] == EntryIdxW'(e))) begin
          table_words[k][e] <= commit_entry;
        end
      end
    end
  end

  // RUNNING LEG
  // The entry is copied when the engine loads a leg, and the copy feeds the
  // restart sweep and every iteration of the leg.
  leg_entry_t                 run_entry;
  logic                       check_pending;
  logic       [     LegW-1:0] run_leg;
  logic       [EntryIdxW-1:0] leg_index;

  assign leg_index = eng_vnu_leg[EntryIdxW-1:0];

  always_ff @(posedge clk) begin
    if (eng_vnu_leg_load) begin
      run_entry <= table_words[eng_vnu_leg_bank][leg_index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_pending <= 1'b0;
      run_leg       <= '0;
    end else begin
      check_pending <= eng_vnu_leg_load;
      if (eng_vnu_leg_load) run_leg <= eng_vnu_leg;
    end
  end

  for (genvar k = 0; k < GammaWords; k++) begin : g_gamma
    for (genvar i = 0; i < 4; i++) begin : g_lane
      assign legs_vnu_gamma[4*k+i] = run_entry.gammas[k].gamma[i];
    end
  end

  assign legs_eng_max_iter = run_entry.limit.max_iter;

  // PARITY OF THE RUNNING ENTRY
  logic run_parity_bad;

  always_comb begin
    // The limit word of leg 0 is not used, because leg 0 takes the context's limit.
    run_parity_bad = (run_leg != '0) && (^run_entry.limit);
    for (int unsigned k = 0; k < GammaWords; k++) begin
      run_parity_bad |= ^run_entry.gammas[k];
    end
  end

  assign vnu_eng_parity_event = check_pending && run_parity_bad;
  assign vnu_eng_parity_entry = 16'(run_leg);

endmodule
