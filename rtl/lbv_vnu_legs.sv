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

  // TABLE BUS INPUT
  // The bus is registered on entry, because the decode of its lanes did not fit the reader's
  // share of the port pair at full size. Leg table writes land one cycle later than in the
  // record pool and the commit unit, as in the schedule path.
  logic    tbl_valid_q;
  tbl_wr_t tbl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_valid_q <= 1'b0;
    end else begin
      tbl_valid_q <= regs_all_tbl_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_all_tbl_valid) begin
      tbl_q <= regs_all_tbl;
    end
  end

  // STAGING
  // An entry is stored only when its last word arrives in order, so a partly written entry never
  // replaces the stored one. Lane 0 is checked against the staged position. A later lane holds the
  // word after the lane before it, so it is in order when that lane was in order or started the
  // entry. An entry is longer than a write, so at most one lane ends an entry, and the lanes after
  // it stage the next one.
  logic                         leg_write;
  logic                         stage_ok;
  logic        [  WordIdxW-1:0] stage_next;
  logic        [          15:0] stage_entry;
  logic                         stage_bank;
  gamma_word_t [GammaWords-1:0] stage_words;
  logic        [  TblLanes-1:0] lane_write;
  logic        [  TblLanes-1:0] lane_in_order;
  logic        [  TblLanes-1:0] lane_stage;
  logic        [  TblLanes-1:0] lane_commit;
  logic        [  TblLanes-1:0] lane_ending;  // lane holds a word of the entry being stored
  logic                         stage_commit;
  /* verilator lint_off UNUSEDSIGNAL */  // fields already checked in the lane select
  tbl_lane_t                    commit_lane;
  tbl_lane_t                    final_lane;  // last lane of the write
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         final_in_order;

  assign leg_write = tbl_valid_q && (tbl_q.table_id == TblLeg);

  assign lane_in_order[0] = stage_ok && (tbl_q.lane[0].entry == stage_entry) &&
      (tbl_q.bank == stage_bank) && (tbl_q.lane[0].word == 7'(stage_next));

  for (genvar j = 1; j < TblLanes; j++) begin : g_in_order
    assign lane_in_order[j] = (lane_in_order[j-1] || (tbl_q.lane[j-1].word == '0)) &&
        !tbl_q.lane[j-1].last;
  end : g_in_order

  always_comb begin
    stage_commit = 1'b0;
    commit_lane = '0;
    final_lane = tbl_q.lane[0];
    final_in_order = 1'b0;
    for (int j = 0; j < TblLanes; j++) begin
      lane_write[j] = leg_write && tbl_q.valid[j];
      lane_stage[j] = lane_write[j] && (tbl_q.lane[j].word < 7'(GammaWords)) &&
          ((tbl_q.lane[j].word == '0) || lane_in_order[j]);
      lane_commit[j] = lane_write[j] && tbl_q.lane[j].last &&
          (tbl_q.lane[j].word == 7'(GammaWords)) && lane_in_order[j] &&
          (tbl_q.lane[j].entry < 16'(Entries));
      if (lane_commit[j]) begin
        stage_commit = 1'b1;
        commit_lane  = tbl_q.lane[j];
      end
      if (lane_write[j]) begin
        final_lane = tbl_q.lane[j];
        final_in_order = lane_in_order[j];
      end
    end
    for (int j = 0; j < TblLanes; j++) begin
      lane_ending[j] = lane_stage[j] && ((lane_commit >> j) != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_ok    <= 1'b0;
      stage_next  <= '0;
      stage_entry <= '0;
      stage_bank  <= 1'b0;
    end else if (leg_write) begin
      if (final_lane.word == '0) begin
        stage_ok    <= 1'b1;
        stage_next  <= WordIdxW'(1);
        stage_entry <= final_lane.entry;
        stage_bank  <= tbl_q.bank;
      end else if (final_in_order && !final_lane.last) begin
        stage_ok    <= 1'b1;
        stage_next  <= WordIdxW'(final_lane.word) + 1'b1;
        stage_entry <= final_lane.entry;
        stage_bank  <= tbl_q.bank;
      end else begin
        stage_ok <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < GammaWords; k++) begin
      for (int j = 0; j < TblLanes; j++) begin
        if (lane_stage[j] && (tbl_q.lane[j].word == 7'(k))) begin
          stage_words[k] <= pack_word(tbl_q.lane[j].data, tbl_q.lane[j].parity);
        end
      end
    end
  end

  // The limit word is the last word and goes straight into the table with the staged gammas and
  // the gammas of the same write.
  leg_entry_t commit_entry;

  always_comb begin
    commit_entry.gammas = stage_words;
    for (int k = 0; k < GammaWords; k++) begin
      for (int j = 0; j < TblLanes; j++) begin
        if (lane_ending[j] && (tbl_q.lane[j].word == 7'(k))) begin
          commit_entry.gammas[k] =
              pack_word(tbl_q.lane[j].data, tbl_q.lane[j].parity);
        end
      end
    end
    commit_entry.limit = pack_limit(commit_lane.data, commit_lane.parity);
  end

  // TABLE
  leg_entry_t [TableBanks-1:0][Entries-1:0] table_words;

  for (genvar k = 0; k < TableBanks; k++) begin : g_bank
    for (genvar e = 0; e < Entries; e++) begin : g_entry
      always_ff @(posedge clk) begin
        if (stage_commit && (tbl_q.bank == 1'(k)) &&
            (commit_lane.entry[EntryIdxW-1:0] == EntryIdxW'(e))) begin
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

  // Leg numbers past the table read as zero, so the select stays inside it.
  leg_entry_t leg_entry;

  always_comb begin
    leg_entry = '0;
    for (int e = 0; e < Entries; e++) begin
      if (leg_index == EntryIdxW'(e)) leg_entry = table_words[eng_vnu_leg_bank][e];
    end
  end

  always_ff @(posedge clk) begin
    if (eng_vnu_leg_load) begin
      run_entry <= leg_entry;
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
