// Mechanism path of the prior generator: job, round walk, mechanism lists and their decode.
module lbv_prior_gen_mech
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx = 8,
    parameter int unsigned SlotWords = 160,
    parameter int unsigned MechEntries = 32768,
    parameter int unsigned NumSchedules = 256,
    parameter bit HasHeat = 1'b1,
    localparam int unsigned Groups = NumBanks / PriorLanes,  // 8 lane groups per word
    localparam int unsigned GroupW = $clog2(Groups),
    localparam int unsigned SchedIdW = (NumSchedules > 1) ? $clog2(NumSchedules) : 1
) (
    input logic clk,
    input logic rst_n,

    // start and done
    input  logic sch_pg_start_valid,
    output logic sch_pg_start_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the job travels whole, its layout fields are taken
    input  job_t sch_pg_start_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic sch_pg_start_half,
    output logic pg_sch_done,
    output logic pg_sch_done_parity,

    // configuration and tables
    input ctx_cfg_t  [      NumCtx-1:0] regs_pg_cfg,
    input tmpl_dir_t [MaxTemplates-1:0] regs_pg_tmpl,
    input logic                         regs_all_tbl_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the mechanism lists have one bank
    input tbl_wr_t                      regs_all_tbl,
    /* verilator lint_on UNUSEDSIGNAL */

    // schedule path
    output logic                                                 mech_sched_job_start,
    output logic                                                 mech_sched_dir_rd_en,
    output logic    [  SchedIdW-1:0]                             mech_sched_dir_rd_sched,
    output logic                                                 mech_sched_fill_start,
    output logic                                                 mech_sched_fill_half,
    input  logic                                                 sched_mech_fill_busy,
    input  logic                                                 sched_mech_fill_done,
    output logic                                                 mech_sched_rd_en,
    output logic                                                 mech_sched_rd_half,
    output logic    [PriorLanes-1:0][MechPerCol-1:0][SchedW-1:0] mech_sched_rd_slot,
    input  logic    [PriorLanes-1:0][MechPerCol-1:0]             sched_mech_idle_sign,
    input  mag_t    [PriorLanes-1:0][MechPerCol-1:0]             sched_mech_idle_mag,
    input  logic    [PriorLanes-1:0][MechPerCol-1:0]             sched_mech_idle_bad,
    input  logic    [PriorLanes-1:0][MechPerCol-1:0]             sched_mech_transport_sign,
    input  mag_t    [PriorLanes-1:0][MechPerCol-1:0]             sched_mech_transport_mag,
    input  logic    [PriorLanes-1:0][MechPerCol-1:0]             sched_mech_transport_bad,
    input  logic                                                 sched_mech_parity_valid,
    input  logic    [           1:0]                             sched_mech_parity_count,
    input  tbl_id_e                                              sched_mech_parity_table,
    input  logic    [          15:0]                             sched_mech_parity_entry,

    // merge lanes
    output logic [           3:0]                 mech_lane_stage_en,
    output logic [PriorLanes-1:0][MechPerCol-1:0] mech_lane_valid,
    output logic [PriorLanes-1:0][MechPerCol-1:0] mech_lane_sign,
    output mag_t [PriorLanes-1:0][MechPerCol-1:0] mech_lane_mag,

    // prior buffer write, at the last merge stage
    output logic              mech_buffer_valid,
    output logic [ WordW-1:0] mech_buffer_word,
    output logic [GroupW-1:0] mech_buffer_group,
    output logic              mech_buffer_half,

    // table parity errors
    output logic           pg_regs_parity_valid,
    output logic    [ 2:0] pg_regs_parity_count,
    output tbl_id_e        pg_regs_parity_table,
    output logic    [15:0] pg_regs_parity_entry
);

  localparam int unsigned LaneW = $clog2(PriorLanes);
  localparam int unsigned MechRows = MechEntries / PriorLanes;
  localparam int unsigned MechAddrW = $clog2(MechRows);
  localparam int unsigned MechBits = $bits(mech_entry_t);

  typedef struct packed {
    logic        parity_high;
    logic        parity_low;
    logic [7:0]  high;         // bits 39:32 of the entry
    logic [31:0] low;
  } mech_word_t;

  localparam int unsigned MechWordW = $bits(mech_word_t);

  // MECHANISM TABLE WRITES
  // A write can end two entries, which are consecutive and so land in different lane RAMs. An
  // entry that ends in lane k takes its low word from lane k-1 when that lane holds it, and from
  // the word kept from an earlier write otherwise.
  logic       [          31:0]                tbl_low_q;
  logic                                       tbl_low_parity_q;
  logic       [  TblLanes-1:0]                tbl_mech;
  logic       [  TblLanes-1:0]                tbl_low_lane;
  logic                                       tbl_low_take;
  logic       [          31:0]                tbl_low_data;
  logic                                       tbl_low_parity;
  mech_word_t [  TblLanes-1:0]                tbl_lane_word;
  logic       [PriorLanes-1:0]                tbl_store;
  logic       [PriorLanes-1:0][MechAddrW-1:0] tbl_row;
  mech_word_t [PriorLanes-1:0]                tbl_word;

  always_comb begin
    tbl_low_take   = 1'b0;
    tbl_low_data   = '0;
    tbl_low_parity = 1'b0;
    for (int j = 0; j < TblLanes; j++) begin
      tbl_mech[j] = regs_all_tbl_valid && regs_all_tbl.valid[j] &&
          (regs_all_tbl.table_id == TblMech) && (regs_all_tbl.lane[j].entry < 16'(MechEntries));
      tbl_low_lane[j] = tbl_mech[j] && (regs_all_tbl.lane[j].word == 7'd0);
      if (tbl_low_lane[j]) begin
        tbl_low_take   = 1'b1;
        tbl_low_data   = regs_all_tbl.lane[j].data;
        tbl_low_parity = regs_all_tbl.lane[j].parity;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_low_take) begin
      tbl_low_q        <= tbl_low_data;
      tbl_low_parity_q <= tbl_low_parity;
    end
  end

  // Bits 31:8 of word 1 are dropped, so they are folded out of its parity bit.
  always_comb begin
    for (int j = 0; j < TblLanes; j++) begin
      tbl_lane_word[j] = '{
          parity_high: regs_all_tbl.lane[j].parity ^ (^regs_all_tbl.lane[j].data[31:8]),
          parity_low: tbl_low_parity_q,
          high: regs_all_tbl.lane[j].data[7:0],
          low: tbl_low_q
      };
    end
    for (int j = 1; j < TblLanes; j++) begin
      if (tbl_low_lane[j-1]) begin
        tbl_lane_word[j].parity_low = regs_all_tbl.lane[j-1].parity;
        tbl_lane_word[j].low = regs_all_tbl.lane[j-1].data;
      end
    end
  end

  for (genvar l = 0; l < PriorLanes; l++) begin : g_mech_wr
    always_comb begin
      tbl_store[l] = 1'b0;
      tbl_row[l]   = '0;
      tbl_word[l]  = '0;
      for (int j = 0; j < TblLanes; j++) begin
        if (tbl_mech[j] && regs_all_tbl.lane[j].last &&
            (regs_all_tbl.lane[j].entry[LaneW-1:0] == LaneW'(l))) begin
          tbl_store[l] = 1'b1;
          tbl_row[l]   = MechAddrW'(regs_all_tbl.lane[j].entry >> LaneW);
          tbl_word[l]  = tbl_lane_word[j];
        end
      end
    end
  end : g_mech_wr

  // JOB STATE
  logic                                      busy_q;
  logic                                      start_take;
  logic                                      half_q;
  logic [NumPositions*TmplW-1:0]             pos_map_q;
  logic [         RoundCntW-1:0]             rounds_q;
  logic                                      exp_first_q;
  logic                                      exp_last_q;
  logic [         MaxRounds-1:0][SchedW-1:0] sched_q;  // schedule ID of each round
  logic                                      parity_seen_q;

  assign sch_pg_start_ready = !busy_q;
  assign start_take = sch_pg_start_valid && sch_pg_start_ready;

  always_ff @(posedge clk) begin
    if (start_take) begin
      half_q      <= sch_pg_start_half;
      pos_map_q   <= regs_pg_cfg[sch_pg_start_job.ctx].pos_map;
      rounds_q    <= sch_pg_start_job.rounds;
      exp_first_q <= sch_pg_start_job.flags.exp_first;
      exp_last_q  <= sch_pg_start_job.flags.exp_last;
      sched_q     <= sch_pg_start_job.sched;
    end
  end

  // ROUND LOOKAHEAD
  // The template of the next round is fetched while the current one issues, so rounds follow
  // each other without a gap (a round issues for at least eight cycles).
  logic      [RoundCntW-1:0] look_round_q;
  logic                      next_valid_q;
  logic      [    WordW-1:0] next_words_q;
  logic      [MechAddrW-1:0] next_row_q;
  logic                      next_fill_q;  // the round needs a slot fill
  logic                      next_half_q;  // scratch half of the round
  logic                      next_filled_q;
  logic                      look;
  logic                      look_fill;
  logic      [   SchedW-1:0] look_sched;
  logic                      next_take;
  /* verilator lint_off UNUSEDSIGNAL */  // block size and column base only
  tmpl_dir_t                 look_tmpl;
  /* verilator lint_on UNUSEDSIGNAL */

  assign look_tmpl = regs_pg_tmpl[pos_template(
      pos_map_q, round_position(RoundIdxW'(look_round_q), rounds_q, exp_first_q, exp_last_q)
  )];
  assign look = busy_q && (look_round_q < rounds_q) && (!next_valid_q || next_take);
  assign look_sched = sched_q[RoundIdxW'(look_round_q)];

  // A round fills a scratch half only when its schedule differs from the last one filled in this
  // window. Rounds without columns need no slots and leave the scratch alone.
  logic              tag_valid_q;
  logic [SchedW-1:0] tag_sched_q;
  logic              tag_half_q;

  assign look_fill = (look_tmpl.words != '0) && (!tag_valid_q || (look_sched != tag_sched_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
      tag_half_q  <= 1'b0;
    end else if (start_take || (look && look_fill)) begin
      tag_valid_q <= !start_take;
      tag_half_q  <= !start_take && !tag_half_q;
    end
  end

  always_ff @(posedge clk) begin
    if (look && look_fill) begin
      tag_sched_q <= look_sched;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_round_q <= '0;
    end else if (start_take || look) begin
      look_round_q <= start_take ? '0 : look_round_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else if (start_take || look || next_take) begin
      next_valid_q <= !start_take && look;
    end
  end

  always_ff @(posedge clk) begin
    if (look) begin
      next_words_q <= look_tmpl.words;
      next_row_q   <= MechAddrW'(look_tmpl.col_base >> LaneW);
      next_fill_q  <= look_fill;
      next_half_q  <= look_fill ? !tag_half_q : tag_half_q;
    end
  end

  // ADDRESS WALK
  logic                 cur_valid_q;
  logic [    WordW-1:0] cur_words_q;
  logic [MechAddrW-1:0] cur_row_q;  // mechanism row of the current word, group 0
  logic [    WordW-1:0] cur_word_q;
  logic [   GroupW-1:0] group_q;
  logic [    WordW-1:0] buf_word_q;
  logic                 cur_half_q;
  logic                 next_ready;
  logic                 room;
  logic                 issue;
  logic                 word_end;
  logic                 round_end;
  logic                 walk_pending;

  assign room = buf_word_q < WordW'(SlotWords);
  assign issue = busy_q && cur_valid_q && room;
  assign word_end = issue && (group_q == GroupW'(Groups - 1));
  assign round_end = word_end && (cur_word_q == cur_words_q - 1'b1);
  assign next_ready = !next_fill_q || next_filled_q || sched_mech_fill_done;
  assign next_take = busy_q && next_valid_q && next_ready && (!cur_valid_q || round_end);
  assign walk_pending = room && (cur_valid_q || next_valid_q || (look_round_q < rounds_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (start_take || next_take || round_end) begin
      cur_valid_q <= !start_take && next_take && (next_words_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (next_take) begin
      cur_words_q <= next_words_q;
      cur_half_q  <= next_half_q;
    end
  end

  always_ff @(posedge clk) begin
    if (next_take || word_end) begin
      cur_row_q <= next_take ? next_row_q : cur_row_q + MechAddrW'(Groups);
    end
  end

  always_ff @(posedge clk) begin
    if (next_take || word_end) begin
      cur_word_q <= next_take ? '0 : cur_word_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
    end else if (start_take || issue) begin
      group_q <= start_take ? '0 : group_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_word_q <= '0;
    end else if (start_take || word_end) begin
      buf_word_q <= start_take ? '0 : buf_word_q + 1'b1;
    end
  end

  // SLOT FILL
  assign mech_sched_fill_start = busy_q && next_valid_q && next_fill_q && !next_filled_q &&
      !sched_mech_fill_busy && room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_filled_q <= 1'b0;
    end else if (start_take || look || sched_mech_fill_done) begin
      next_filled_q <= !start_take && !look && sched_mech_fill_done;
    end
  end

  // MECHANISM READ (stage 0 address, stage 1 data)
  logic [MechAddrW-1:0] rd_row;
  mech_word_t [PriorLanes-1:0] rd_word;

  assign rd_row = cur_row_q + MechAddrW'(group_q);

  // The lists are structural, written only under the grant, when no job reads them, so a
  // single-port RAM serves both.
  for (genvar l = 0; l < PriorLanes; l++) begin : g_mech
    lbv_ram_1rw_ports #(
        .Depth(MechRows),
        .Width(MechWordW)
    ) u_mech_ram (
        .clk    (clk),
        .wr_en  (tbl_store[l]),
        .wr_addr(tbl_row[l]),
        .wr_data(tbl_word[l]),
        .rd_en  (issue),
        .rd_addr(rd_row),
        .rd_data(rd_word[l])
    );
  end : g_mech

  // PIPELINE CONTROL
  // Stage 1 has the RAM data, stage 2 the registered mechanism word, stage 3 the word and its slot
  // values, stage 4 the decoded mechanisms, stages 5 to 8 the merge lanes.
  localparam int unsigned Stages = 8;

  typedef struct packed {
    logic [WordW-1:0]  word;
    logic [GroupW-1:0] group;
    logic              half;   // slot scratch half
  } fill_meta_t;

  logic       [     Stages:1] stage_valid_q;
  fill_meta_t [     Stages:1] stage_meta_q;
  logic       [MechAddrW-1:0] stage1_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (issue || (stage_valid_q != '0)) begin
      stage_valid_q <= {stage_valid_q[Stages-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      stage_meta_q[1] <= '{word: buf_word_q, group: group_q, half: cur_half_q};
      stage1_row_q    <= rd_row;
    end
  end

  for (genvar s = 2; s <= Stages; s++) begin : g_meta
    always_ff @(posedge clk) begin
      if (stage_valid_q[s-1]) begin
        stage_meta_q[s] <= stage_meta_q[s-1];
      end
    end
  end : g_meta

  // SCHEDULE PATH
  assign mech_sched_job_start = start_take;
  assign mech_sched_dir_rd_en = look;
  assign mech_sched_dir_rd_sched = SchedIdW'(look_sched);
  assign mech_sched_fill_half = next_half_q;
  assign mech_sched_rd_en = stage_valid_q[1];
  assign mech_sched_rd_half = stage_meta_q[1].half;

  // PARITY CHECK (stage 1)
  logic        [PriorLanes-1:0] parity_bad;
  mech_entry_t [PriorLanes-1:0] stage1_entry;
  mech_entry_t [PriorLanes-1:0] stage2_entry_q;
  mech_entry_t [PriorLanes-1:0] stage3_entry_q;
  logic                         parity_valid_q;
  logic        [          15:0] parity_entry_q;
  logic        [     LaneW-1:0] parity_lane;

  for (genvar l = 0; l < PriorLanes; l++) begin : g_read
    assign stage1_entry[l] = mech_entry_t'(MechBits'({rd_word[l].high, rd_word[l].low}));
    assign parity_bad[l] = ((^rd_word[l].low) != rd_word[l].parity_low) ||
        ((^rd_word[l].high) != rd_word[l].parity_high);
  end : g_read

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      stage2_entry_q <= stage1_entry;
    end
  end

  // SLOT NUMBERS (stage 1)
  // The slot numbers leave straight from the RAM's read data. The schedule path registers them
  // before its 256:1 scratch select, because the RAM, its read select and the scratch select do
  // not fit in a cycle.
  for (genvar l = 0; l < PriorLanes; l++) begin : g_slot_lane
    for (genvar m = 0; m < MechPerCol; m++) begin : g_slot
      assign mech_sched_rd_slot[l][m] = stage1_entry[l].mech[m].arg;
    end : g_slot
  end : g_slot_lane

  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      stage3_entry_q <= stage2_entry_q;
    end
  end

  // DECODE (stage 3 to 4)
  logic [PriorLanes-1:0][MechPerCol-1:0] slot_bad;
  logic [PriorLanes-1:0][MechPerCol-1:0] mech_valid_q;
  logic [PriorLanes-1:0][MechPerCol-1:0] mech_sign_q;
  mag_t [PriorLanes-1:0][MechPerCol-1:0] mech_mag_q;
  logic [PriorLanes-1:0]                 lane_slot_bad_q;
  logic                                  slot_bad_q;

  for (genvar l = 0; l < PriorLanes; l++) begin : g_decode
    for (genvar m = 0; m < MechPerCol; m++) begin : g_mech_decode
      mech_t mech;
      logic  static_sign;
      mag_t  static_mag;
      logic  valid;
      logic  sign;
      mag_t  mag;

      assign mech = stage3_entry_q[l].mech[m];
      assign static_sign = mech.arg[LlrW-1];

      // A table value of -128 is read as -127.
      always_comb begin
        if (mech.arg == 8'h80) begin
          static_mag = mag_t'(LlrMax);
        end else if (static_sign) begin
          static_mag = mag_t'(-mech.arg);
        end else begin
          static_mag = mag_t'(mech.arg);
        end
      end

      // Without the heating term a transport mechanism is skipped.
      always_comb begin
        valid = 1'b0;
        sign = static_sign;
        mag = static_mag;
        slot_bad[l][m] = 1'b0;
        case (mech.kind)
          MechStatic: begin
            valid = 1'b1;
          end
          MechIdle: begin
            valid = 1'b1;
            sign = sched_mech_idle_sign[l][m];
            mag = sched_mech_idle_mag[l][m];
            slot_bad[l][m] = sched_mech_idle_bad[l][m];
          end
          MechTransport: begin
            valid = HasHeat;
            sign = sched_mech_transport_sign[l][m];
            mag = sched_mech_transport_mag[l][m];
            slot_bad[l][m] = HasHeat && sched_mech_transport_bad[l][m];
          end
          default: begin
            valid = 1'b0;
          end
        endcase
      end

      always_ff @(posedge clk) begin
        if (stage_valid_q[3]) begin
          mech_valid_q[l][m] <= valid;
          mech_sign_q[l][m]  <= sign;
          mech_mag_q[l][m]   <= mag;
        end
      end
    end : g_mech_decode
  end : g_decode

  always_comb begin
    parity_lane = '0;
    for (int l = PriorLanes - 1; l >= 0; l--) begin
      if (parity_bad[l]) begin
        parity_lane = LaneW'(l);
      end
    end
  end

  // The mechanism table is reported at its first bad word of the job.
  logic mech_reported_q;
  logic mech_report;

  assign mech_report = stage_valid_q[1] && (parity_bad != '0) && !mech_reported_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mech_reported_q <= 1'b0;
    end else if (start_take || mech_report) begin
      mech_reported_q <= !start_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_valid_q <= 1'b0;
    end else if (stage_valid_q[1] || parity_valid_q) begin
      parity_valid_q <= mech_report;
    end
  end

  // A bad slot is gathered per lane at stage 4 and for the word at stage 5, to keep the OR over
  // every mechanism out of the kind select's cycle. It is only marked in the job's done, long after.
  always_ff @(posedge clk) begin
    if (stage_valid_q[3]) begin
      for (int l = 0; l < PriorLanes; l++) begin
        lane_slot_bad_q[l] <= (slot_bad[l] != '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_bad_q <= 1'b0;
    end else if (stage_valid_q[4] || slot_bad_q) begin
      slot_bad_q <= stage_valid_q[4] && (lane_slot_bad_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      parity_entry_q <= 16'({stage1_row_q, parity_lane});
    end
  end

  // A mechanism report and schedule-path reports of one cycle all count; the mechanism table is
  // named first.
  assign pg_regs_parity_valid = parity_valid_q || sched_mech_parity_valid;
  assign pg_regs_parity_count = 3'(parity_valid_q) +
      (sched_mech_parity_valid ? 3'(sched_mech_parity_count) : 3'd0);
  assign pg_regs_parity_table = parity_valid_q ? TblMech : sched_mech_parity_table;
  assign pg_regs_parity_entry = parity_valid_q ? parity_entry_q : sched_mech_parity_entry;

  // MERGE LANES AND PRIOR BUFFER
  assign mech_lane_stage_en = stage_valid_q[7:4];
  assign mech_lane_valid = mech_valid_q;
  assign mech_lane_sign = mech_sign_q;
  assign mech_lane_mag = mech_mag_q;

  assign mech_buffer_valid = stage_valid_q[Stages];
  assign mech_buffer_word = stage_meta_q[Stages].word;
  assign mech_buffer_group = stage_meta_q[Stages].group;
  assign mech_buffer_half = half_q;

  // DONE
  logic done_q;
  logic finish;

  assign finish = busy_q && !start_take && !walk_pending && (stage_valid_q == '0) &&
      !sched_mech_fill_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start_take || finish) begin
      busy_q <= start_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (finish || done_q) begin
      done_q <= finish;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_seen_q <= 1'b0;
    end else if (start_take || parity_valid_q || slot_bad_q) begin
      parity_seen_q <= !start_take;
    end
  end

  assign pg_sch_done = done_q;
  assign pg_sch_done_parity = parity_seen_q;

endmodule
