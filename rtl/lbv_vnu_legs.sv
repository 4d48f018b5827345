// Leg table (memory weights per bank) and the gamma of the running leg.
module lbv_vnu_legs
  import lbv_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   regs_all_tbl_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // bank bit taken once the leg table is banked
    input  tbl_wr_t                regs_all_tbl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   eng_vnu_leg_start,
    input  logic    [    LegW-1:0] eng_vnu_leg,
    output gamma_t  [NumBanks-1:0] legs_vnu_gamma,
    output logic                   vnu_eng_parity_event,
    output logic    [        15:0] vnu_eng_parity_entry
);

  localparam int unsigned Entries = MaxLegs;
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

  typedef gamma_word_t [GammaWords-1:0] gamma_entry_t;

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

  // STAGING
  // An entry is stored only when its last word arrives in order, so a partly
  // written entry never replaces the stored one.
  logic                        leg_write;
  logic                        stage_ok;
  logic         [WordIdxW-1:0] stage_next;
  logic         [        15:0] stage_entry;
  gamma_entry_t                stage_words;
  logic                        stage_in_order;
  logic                        stage_commit;

  assign leg_write = regs_all_tbl_valid && (regs_all_tbl.table_id == TblLeg);
  assign stage_in_order = stage_ok && (regs_all_tbl.entry == stage_entry) &&
      (regs_all_tbl.word == 7'(stage_next));
  assign stage_commit = leg_write && regs_all_tbl.last && (regs_all_tbl.word == 7'(GammaWords)) &&
      stage_in_order && (regs_all_tbl.entry < 16'(Entries));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_ok    <= 1'b0;
      stage_next  <= '0;
      stage_entry <= '0;
    end else if (leg_write) begin
      if (regs_all_tbl.word == '0) begin
        stage_ok    <= 1'b1;
        stage_next  <= WordIdxW'(1);
        stage_entry <= regs_all_tbl.entry;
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

  // TABLE
  gamma_entry_t [Entries-1:0] table_words;

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    always_ff @(posedge clk) begin
      if (stage_commit && (regs_all_tbl.entry[EntryIdxW-1:0] == EntryIdxW'(e))) begin
        table_words[e] <= stage_words;
      end
    end
  end

  // RUNNING LEG
  gamma_entry_t                 run_words;
  logic                         check_pending;
  logic         [     LegW-1:0] run_leg;
  logic         [EntryIdxW-1:0] leg_index;

  assign leg_index = eng_vnu_leg[EntryIdxW-1:0];

  always_ff @(posedge clk) begin
    if (eng_vnu_leg_start) begin
      run_words <= table_words[leg_index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_pending <= 1'b0;
      run_leg       <= '0;
    end else begin
      check_pending <= eng_vnu_leg_start;
      if (eng_vnu_leg_start) run_leg <= eng_vnu_leg;
    end
  end

  for (genvar k = 0; k < GammaWords; k++) begin : g_gamma
    for (genvar i = 0; i < 4; i++) begin : g_lane
      assign legs_vnu_gamma[4*k+i] = run_words[k].gamma[i];
    end
  end

  // PARITY OF THE RUNNING ENTRY
  logic run_parity_bad;

  always_comb begin
    run_parity_bad = 1'b0;
    for (int unsigned k = 0; k < GammaWords; k++) begin
      run_parity_bad |= ^run_words[k];
    end
  end

  assign vnu_eng_parity_event = check_pending && run_parity_bad;
  assign vnu_eng_parity_entry = 16'(run_leg);

endmodule
