// Walk over the committed columns of a window: observable and boundary lookups per set decision.
module lbv_commit_walk
  import lbv_pkg::*;
#(
    parameter int unsigned SlotWords   = 160,
    parameter int unsigned MechEntries = 32768,
    parameter int unsigned ObsEntries  = 4096,
    parameter int unsigned BndEntries  = 4096
) (
    input logic clk,
    input logic rst_n,

    input logic    regs_all_tbl_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // commit tables have one bank
    input tbl_wr_t regs_all_tbl,
    /* verilator lint_on UNUSEDSIGNAL */
    input tmpl_dir_t [MaxTemplates-1:0] regs_cmt_tmpl,

    // window to walk
    input  logic                          walk_start,
    input  logic [         RoundCntW-1:0] walk_rounds,
    input  logic [         RoundCntW-1:0] walk_commit,
    input  logic                          walk_exp_first,
    input  logic                          walk_exp_last,
    input  logic [NumPositions*TmplW-1:0] walk_pos_map,
    input  logic [                   1:0] walk_sol,
    input  logic                          walk_carry_en,
    output logic                          walk_done,
    output logic [                  12:0] walk_words,      // block words of the committed rounds

    // solution reads
    output logic                cmt_sol_rd_en,
    output logic [         1:0] cmt_sol_rd_buf,
    output logic [   WordW-1:0] cmt_sol_rd_word,
    input  logic [NumBanks-1:0] sol_cmt_rd_bits,

    // toggles
    output logic            walk_obs_valid,
    output logic [     5:0] walk_obs,
    output logic            walk_carry_valid,
    output logic [     1:0] walk_carry_round,  // target round minus the first uncommitted one
    output logic [DetW-1:0] walk_carry_det,

    // parity errors, first bad word of each table in a window
    output logic           walk_parity_valid,
    output logic    [ 1:0] walk_parity_count,
    output tbl_id_e        walk_parity_table,
    output logic    [15:0] walk_parity_entry
);

  localparam int unsigned ColAw = (MechEntries > 1) ? $clog2(MechEntries) : 1;
  localparam int unsigned ObsAw = (ObsEntries > 1) ? $clog2(ObsEntries) : 1;
  localparam int unsigned BndAw = (BndEntries > 1) ? $clog2(BndEntries) : 1;
  localparam int unsigned BaseW = 13;
  localparam int unsigned ColDepth = 4;

  // TABLES
  // Each table is split over four banks by the low bits of the entry. The entries of one write
  // are consecutive, so its lanes never meet in a bank.
  localparam int unsigned TblBanks = TblLanes;
  localparam int unsigned TblBankW = $clog2(TblBanks);

  logic      [TblLanes-1:0] tbl_single;
  logic      [TblBanks-1:0] col_wr;
  logic      [TblBanks-1:0] obs_wr;
  logic      [TblBanks-1:0] bnd_wr;
  tbl_lane_t [TblBanks-1:0] tbl_bank_lane;

  always_comb begin
    for (int j = 0; j < TblLanes; j++) begin
      tbl_single[j] = regs_all_tbl_valid && regs_all_tbl.valid[j] && regs_all_tbl.lane[j].last &&
          (regs_all_tbl.lane[j].word == '0);
    end
  end

  for (genvar b = 0; b < TblBanks; b++) begin : g_tbl_bank
    always_comb begin
      col_wr[b] = 1'b0;
      obs_wr[b] = 1'b0;
      bnd_wr[b] = 1'b0;
      tbl_bank_lane[b] = '0;
      for (int j = 0; j < TblLanes; j++) begin
        if (tbl_single[j] && (regs_all_tbl.lane[j].entry[TblBankW-1:0] == TblBankW'(b))) begin
          tbl_bank_lane[b] = regs_all_tbl.lane[j];
          col_wr[b] = (regs_all_tbl.table_id == TblColCmt) &&
              (32'(regs_all_tbl.lane[j].entry) < MechEntries);
          obs_wr[b] = (regs_all_tbl.table_id == TblObs) &&
              (32'(regs_all_tbl.lane[j].entry) < ObsEntries);
          bnd_wr[b] = (regs_all_tbl.table_id == TblBnd) &&
              (32'(regs_all_tbl.lane[j].entry) < BndEntries);
        end
      end
    end
  end : g_tbl_bank

  logic                      col_rd_en;
  logic [   ColAw-1:0]       col_rd_addr;
  logic [        32:0]       col_rd_data;
  logic                      obs_rd_en;
  logic [   ObsAw-1:0]       obs_rd_addr;
  logic [         6:0]       obs_rd_data;
  logic                      bnd_rd_en;
  logic [   BndAw-1:0]       bnd_rd_addr;
  logic [        11:0]       bnd_rd_data;
  logic [TblBankW-1:0]       col_rd_bank_q;
  logic [TblBankW-1:0]       obs_rd_bank_q;
  logic [TblBankW-1:0]       bnd_rd_bank_q;
  logic [TblBanks-1:0][32:0] col_bank_rd;
  logic [TblBanks-1:0][ 6:0] obs_bank_rd;
  logic [TblBanks-1:0][11:0] bnd_bank_rd;

  // The tables are structural, written only under the grant, when no window is in commit, so a
  // single-port RAM serves both.
  for (genvar b = 0; b < TblBanks; b++) begin : g_ram
    lbv_ram_1rw_ports #(
        .Depth(MechEntries / TblBanks),
        .Width(33)
    ) u_col_ram (
        .clk    (clk),
        .wr_en  (col_wr[b]),
        .wr_addr((ColAw - TblBankW)'(tbl_bank_lane[b].entry >> TblBankW)),
        .wr_data({tbl_bank_lane[b].parity, tbl_bank_lane[b].data}),
        .rd_en  (col_rd_en && (col_rd_addr[TblBankW-1:0] == TblBankW'(b))),
        .rd_addr(col_rd_addr[ColAw-1:TblBankW]),
        .rd_data(col_bank_rd[b])
    );

    lbv_ram_1rw_ports #(
        .Depth(ObsEntries / TblBanks),
        .Width(7)
    ) u_obs_ram (
        .clk    (clk),
        .wr_en  (obs_wr[b]),
        .wr_addr((ObsAw - TblBankW)'(tbl_bank_lane[b].entry >> TblBankW)),
        .wr_data({tbl_bank_lane[b].parity, tbl_bank_lane[b].data[5:0]}),
        .rd_en  (obs_rd_en && (obs_rd_addr[TblBankW-1:0] == TblBankW'(b))),
        .rd_addr(obs_rd_addr[ObsAw-1:TblBankW]),
        .rd_data(obs_bank_rd[b])
    );

    lbv_ram_1rw_ports #(
        .Depth(BndEntries / TblBanks),
        .Width(12)
    ) u_bnd_ram (
        .clk    (clk),
        .wr_en  (bnd_wr[b]),
        .wr_addr((BndAw - TblBankW)'(tbl_bank_lane[b].entry >> TblBankW)),
        .wr_data({tbl_bank_lane[b].parity, tbl_bank_lane[b].data[10:0]}),
        .rd_en  (bnd_rd_en && (bnd_rd_addr[TblBankW-1:0] == TblBankW'(b))),
        .rd_addr(bnd_rd_addr[BndAw-1:TblBankW]),
        .rd_data(bnd_bank_rd[b])
    );
  end : g_ram

  // The bank of the last read picks its data, which holds until the next read like a RAM output.
  always_ff @(posedge clk) begin
    if (col_rd_en) begin
      col_rd_bank_q <= col_rd_addr[TblBankW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (obs_rd_en) begin
      obs_rd_bank_q <= obs_rd_addr[TblBankW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (bnd_rd_en) begin
      bnd_rd_bank_q <= bnd_rd_addr[TblBankW-1:0];
    end
  end

  assign col_rd_data = col_bank_rd[col_rd_bank_q];
  assign obs_rd_data = obs_bank_rd[obs_rd_bank_q];
  assign bnd_rd_data = bnd_bank_rd[bnd_rd_bank_q];

  // WINDOW PARAMETERS
  logic [         RoundCntW-1:0] rounds_q;
  logic [         RoundCntW-1:0] commit_q;
  logic                          exp_first_q;
  logic                          exp_last_q;
  logic [NumPositions*TmplW-1:0] pos_map_q;
  logic [                   1:0] sol_q;
  logic                          carry_en_q;

  always_ff @(posedge clk) begin
    if (walk_start) begin
      rounds_q    <= walk_rounds;
      commit_q    <= walk_commit;
      exp_first_q <= walk_exp_first;
      exp_last_q  <= walk_exp_last;
      pos_map_q   <= walk_pos_map;
      sol_q       <= walk_sol;
      carry_en_q  <= walk_carry_en;
    end
  end

  // ROUND AND WORD ITERATION
  // Each committed round takes one cycle to look up its template, then
  // fetches one solution word per cycle while the word queue has room.
  typedef enum logic [1:0] {
    ItIdle,
    ItRound,
    ItWords
  } iter_state_e;

  iter_state_e                 it_state_q;
  logic        [RoundCntW-1:0] it_round_q;
  logic        [    WordW-1:0] it_word_q;
  logic        [    BaseW-1:0] it_base_q;
  logic        [    WordW-1:0] it_words_q;
  logic        [ MechIdxW-1:0] it_col_base_q;

  logic        [          4:0] it_position;
  logic        [    TmplW-1:0] it_tmpl;

  assign it_position = round_position(it_round_q[RoundIdxW-1:0], rounds_q, exp_first_q, exp_last_q);
  assign it_tmpl = pos_template(pos_map_q, it_position);

  logic                 fetch;
  logic                 fetch_credit;
  logic                 fetch_sent_q;  // read at the solution store
  logic                 fetch_zero_q;
  logic [RoundIdxW-1:0] fetch_round_q;
  logic [    WordW-1:0] fetch_word_q;
  logic [ MechIdxW-1:0] fetch_col_base_q;
  logic                 fetch_pend_q;  // read data at the store's output
  logic                 pend_zero_q;
  logic [RoundIdxW-1:0] pend_round_q;
  logic [    WordW-1:0] pend_word_q;
  logic [ MechIdxW-1:0] pend_col_base_q;
  logic [    BaseW-1:0] fetch_addr;
  logic                 it_last_fetch;  // the round moves on with its last fetch

  assign fetch_addr = it_base_q + BaseW'(it_word_q);
  assign fetch = (it_state_q == ItWords) && (it_word_q != it_words_q) && fetch_credit;
  assign it_last_fetch = fetch && (it_word_q + 1'b1 == it_words_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      it_state_q    <= ItIdle;
      it_round_q    <= '0;
      it_word_q     <= '0;
      it_base_q     <= '0;
      it_words_q    <= '0;
      it_col_base_q <= '0;
    end else begin
      unique case (it_state_q)
        ItIdle: begin
          if (walk_start) begin
            it_state_q <= ItRound;
            it_round_q <= '0;
            it_base_q  <= '0;
          end
        end
        ItRound: begin
          if (it_round_q == commit_q) begin
            it_state_q <= ItIdle;
          end else begin
            it_state_q    <= ItWords;
            it_word_q     <= '0;
            it_words_q    <= regs_cmt_tmpl[it_tmpl].words;
            it_col_base_q <= regs_cmt_tmpl[it_tmpl].col_base;
          end
        end
        ItWords: begin
          if (it_last_fetch || (it_word_q == it_words_q)) begin
            it_state_q <= ItRound;
            it_round_q <= it_round_q + 1'b1;
            it_base_q  <= it_base_q + BaseW'(it_words_q);
          end else if (fetch) begin
            it_word_q <= it_word_q + 1'b1;
          end
        end
        default: it_state_q <= ItIdle;
      endcase
    end
  end

  assign walk_words = it_base_q;

  // A word beyond the build is not read and counts as all zero. The read is
  // registered in the commit unit, so its data returns two cycles after the fetch.
  assign cmt_sol_rd_en = fetch && (32'(fetch_addr) < SlotWords);
  assign cmt_sol_rd_buf = sol_q;
  assign cmt_sol_rd_word = WordW'(fetch_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_sent_q <= 1'b0;
      fetch_pend_q <= 1'b0;
    end else begin
      fetch_sent_q <= fetch;
      fetch_pend_q <= fetch_sent_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      fetch_zero_q     <= !(32'(fetch_addr) < SlotWords);
      fetch_round_q    <= it_round_q[RoundIdxW-1:0];
      fetch_word_q     <= it_word_q;
      fetch_col_base_q <= it_col_base_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_sent_q) begin
      pend_zero_q     <= fetch_zero_q;
      pend_round_q    <= fetch_round_q;
      pend_word_q     <= fetch_word_q;
      pend_col_base_q <= fetch_col_base_q;
    end
  end

  // WORD QUEUE
  typedef struct packed {
    logic [NumBanks-1:0]  bits;
    logic [RoundIdxW-1:0] round;
    logic [WordW-1:0]     word;
    logic [MechIdxW-1:0]  col_base;
  } word_t;

  // Four entries cover the fetch, the registered read and the return, so
  // that words without set bits pass at one a cycle.
  localparam int unsigned WordDepth = 4;
  localparam int unsigned WordPtrW = $clog2(WordDepth);

  word_t [WordDepth-1:0] wq_mem_q;
  logic  [ WordPtrW-1:0] wq_wr_q;
  logic  [ WordPtrW-1:0] wq_rd_q;
  logic  [   WordPtrW:0] wq_count_q;
  logic                  wq_push;
  logic                  wq_pop;
  word_t                 wq_in;

  assign wq_in = '{
          bits: pend_zero_q ? '0 : sol_cmt_rd_bits,
          round: pend_round_q,
          word: pend_word_q,
          col_base: pend_col_base_q
      };
  assign wq_push = fetch_pend_q;
  assign fetch_credit = ({1'b0, wq_count_q} + (WordPtrW + 2)'(fetch_sent_q) +
                         (WordPtrW + 2)'(fetch_pend_q)) < (WordPtrW + 2)'(WordDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_wr_q    <= '0;
      wq_rd_q    <= '0;
      wq_count_q <= '0;
    end else begin
      if (wq_push) wq_wr_q <= wq_wr_q + 1'b1;
      if (wq_pop) wq_rd_q <= wq_rd_q + 1'b1;
      wq_count_q <= wq_count_q + (WordPtrW + 1)'(wq_push) - (WordPtrW + 1)'(wq_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (wq_push) begin
      wq_mem_q[wq_wr_q] <= wq_in;
    end
  end

  // SCANNER
  logic [ NumBanks-1:0] scan_bits_q;
  logic [RoundIdxW-1:0] scan_round_q;
  logic [    WordW-1:0] scan_word_q;
  logic [ MechIdxW-1:0] scan_col_base_q;
  logic [    BankW-1:0] scan_bank;
  logic                 scan_any;
  logic                 scan_emit;
  logic                 look_credit;

  // lowest set bit: 16 groups of 8, then the first non-empty group
  always_comb begin
    logic [15:0] group_any;
    logic [15:0][2:0] group_low;
    scan_bank = '0;
    for (int g = 0; g < 16; g++) begin
      group_any[g] = |scan_bits_q[8*g+:8];
      group_low[g] = '0;
      for (int i = 7; i >= 0; i--) begin
        if (scan_bits_q[8*g+i]) group_low[g] = 3'(i);
      end
    end
    for (int g = 15; g >= 0; g--) begin
      if (group_any[g]) scan_bank = {4'(g), group_low[g]};
    end
    scan_any = |group_any;
  end

  assign scan_emit = scan_any && look_credit;
  assign wq_pop = !scan_any && (wq_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_bits_q <= '0;
    end else if (wq_pop) begin
      scan_bits_q <= wq_mem_q[wq_rd_q].bits;
    end else if (scan_emit) begin
      scan_bits_q[scan_bank] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wq_pop) begin
      scan_round_q    <= wq_mem_q[wq_rd_q].round;
      scan_word_q     <= wq_mem_q[wq_rd_q].word;
      scan_col_base_q <= wq_mem_q[wq_rd_q].col_base;
    end
  end

  // COLUMN COMMIT LOOKUP
  // The found bit is registered before the entry address is formed, so the
  // priority encoder and the address adder sit in different cycles.
  logic                 req_valid_q;
  logic [RoundIdxW-1:0] req_round_q;
  logic [    WordW-1:0] req_word_q;
  logic [    BankW-1:0] req_bank_q;
  logic [ MechIdxW-1:0] req_col_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= scan_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_emit) begin
      req_round_q    <= scan_round_q;
      req_word_q     <= scan_word_q;
      req_bank_q     <= scan_bank;
      req_col_base_q <= scan_col_base_q;
    end
  end

  logic [         15:0] look_entry;
  logic                 look_pend_q;
  logic [RoundIdxW-1:0] look_round_q;
  logic [         15:0] look_entry_q;

  assign look_entry  = 16'(req_col_base_q) + {1'b0, req_word_q, req_bank_q};
  assign col_rd_en   = req_valid_q && (32'(look_entry) < MechEntries);
  assign col_rd_addr = ColAw'(look_entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_pend_q <= 1'b0;
    end else begin
      look_pend_q <= col_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (col_rd_en) begin
      look_round_q <= req_round_q;
      look_entry_q <= look_entry;
    end
  end

  col_cmt_t look_entry_data;
  logic     look_parity_bad;

  assign look_entry_data = col_cmt_t'(col_rd_data[31:0]);
  assign look_parity_bad = look_pend_q && (even_parity(col_rd_data[31:0]) != col_rd_data[32]);

  // COLUMN QUEUE
  typedef struct packed {
    logic [RoundIdxW-1:0] round;
    col_cmt_t             entry;
  } col_t;

  localparam int unsigned ColPtrW = $clog2(ColDepth);

  col_t [ColDepth-1:0] cq_mem_q;
  logic [ ColPtrW-1:0] cq_wr_q;
  logic [ ColPtrW-1:0] cq_rd_q;
  logic [   ColPtrW:0] cq_count_q;
  logic                cq_push;
  logic                cq_pop;

  assign cq_push = look_pend_q;
  assign look_credit = (cq_count_q + {{ColPtrW{1'b0}}, look_pend_q} + {{ColPtrW{1'b0}}, req_valid_q}) <
                       (ColPtrW + 1)'(ColDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_wr_q    <= '0;
      cq_rd_q    <= '0;
      cq_count_q <= '0;
    end else begin
      if (cq_push) cq_wr_q <= cq_wr_q + 1'b1;
      if (cq_pop) cq_rd_q <= cq_rd_q + 1'b1;
      cq_count_q <= cq_count_q + {{ColPtrW{1'b0}}, cq_push} - {{ColPtrW{1'b0}}, cq_pop};
    end
  end

  always_ff @(posedge clk) begin
    if (cq_push) begin
      cq_mem_q[cq_wr_q] <= '{round: look_round_q, entry: look_entry_data};
    end
  end

  // LIST WALKER
  // The observable and boundary lists of one column are walked side by side,
  // one entry of each per cycle.
  logic                 lw_active_q;
  logic [RoundIdxW-1:0] lw_round_q;
  logic [         11:0] lw_obs_start_q;
  logic [          3:0] lw_obs_count_q;
  logic [         11:0] lw_bnd_start_q;
  logic [          3:0] lw_bnd_count_q;
  logic [          3:0] lw_index_q;
  logic [          3:0] lw_span;
  logic                 lw_last;
  col_t                 cq_head;
  logic [          3:0] head_bnd_count;

  assign cq_head = cq_mem_q[cq_rd_q];
  assign head_bnd_count = carry_en_q ? cq_head.entry.bnd_count : '0;
  assign lw_span = (lw_obs_count_q > lw_bnd_count_q) ? lw_obs_count_q : lw_bnd_count_q;
  assign lw_last = lw_active_q && (lw_index_q + 1'b1 >= lw_span);
  assign cq_pop = (cq_count_q != '0) && (!lw_active_q || lw_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_active_q <= 1'b0;
      lw_index_q  <= '0;
    end else if (cq_pop) begin
      lw_active_q <= (cq_head.entry.obs_count != '0) || (head_bnd_count != '0);
      lw_index_q  <= '0;
    end else if (lw_active_q) begin
      lw_active_q <= !lw_last;
      lw_index_q  <= lw_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cq_pop) begin
      lw_round_q     <= cq_head.round;
      lw_obs_start_q <= cq_head.entry.obs_start;
      lw_obs_count_q <= cq_head.entry.obs_count;
      lw_bnd_start_q <= cq_head.entry.bnd_start;
      lw_bnd_count_q <= head_bnd_count;
    end
  end

  logic [12:0] obs_entry;
  logic [12:0] bnd_entry;

  assign obs_entry = {1'b0, lw_obs_start_q} + 13'(lw_index_q);
  assign bnd_entry = {1'b0, lw_bnd_start_q} + 13'(lw_index_q);
  assign obs_rd_en = lw_active_q && (lw_index_q < lw_obs_count_q) && (32'(obs_entry) < ObsEntries);
  assign bnd_rd_en = lw_active_q && (lw_index_q < lw_bnd_count_q) && (32'(bnd_entry) < BndEntries);
  assign obs_rd_addr = ObsAw'(obs_entry);
  assign bnd_rd_addr = BndAw'(bnd_entry);

  logic                 obs_pend_q;
  logic                 bnd_pend_q;
  logic [RoundIdxW-1:0] list_round_q;
  logic [         12:0] obs_entry_q;
  logic [         12:0] bnd_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_pend_q <= 1'b0;
      bnd_pend_q <= 1'b0;
    end else begin
      obs_pend_q <= obs_rd_en;
      bnd_pend_q <= bnd_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (lw_active_q) begin
      list_round_q <= lw_round_q;
      obs_entry_q  <= obs_entry;
      bnd_entry_q  <= bnd_entry;
    end
  end

  // TOGGLES
  bnd_entry_t               bnd_data;
  logic       [RoundCntW:0] bnd_target;
  logic                     obs_parity_bad;
  logic                     bnd_parity_bad;

  assign bnd_data = bnd_entry_t'(bnd_rd_data[10:0]);
  assign bnd_target = (RoundCntW + 1)'(list_round_q) + (RoundCntW + 1)'(bnd_data.delta);
  assign obs_parity_bad = obs_pend_q && ((^obs_rd_data[5:0]) != obs_rd_data[6]);
  assign bnd_parity_bad = bnd_pend_q && ((^bnd_rd_data[10:0]) != bnd_rd_data[11]);

  assign walk_obs_valid = obs_pend_q;
  assign walk_obs = obs_rd_data[5:0];
  assign walk_carry_valid = bnd_pend_q && (bnd_target >= {1'b0, commit_q});
  assign walk_carry_round = 2'(bnd_target - {1'b0, commit_q});
  assign walk_carry_det = bnd_data.det;

  // PARITY REPORTS
  // Each table is reported at its first bad word of the window. Reports of
  // different tables in one cycle all count, and the lowest table is named.
  // The report is formed before its register, so it leaves the unit from flops.
  logic           perr_valid_q;
  logic    [ 1:0] perr_count_q;
  tbl_id_e        perr_table_q;
  logic    [15:0] perr_entry_q;
  logic    [ 2:0] perr_reported_q;
  logic    [ 2:0] perr_new;
  logic    [ 1:0] perr_new_count;
  tbl_id_e        perr_new_table;
  logic    [15:0] perr_new_entry;

  assign perr_new = {bnd_parity_bad, obs_parity_bad, look_parity_bad} & ~perr_reported_q;
  assign perr_new_count = 2'(perr_new[0]) + 2'(perr_new[1]) + 2'(perr_new[2]);
  assign perr_new_table = perr_new[0] ? TblColCmt : (perr_new[1] ? TblObs : TblBnd);
  assign perr_new_entry = perr_new[0] ? look_entry_q :
                          (perr_new[1] ? 16'(obs_entry_q) : 16'(bnd_entry_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_reported_q <= '0;
    end else if (walk_start || (perr_new != '0)) begin
      perr_reported_q <= walk_start ? '0 : (perr_reported_q | perr_new);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_valid_q <= 1'b0;
      perr_count_q <= '0;
    end else if ((perr_new != '0) || perr_valid_q) begin
      perr_valid_q <= (perr_new != '0);
      perr_count_q <= perr_new_count;
    end
  end

  always_ff @(posedge clk) begin
    if (perr_new != '0) begin
      perr_table_q <= perr_new_table;
      perr_entry_q <= perr_new_entry;
    end
  end

  assign walk_parity_valid = perr_valid_q;
  assign walk_parity_count = perr_count_q;
  assign walk_parity_table = perr_table_q;
  assign walk_parity_entry = perr_entry_q;

  // COMPLETION
  logic busy;
  assign busy = (it_state_q != ItIdle) || fetch_sent_q || fetch_pend_q || (wq_count_q != '0) ||
                scan_any || req_valid_q || look_pend_q || (cq_count_q != '0) || lw_active_q ||
                obs_pend_q || bnd_pend_q || perr_valid_q;

  logic busy_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy || walk_start;
    end
  end

  assign walk_done = busy_q && !busy && !walk_start;

endmodule
