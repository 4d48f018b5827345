// Detector loader: lays out the window's graph and fills a detector buffer from the ingest ring.
module lbv_graph_store_load
  import lbv_pkg::*;
#(
    parameter  int unsigned NumCtx     = 8,
    parameter  int unsigned SlotWords  = 160,
    parameter  int unsigned CsWords    = 512,
    parameter  int unsigned NumRecords = 768,
    localparam int unsigned BeatW      = 6     // beat of the detector vector
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  ctx_cfg_t  [      NumCtx-1:0]                              regs_gs_cfg,
    input  tmpl_dir_t [MaxTemplates-1:0]                              regs_gs_tmpl,
    // load requests
    input  logic                                                      sch_eng_load_valid,
    output logic                                                      sch_eng_load_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // a job also carries the other units' fields
    input  job_t                                                      sch_eng_load_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                      sch_eng_load_buf,
    input  logic                                                      sch_eng_load_hold,
    input  logic                                                      sch_eng_load_cancel,
    output logic                                                      eng_sch_loaded,
    // ring reads
    output logic                                                      eng_ing_rd_valid,
    input  logic                                                      eng_ing_rd_ready,
    output logic      [        CtxW-1:0]                              eng_ing_rd_ctx,
    output logic      [   RingAddrW-1:0]                              eng_ing_rd_addr,
    input  logic                                                      ing_eng_rd_valid,
    input  logic      [            63:0]                              ing_eng_rd_data,
    // layout of each buffer
    output logic      [             1:0][       WordW:0]              gs_eng_words,
    output logic      [             1:0][   WinRowW-1:0]              gs_eng_rows,
    output logic      [             1:0]                              gs_eng_layout_error,
    output logic      [             1:0]                              gs_eng_laid,
    output logic      [             1:0]                              gs_eng_filled,
    output logic      [             1:0]                              gs_eng_cancelled,
    output logic                                                      gs_eng_load_owed,
    output logic      [             1:0][DetVecBits-1:0]              load_issue_det,
    output logic      [             1:0][ MaxRounds-1:0][  WordW-1:0] load_issue_base,
    output logic      [             1:0][ MaxRounds-1:0][  WordW-1:0] load_issue_words,
    output logic      [             1:0][ MaxRounds-1:0][CsSlotW-1:0] load_issue_cs_base,
    output logic      [             1:0][ MaxRounds-1:0][CsSlotW-1:0] load_issue_cs_words,
    output logic      [             1:0][ MaxRounds-1:0][  BeatW-1:0] load_issue_det_beat,
    output logic      [             1:0][ MaxRounds-1:0][   RecW-1:0] load_issue_rec_base,
    output logic      [             1:0][ MaxRounds-1:0][   RecW-1:0] load_issue_rec_end
);

  localparam int unsigned Beats = DetVecBits / 64;
  localparam int unsigned BeatCountW = BeatW + 1;
  localparam int unsigned WordSumW = WordW + RoundIdxW + 1;
  localparam int unsigned CsSumW = CsSlotW + RoundIdxW + 1;
  localparam int unsigned RowSumW = RowW + RoundIdxW + 1;
  localparam int unsigned RowMax = MaxRows;
  localparam int unsigned HeadRounds = 3;  // rounds that a carry reaches

  // REQUEST
  logic busy_q;
  logic [CtxW-1:0] ctx_q;
  logic [RoundCntW-1:0] rounds_q;
  logic [BprW-1:0] bpr_q;
  logic [RingAddrW-1:0] ring_base_q;
  logic exp_first_q;
  logic exp_last_q;
  logic buf_q;
  logic [BeatCountW-1:0] beats_q;  // beats to read, at most one buffer
  logic beats_over_q;  // the window needs more beats than a buffer holds
  logic [BeatCountW-1:0] tail_q;  // beats read before the carry
  logic [BeatCountW-1:0] requested_q;
  logic [BeatCountW-1:0] received_q;
  logic [BeatCountW-1:0] rd_index_q;  // beat of the next read
  logic [BeatCountW-1:0] wr_index_q;  // beat of the next read data
  logic owed_q;
  logic sized_q;  // beats, tail and first index taken from the registered job
  logic accept;
  logic finish;
  logic walk_done;
  logic walk_end;
  logic [RoundCntW+BprW-1:0] job_beats;
  logic [RoundCntW+BprW-1:0] job_head;
  logic [BeatCountW-1:0] job_beats_kept;
  logic [BeatCountW-1:0] job_head_kept;

  assign sch_eng_load_ready = !busy_q;
  assign accept = sch_eng_load_valid && !busy_q;
  assign job_beats = rounds_q * bpr_q;
  assign job_head = (RoundCntW + BprW)'((rounds_q > RoundCntW'(HeadRounds)) ?
      RoundCntW'(HeadRounds) : rounds_q) * (RoundCntW + BprW)'(bpr_q);
  assign job_beats_kept = (job_beats > (RoundCntW + BprW)'(Beats)) ? BeatCountW'(Beats)
                                                                  : BeatCountW'(job_beats);
  assign job_head_kept = (job_head > (RoundCntW + BprW)'(job_beats_kept)) ? job_beats_kept
                                                                         : BeatCountW'(job_head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      ctx_q       <= '0;
      rounds_q    <= '0;
      bpr_q       <= '0;
      ring_base_q <= '0;
      exp_first_q <= 1'b0;
      exp_last_q  <= 1'b0;
      buf_q       <= 1'b0;
    end else if (accept) begin
      busy_q <= 1'b1;
      ctx_q <= sch_eng_load_job.ctx;
      rounds_q <= sch_eng_load_job.rounds;
      bpr_q <= sch_eng_load_job.bpr;
      ring_base_q <= sch_eng_load_job.ring_base;
      exp_first_q <= sch_eng_load_job.flags.exp_first;
      exp_last_q <= sch_eng_load_job.flags.exp_last;
      buf_q <= sch_eng_load_buf;
    end else if (finish) begin
      busy_q <= 1'b0;
    end
  end

  // SIZES
  // Taken in the cycle after the accept from the registered job, so that the job's multiply
  // starts at a register and not at the scheduler's RAM. The first ring read waits for them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sized_q      <= 1'b0;
      beats_q      <= '0;
      beats_over_q <= 1'b0;
      tail_q       <= '0;
    end else if (accept) begin
      sized_q <= 1'b0;
    end else if (busy_q && !sized_q) begin
      sized_q      <= 1'b1;
      beats_over_q <= job_beats > (RoundCntW + BprW)'(Beats);
      beats_q      <= job_beats_kept;
      tail_q       <= job_beats_kept - job_head_kept;
    end
  end

  // RING READS
  // The tail (rounds 3 and up) is read first, then the head, which waits while
  // the scheduler holds it for the carry. Read data returns in request order,
  // so the write index walks the same sequence. A cancelled load issues no
  // further read and ends once the reads in flight are back.
  logic in_head;
  logic [BeatCountW-1:0] first_index;

  assign in_head = (requested_q >= tail_q);
  assign first_index = (job_head_kept < job_beats_kept) ? job_head_kept : '0;
  assign eng_ing_rd_valid = busy_q && sized_q && !sch_eng_load_cancel && (requested_q != beats_q) &&
                            !(in_head && sch_eng_load_hold);
  assign eng_ing_rd_ctx = ctx_q;
  assign eng_ing_rd_addr = ring_base_q + RingAddrW'(rd_index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested_q <= '0;
      received_q  <= '0;
      rd_index_q  <= '0;
      wr_index_q  <= '0;
      owed_q      <= 1'b0;
    end else if (accept) begin
      requested_q <= '0;
      received_q  <= '0;
      owed_q      <= 1'b0;
    end else if (busy_q && !sized_q) begin
      rd_index_q <= first_index;
      wr_index_q <= first_index;
      if (sch_eng_load_hold) owed_q <= 1'b1;
    end else begin
      if (eng_ing_rd_valid && eng_ing_rd_ready) begin
        requested_q <= requested_q + 1'b1;
        rd_index_q  <= (rd_index_q + 1'b1 == beats_q) ? '0 : rd_index_q + 1'b1;
      end
      if (busy_q && ing_eng_rd_valid) begin
        received_q <= received_q + 1'b1;
        wr_index_q <= (wr_index_q + 1'b1 == beats_q) ? '0 : wr_index_q + 1'b1;
      end
      if (busy_q && sch_eng_load_hold) owed_q <= 1'b1;
    end
  end

  assign gs_eng_load_owed = busy_q && (owed_q || sch_eng_load_hold);

  // DETECTOR BUFFERS
  // Beat i of the window lands at bits 64i, so round j starts at beat j * bpr.
  logic [1:0][DetVecBits-1:0] det_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (accept && (sch_eng_load_buf == 1'(b))) begin
        det_q[b] <= '0;
      end else if (busy_q && ing_eng_rd_valid && (buf_q == 1'(b))) begin
        for (int i = 0; i < Beats; i++) begin
          if (wr_index_q == BeatCountW'(i)) begin
            det_q[b][i*64+:64] <= ing_eng_rd_data;
          end
        end
      end
    end
  end

  assign load_issue_det = det_q;

  // LAYOUT WALK
  // One round per cycle in two stages: the round's template from the position map, then the
  // running sums of block words, check-state words, rows and detector beats.
  logic [RoundCntW-1:0] walk_round_q;
  logic [NumPositions*TmplW-1:0] pos_map;
  logic [4:0] walk_position;
  logic [TmplW-1:0] walk_index;

  assign walk_done = (walk_round_q == rounds_q) || (walk_round_q == RoundCntW'(MaxRounds));
  assign pos_map = (int'(ctx_q) < NumCtx) ? regs_gs_cfg[ctx_q].pos_map : '0;
  assign walk_position = round_position(
      walk_round_q[RoundIdxW-1:0], rounds_q, exp_first_q, exp_last_q
  );
  assign walk_index = pos_template(pos_map, walk_position);

  // Template stage
  logic tmpl_valid_q;
  logic [RoundIdxW-1:0] tmpl_round_q;
  logic [TmplW-1:0] tmpl_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_round_q <= '0;
      tmpl_valid_q <= 1'b0;
      tmpl_round_q <= '0;
      tmpl_index_q <= '0;
    end else if (accept) begin
      walk_round_q <= '0;
      tmpl_valid_q <= 1'b0;
    end else begin
      tmpl_valid_q <= busy_q && !walk_done;
      if (busy_q && !walk_done) begin
        walk_round_q <= walk_round_q + 1'b1;
        tmpl_round_q <= walk_round_q[RoundIdxW-1:0];
        tmpl_index_q <= walk_index;
      end
    end
  end

  // Sum stage
  logic [WordSumW-1:0] word_sum_q;
  logic [CsSumW-1:0] cs_sum_q;
  logic [RowSumW-1:0] row_sum_q;
  logic [BeatW-1:0] beat_sum_q;
  logic record_over_q;
  logic [WordW-1:0] tmpl_words;
  logic [CsSlotW-1:0] tmpl_cs_words;
  logic [RowW-1:0] tmpl_rows;
  logic [RecW-1:0] tmpl_rec_base;
  logic [RecW:0] tmpl_rec_end;

  // The directory is registered on entry, because its port pair leaves the reader too little
  // of the cycle for the 16-way select and the sums. It is written only under the structural
  // grant, many cycles before any window's walk reads it.
  tmpl_dir_t [MaxTemplates-1:0] tmpl_dir_q;

  always_ff @(posedge clk) begin
    tmpl_dir_q <= regs_gs_tmpl;
  end

  assign tmpl_words = tmpl_dir_q[tmpl_index_q].words;
  assign tmpl_cs_words = tmpl_dir_q[tmpl_index_q].cs_words;
  assign tmpl_rows = tmpl_dir_q[tmpl_index_q].rows;
  assign tmpl_rec_base = tmpl_dir_q[tmpl_index_q].rec_base;
  assign tmpl_rec_end = {1'b0, tmpl_rec_base} + {1'b0, tmpl_dir_q[tmpl_index_q].rec_count};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_sum_q    <= '0;
      cs_sum_q      <= '0;
      row_sum_q     <= '0;
      beat_sum_q    <= '0;
      record_over_q <= 1'b0;
    end else if (accept) begin
      word_sum_q    <= '0;
      cs_sum_q      <= '0;
      row_sum_q     <= '0;
      beat_sum_q    <= '0;
      record_over_q <= 1'b0;
    end else if (tmpl_valid_q) begin
      word_sum_q    <= word_sum_q + WordSumW'(tmpl_words);
      cs_sum_q      <= cs_sum_q + CsSumW'(tmpl_cs_words);
      row_sum_q     <= row_sum_q + RowSumW'(tmpl_rows);
      beat_sum_q    <= beat_sum_q + BeatW'(bpr_q);
      record_over_q <= record_over_q || (int'(tmpl_rec_end) > NumRecords);
    end
  end

  // Per-round layout; the sums are exact only when the window has no layout error.
  logic [1:0][MaxRounds-1:0][WordW-1:0] base_q;
  logic [1:0][MaxRounds-1:0][WordW-1:0] words_q;
  logic [1:0][MaxRounds-1:0][CsSlotW-1:0] cs_base_q;
  logic [1:0][MaxRounds-1:0][CsSlotW-1:0] cs_words_q;
  logic [1:0][MaxRounds-1:0][BeatW-1:0] det_beat_q;
  logic [1:0][MaxRounds-1:0][RecW-1:0] rec_base_q;
  logic [1:0][MaxRounds-1:0][RecW-1:0] rec_end_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int j = 0; j < MaxRounds; j++) begin
        if (tmpl_valid_q && (buf_q == 1'(b)) && (tmpl_round_q == RoundIdxW'(j))) begin
          base_q[b][j]     <= word_sum_q[WordW-1:0];
          words_q[b][j]    <= tmpl_words;
          cs_base_q[b][j]  <= cs_sum_q[CsSlotW-1:0];
          cs_words_q[b][j] <= tmpl_cs_words;
          det_beat_q[b][j] <= beat_sum_q;
          rec_base_q[b][j] <= tmpl_rec_base;
          rec_end_q[b][j]  <= tmpl_rec_end[RecW-1:0];
        end
      end
    end
  end

  assign load_issue_base     = base_q;
  assign load_issue_words    = words_q;
  assign load_issue_cs_base  = cs_base_q;
  assign load_issue_cs_words = cs_words_q;
  assign load_issue_det_beat = det_beat_q;
  assign load_issue_rec_base = rec_base_q;
  assign load_issue_rec_end  = rec_end_q;

  // TOTALS AND LAYOUT ERROR
  // The layout is registered as the walk ends, so that the decode can start
  // before the detectors are read.
  logic layout_error;
  logic [1:0] laid_q;
  logic [1:0] filled_q;
  logic [1:0] cancelled_q;

  assign walk_end = busy_q && sized_q && walk_done && !tmpl_valid_q && !laid_q[buf_q];
  assign finish = busy_q && laid_q[buf_q] && (received_q == requested_q) &&
                  ((requested_q == beats_q) || sch_eng_load_cancel);
  assign layout_error = (word_sum_q > WordSumW'(SlotWords)) || (cs_sum_q > CsSumW'(CsWords))
                        || (row_sum_q > RowSumW'(RowMax)) || record_over_q || beats_over_q
                        || (rounds_q == '0) || (rounds_q > RoundCntW'(MaxRounds));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      laid_q      <= '0;
      filled_q    <= '0;
      cancelled_q <= '0;
    end else if (accept) begin
      laid_q[sch_eng_load_buf]      <= 1'b0;
      filled_q[sch_eng_load_buf]    <= 1'b0;
      cancelled_q[sch_eng_load_buf] <= 1'b0;
    end else begin
      if (walk_end) laid_q[buf_q] <= 1'b1;
      if (finish) begin
        filled_q[buf_q]    <= 1'b1;
        cancelled_q[buf_q] <= sch_eng_load_cancel;
      end
    end
  end

  assign gs_eng_laid = laid_q;
  assign gs_eng_filled = filled_q;
  assign gs_eng_cancelled = cancelled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gs_eng_words        <= '0;
      gs_eng_rows         <= '0;
      gs_eng_layout_error <= '0;
      eng_sch_loaded      <= 1'b0;
    end else begin
      eng_sch_loaded <= finish;
      if (walk_end) begin
        gs_eng_words[buf_q] <= (word_sum_q > WordSumW'(SlotWords)) ? (WordW + 1)'(SlotWords)
                                                                    : word_sum_q[WordW:0];
        gs_eng_rows[buf_q] <= (row_sum_q > RowSumW'(RowMax)) ? WinRowW'(RowMax) : row_sum_q[WinRowW-1:0];
        gs_eng_layout_error[buf_q] <= layout_error;
      end
    end
  end

endmodule
