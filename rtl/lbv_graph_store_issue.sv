// Issue: fetches records in issue order, stitches them, checks graph rules and hazards, issues.
module lbv_graph_store_issue
  import lbv_pkg::*;
#(
    parameter  int unsigned SlotWords = 160,
    localparam int unsigned StoredW   = 33,   // data and parity
    localparam int unsigned BeatW     = 6
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    // leg control
    input  logic                                                        eng_gs_leg_start,
    input  logic                                                        eng_gs_buf,
    input  logic       [              1:0]                              eng_gs_phases,
    input  logic       [    RoundCntW-1:0]                              leg_rounds,
    input  logic       [         LegW-1:0]                              eng_gs_leg,
    input  logic       [        IterW-1:0]                              eng_gs_max_iter,
    input  osd_pass_e                                                   eng_gs_pass,
    input  logic                                                        eng_gs_pass_parity,
    input  logic                                                        eng_gs_issue_hold,
    output logic                                                        gs_eng_leg_done,
    output logic       [        IterW-1:0]                              gs_eng_iterations,
    output logic                                                        gs_eng_graph_error,
    output logic                                                        gs_eng_parity_error,
    // window layout and detectors of both buffers
    input  logic       [              1:0][DetVecBits-1:0]              load_issue_det,
    input  logic       [              1:0][ MaxRounds-1:0][  WordW-1:0] load_issue_base,
    input  logic       [              1:0][ MaxRounds-1:0][  WordW-1:0] load_issue_words,
    input  logic       [              1:0][ MaxRounds-1:0][CsSlotW-1:0] load_issue_cs_base,
    input  logic       [              1:0][ MaxRounds-1:0][CsSlotW-1:0] load_issue_cs_words,
    input  logic       [              1:0][ MaxRounds-1:0][  BeatW-1:0] load_issue_det_beat,
    input  logic       [              1:0][ MaxRounds-1:0][   RecW-1:0] load_issue_rec_base,
    input  logic       [              1:0][ MaxRounds-1:0][   RecW-1:0] load_issue_rec_end,
    // record pool
    output logic                                                        issue_pool_rd_en,
    output logic       [         RecW-1:0]                              issue_pool_rd_addr,
    input  logic       [GraphRecWords-1:0][   StoredW-1:0]              pool_issue_rd_word,
    output logic       [         RecW-1:0]                              issue_pool_gl_addr,
    input  logic                                                        pool_issue_gl,
    // issue and write stage
    output logic                                                        gs_eng_issue_valid,
    output issue_rec_t                                                  gs_eng_issue,
    input  logic                                                        eng_gs_wb_valid,
    input  bank_addr_t [     NumBanks-1:0]                              eng_gs_wb_addr,
    input  logic                                                        eng_gs_wb_valid_t18,
    input  bank_addr_t [     NumBanks-1:0]                              eng_gs_wb_addr_t18,
    input  logic                                                        eng_gs_wb_valid_t17,
    input  bank_addr_t [     NumBanks-1:0]                              eng_gs_wb_addr_t17,
    input  logic                                                        conv_gs_stop,
    // events
    output logic                                                        gs_eng_stall,
    output logic                                                        gs_eng_record,
    output logic       [              7:0]                              gs_eng_edges,
    output logic                                                        gs_eng_parity_event,
    output logic       [             15:0]                              gs_eng_parity_entry
);

  localparam int unsigned FifoDepth = 6;
  localparam int unsigned FillDepth = 3;  // records held before a leg's first check
  localparam int unsigned PtrW = $clog2(FifoDepth);
  localparam int unsigned CountW = $clog2(FifoDepth + 1);

  typedef struct packed {
    logic [IterW-1:0] iter;
    logic [RecW-1:0]  record;
    logic             parity_bad;
    logic             error;
    logic [7:0]       edges;
    issue_rec_t       rec;
  } entry_t;

  // LEG STATE
  logic running_q;
  logic buf_q;
  logic [LegW-1:0] leg_q;
  logic [1:0] phases_q;
  logic [RoundCntW-1:0] rounds_q;
  logic [IterW-1:0] max_iter_q;
  osd_pass_e pass_q;
  logic pass_parity_q;
  logic in_pass;
  logic finish;
  logic flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_q         <= 1'b0;
      leg_q         <= '0;
      phases_q      <= '0;
      rounds_q      <= '0;
      max_iter_q    <= '0;
      pass_q        <= PassNone;
      pass_parity_q <= 1'b0;
    end else if (eng_gs_leg_start) begin
      buf_q         <= eng_gs_buf;
      leg_q         <= eng_gs_leg;
      phases_q      <= eng_gs_phases;
      rounds_q      <= leg_rounds;
      max_iter_q    <= eng_gs_max_iter;
      pass_q        <= eng_gs_pass;
      pass_parity_q <= eng_gs_pass_parity;
    end
  end

  assign in_pass = (pass_q != PassNone);

  assign flush = finish || eng_gs_leg_start;

  // SEQUENCER
  logic fetch_ready;
  logic fetch_valid;
  logic [RecW-1:0] fetch_record;
  logic [RoundIdxW-1:0] fetch_round;
  logic fetch_group_end;
  logic fetch_second;
  logic fetch_incomplete;
  logic [IterW-1:0] fetch_iter;
  logic seq_done;

  lbv_graph_store_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .leg_start       (eng_gs_leg_start),
      .leg_flush       (finish),
      .leg_phases      (phases_q),
      .leg_rounds      (rounds_q),
      .leg_max_iter    (max_iter_q),
      .leg_rec_base    (load_issue_rec_base[buf_q]),
      .leg_rec_end     (load_issue_rec_end[buf_q]),
      .fetch_ready     (fetch_ready),
      .fetch_valid     (fetch_valid),
      .fetch_record    (fetch_record),
      .fetch_round     (fetch_round),
      .fetch_group_end (fetch_group_end),
      .fetch_second    (fetch_second),
      .fetch_incomplete(fetch_incomplete),
      .fetch_iter      (fetch_iter),
      .seq_done        (seq_done),
      .seq_pool_gl_addr(issue_pool_gl_addr),
      .pool_seq_gl     (pool_issue_gl)
  );

  assign issue_pool_rd_en   = fetch_valid;
  assign issue_pool_rd_addr = fetch_record;

  // FETCH STAGE: RECORD READ, LAYOUT OF THE ROUND AND ITS OFFSETS
  logic r_valid_q;
  logic [RecW-1:0] r_record_q;
  logic r_group_end_q;
  logic r_second_q;
  logic r_incomplete_q;
  logic [IterW-1:0] r_iter_q;
  logic [3:0][WordW-1:0] r_base_q;
  logic [3:0][WordW-1:0] r_words_q;
  logic [3:0] r_before_q;  // offset reaches before the window
  logic [CsSlotW-1:0] r_cs_base_q;
  logic [CsSlotW-1:0] r_cs_words_q;
  logic [BeatW-1:0] r_det_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= fetch_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      r_record_q     <= fetch_record;
      r_group_end_q  <= fetch_group_end;
      r_second_q     <= fetch_second;
      r_incomplete_q <= fetch_incomplete;
      r_iter_q       <= fetch_iter;
      r_cs_base_q    <= load_issue_cs_base[buf_q][fetch_round];
      r_cs_words_q   <= load_issue_cs_words[buf_q][fetch_round];
      r_det_beat_q   <= load_issue_det_beat[buf_q][fetch_round];
      for (int o = 0; o < 4; o++) begin
        r_base_q[o]   <= load_issue_base[buf_q][fetch_round-RoundIdxW'(o)];
        r_words_q[o]  <= load_issue_words[buf_q][fetch_round-RoundIdxW'(o)];
        r_before_q[o] <= (int'(fetch_round) < o);
      end
    end
  end

  // READ STAGE: PARITY, STITCHING AND RANGE CHECKS
  graph_rec_t r_rec;
  logic [GraphRecBits-1:0] r_bits;
  logic [GraphRecWords-1:0] r_word_bad;
  logic r_group_mismatch;
  bank_addr_t [NumBanks-1:0] r_bank;
  logic [NumBanks-1:0] r_bank_bad;
  cnp_ctl_t [NumCnp-1:0] r_cnp;
  logic r_cs_error;
  logic [NumCnp-1:0][1:0][WinDetW-1:0] r_det_addr;

  // The parity, the bank range check and the edge count are split at the resolve register, each
  // word's parity and each bank's check before it, the ORs and the count after it, because the
  // whole trees do not fit behind the RAM read with the layout's wires.
  always_comb begin
    for (int k = 0; k < GraphRecWords; k++) begin
      r_word_bad[k] = ^pool_issue_rd_word[k];
    end
    for (int i = 0; i < GraphRecBits; i++) begin
      r_bits[i] = pool_issue_rd_word[i/32][i%32];
    end
    r_rec = graph_rec_t'(r_bits);
    // The sequencer sized the group from its own copy of group_last; a record that disagrees
    // was rewritten under the decode and is treated as breaking the graph rules.
    r_group_mismatch = !r_second_q && !r_incomplete_q && (r_rec.group_last != r_group_end_q);

    for (int b = 0; b < NumBanks; b++) begin
      rec_bank_t entry;
      entry = r_rec.bank[b];
      r_bank[b].valid = entry.valid;
      r_bank[b].word = r_base_q[entry.offset] + entry.word;
      r_bank_bad[b] = entry.valid
                      && (r_before_q[entry.offset] || (entry.word >= r_words_q[entry.offset]));
    end

    // A half at or past its own template's cs_words would share a check-state word with a
    // later round, and the scoreboard does not hold check-state reads, so it is a graph error.
    // With the window's sum within the capacity this also keeps every word below it.
    r_cs_error = 1'b0;
    for (int k = 0; k < NumCnp; k++) begin
      r_cnp[k].pair = r_rec.cnp[k].pair;
      for (int h = 0; h < 2; h++) begin
        rec_seg_t seg;
        seg = r_rec.cnp[k].seg[h];
        r_cnp[k].seg[h].valid = seg.valid;
        r_cnp[k].seg[h].first = seg.first;
        r_cnp[k].seg[h].last = seg.last;
        r_cnp[k].seg[h].slot = r_cs_base_q + seg.slot;
        r_cnp[k].seg[h].syn = 1'b0;
        r_cs_error |= seg.valid && (seg.slot >= r_cs_words_q);
        r_det_addr[k][h] = {r_det_beat_q, 6'd0} + WinDetW'(seg.det);
      end
    end
  end

  // RESOLVE STAGE: SYNDROME BITS AND THE SAME-SLOT RULE OF A GROUP
  logic p_valid_q;
  logic [RecW-1:0] p_record_q;
  logic p_group_end_q;
  logic p_second_q;
  logic p_incomplete_q;
  logic p_mismatch_q;
  logic [IterW-1:0] p_iter_q;
  logic [GraphRecWords-1:0] p_word_bad_q;
  bank_addr_t [NumBanks-1:0] p_bank_q;
  logic [NumBanks-1:0] p_bank_bad_q;
  cnp_ctl_t [NumCnp-1:0] p_cnp_q;
  logic p_cs_error_q;
  logic [NumCnp-1:0][1:0][WinDetW-1:0] p_det_addr_q;
  logic [BenesBits-1:0] p_benes_q;
  bank_addr_t [NumBanks-1:0] prior_bank_q;  // stitched banks of the record before

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
    end else begin
      p_valid_q <= r_valid_q && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      p_record_q     <= r_record_q;
      p_group_end_q  <= r_group_end_q;
      p_second_q     <= r_second_q;
      p_incomplete_q <= r_incomplete_q;
      p_mismatch_q   <= r_group_mismatch;
      p_iter_q       <= r_iter_q;
      p_word_bad_q   <= r_word_bad;
      p_bank_q       <= r_bank;
      p_bank_bad_q   <= r_bank_bad;
      p_cnp_q        <= r_cnp;
      p_cs_error_q   <= r_cs_error;
      p_det_addr_q   <= r_det_addr;
      p_benes_q      <= r_rec.benes;
    end
    if (p_valid_q) begin
      prior_bank_q <= p_bank_q;
    end
  end

  logic [DetVecBits-1:0] det_vector;
  logic p_pair_error;
  entry_t p_entry;

  assign det_vector = load_issue_det[buf_q];

  always_comb begin
    p_pair_error = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      p_pair_error |= p_second_q && p_bank_q[b].valid && prior_bank_q[b].valid
                      && (p_bank_q[b].word == prior_bank_q[b].word);
    end

    p_entry.iter = p_iter_q;
    p_entry.record = p_record_q;
    p_entry.parity_bad = |p_word_bad_q;
    p_entry.error = (p_bank_bad_q != '0) || p_cs_error_q || p_incomplete_q || p_mismatch_q
                    || p_pair_error;
    p_entry.edges = '0;
    for (int b = 0; b < NumBanks; b++) begin
      p_entry.edges += 8'(p_bank_q[b].valid);
    end
    p_entry.rec.flags.pass = pass_q;
    p_entry.rec.flags.first_iter = (p_iter_q == '0);
    p_entry.rec.flags.iter_parity = in_pass ? pass_parity_q : p_iter_q[0];
    p_entry.rec.flags.group_last = p_group_end_q;
    p_entry.rec.flags.leg = leg_q;
    p_entry.rec.cnp = p_cnp_q;
    for (int k = 0; k < NumCnp; k++) begin
      for (int h = 0; h < 2; h++) begin
        p_entry.rec.cnp[k].seg[h].syn = det_vector[p_det_addr_q[k][h]];
      end
    end
    p_entry.rec.benes = p_benes_q;
    p_entry.rec.bank  = p_bank_q;
  end

  // RECORD FIFO
  // Fetch runs on credit, counting the records still in the two stages above, so the issue
  // decision never reaches back into the fetch path. The two entries after the head have
  // pointers of their own, for the copies below.
  entry_t [FifoDepth-1:0] fifo_q;
  entry_t [(1 << PtrW)-1:0] fifo_view;  // padded to the pointer range with empty entries
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] rd_ptr_next_q;
  logic [PtrW-1:0] rd_ptr_after_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  function automatic logic [PtrW-1:0] ptr_inc(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(FifoDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // A fetch in a leg start's cycle is dropped before the read stage and the sequencer starts
  // over, so the leg start is left out of the ready, away from the record RAM's enables.
  // Records are written only under the structural grant, when no leg runs, so the pool's
  // write does not gate the ready, which reaches every register of the sequencer. The
  // checker asserts that no fetch meets a write.
  assign push = p_valid_q && !flush;
  assign fetch_ready = running_q && !finish
                       && ((count_q + CountW'(r_valid_q) + CountW'(p_valid_q)) < CountW'(FifoDepth));

  always_ff @(posedge clk) begin
    if (push) begin
      fifo_q[wr_ptr_q] <= p_entry;
    end
  end

  for (genvar k = 0; k < (1 << PtrW); k++) begin : g_view
    if (k < FifoDepth) begin : g_entry
      assign fifo_view[k] = fifo_q[k];
    end else begin : g_pad
      assign fifo_view[k] = '0;
    end
  end : g_view

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      rd_ptr_next_q  <= PtrW'(1);
      rd_ptr_after_q <= PtrW'(2);
      count_q        <= '0;
    end else if (flush) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      rd_ptr_next_q  <= PtrW'(1);
      rd_ptr_after_q <= PtrW'(2);
      count_q        <= '0;
    end else begin
      if (push) wr_ptr_q <= ptr_inc(wr_ptr_q);
      if (pop) begin
        rd_ptr_q       <= rd_ptr_next_q;
        rd_ptr_next_q  <= rd_ptr_after_q;
        rd_ptr_after_q <= ptr_inc(rd_ptr_after_q);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // LOOKUP COPIES
  // The head and the two entries after it are kept in registers as well, with what the
  // scoreboard's lookup and the group checks read of them, so that the lookup starts from flops.
  // A copy takes the push when the push writes the entry that it names after this cycle.
  typedef struct packed {
    logic                      error;
    logic                      group_last;
    bank_addr_t [NumBanks-1:0] bank;
  } lookup_t;

  /* verilator lint_off UNUSEDSIGNAL */  // a copy keeps only what the lookup reads
  function automatic lookup_t lookup_of(input entry_t entry);
    lookup_t view;
    view.error      = entry.error;
    view.group_last = entry.rec.flags.group_last;
    view.bank       = entry.rec.bank;
    return view;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  lookup_t [2:0] copy_q;  // head, next, after
  lookup_t [2:0] copy_stay;
  lookup_t [2:0] copy_shift;
  logic [PtrW-1:0] rd_ptr_later;

  assign rd_ptr_later = ptr_inc(rd_ptr_after_q);

  always_comb begin
    copy_stay[0]  = (push && (wr_ptr_q == rd_ptr_q)) ? lookup_of(p_entry) : copy_q[0];
    copy_stay[1]  = (push && (wr_ptr_q == rd_ptr_next_q)) ? lookup_of(p_entry) : copy_q[1];
    copy_stay[2]  = (push && (wr_ptr_q == rd_ptr_after_q)) ? lookup_of(p_entry) : copy_q[2];
    copy_shift[0] = copy_stay[1];
    copy_shift[1] = copy_stay[2];
    copy_shift[2] = (push && (wr_ptr_q == rd_ptr_later)) ? lookup_of(p_entry)
                                                          : lookup_of(fifo_view[rd_ptr_later]);
  end

  always_ff @(posedge clk) begin
    copy_q <= pop ? copy_shift : copy_stay;
  end

  // HEAD GROUP AND THE GROUP AFTER IT
  /* verilator lint_off UNUSEDSIGNAL */  // the group checks read the head's error from its copy
  entry_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  bank_addr_t [NumBanks-1:0] head_next_bank;
  logic head_next_error;
  logic head_two;
  logic head_ready;
  logic head_error;
  logic follow_two;
  logic follow_ready;
  logic follow_error;
  bank_addr_t [NumBanks-1:0] follow_next_bank;

  assign head = fifo_view[rd_ptr_q];
  assign head_next_bank = copy_q[1].bank;
  assign head_next_error = copy_q[1].error;
  assign head_two = !copy_q[0].group_last;

  // LEG FILL
  // Fetch and issue both move one record per cycle, so the FIFO keeps the depth it had when
  // issue began. A group of two after a single record can be looked up in time only with three
  // records in the FIFO, so a leg's first check waits for three, or for the end of fetch.
  logic filled_q;
  logic filled;

  assign filled = filled_q || (count_q >= CountW'(FillDepth)) || seq_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= 1'b0;
    end else if (eng_gs_leg_start || filled) begin
      filled_q <= !eng_gs_leg_start;
    end
  end

  // A held head is neither looked up nor checked, so it issues two cycles after the hold ends.
  assign head_ready = !eng_gs_issue_hold && filled && (count_q != '0) &&
      (!head_two || (count_q >= CountW'(2)));
  assign head_error = copy_q[0].error || (head_two && head_next_error);

  assign follow_two = !copy_q[1].group_last;
  assign follow_ready = (count_q >= CountW'(2)) && (!follow_two || (count_q >= CountW'(3)));
  assign follow_next_bank = copy_q[2].bank;
  assign follow_error = copy_q[1].error || (follow_two && copy_q[2].error);

  // HAZARD CHECK
  // A group issues as a whole: its second record follows in the next cycle without a check.
  logic second_q;
  logic boundary;
  logic head_waiting;
  logic check_valid;
  logic sb_clear;
  logic issue_first;
  logic issue_second;

  assign boundary = running_q && !second_q;
  assign head_waiting = boundary && head_ready && !head_error;
  assign check_valid = head_waiting && !conv_gs_stop;
  assign issue_first = check_valid && sb_clear;
  assign issue_second = running_q && second_q;
  assign pop = issue_first || issue_second;

  // The scoreboard looks up the group of the next cycle's check one cycle early. That is the
  // group after the head once the head's last record leaves in this cycle, and the head
  // itself otherwise. A group that breaks a graph rule is never checked, so it is not looked
  // up. A group that was not in the FIFO in the cycle before its first check loses one cycle.
  // The choice leaves out the stop from convergence, which flushes the lookup anyway, so that
  // the stop does not reach the lookup's slot selection.
  logic lookup_follow;
  logic ahead_valid;
  bank_addr_t [1:0][NumBanks-1:0] ahead_addr;

  assign lookup_follow = issue_second || (sb_clear && !head_two);

  always_comb begin
    if (lookup_follow) begin
      ahead_valid   = !flush && follow_ready && !follow_error;
      ahead_addr[0] = copy_q[1].bank;
      ahead_addr[1] = follow_next_bank;
      if (!follow_two) begin
        for (int b = 0; b < NumBanks; b++) ahead_addr[1][b].valid = 1'b0;
      end
    end else begin
      ahead_valid   = !flush && head_ready && !head_error;
      ahead_addr[0] = copy_q[0].bank;
      ahead_addr[1] = head_next_bank;
      if (!head_two) begin
        for (int b = 0; b < NumBanks; b++) ahead_addr[1][b].valid = 1'b0;
      end
    end
  end

  lbv_hazard_sb #(
      .SlotWords(SlotWords)
  ) u_hazard_sb (
      .clk               (clk),
      .rst_n             (rst_n),
      .gs_sb_ahead_valid (ahead_valid),
      .gs_sb_ahead_addr  (ahead_addr),
      .gs_sb_next_valid  (pop && !eng_gs_leg_start),
      .gs_sb_next_addr   (copy_q[0].bank),
      .gs_sb_check_valid (head_waiting),
      .sb_gs_clear       (sb_clear),
      .gs_sb_issue_valid (gs_eng_issue_valid),
      .gs_sb_issue_addr  (gs_eng_issue.bank),
      .eng_sb_wr_valid   (eng_gs_wb_valid),
      .eng_sb_wr_addr    (eng_gs_wb_addr),
      .eng_sb_ahead_valid({eng_gs_wb_valid_t17, eng_gs_wb_valid_t18}),
      .eng_sb_ahead_addr ({eng_gs_wb_addr_t17, eng_gs_wb_addr_t18})
  );

  // LEG END
  // Issue stops at a group boundary: on the stop from convergence, before a group that breaks
  // a graph rule, or once the last iteration has been fetched and issued.
  logic stop_now;
  logic error_now;
  logic limit_now;

  assign stop_now = boundary && head_ready && conv_gs_stop;
  assign error_now = boundary && head_ready && !conv_gs_stop && head_error;
  assign limit_now = boundary && !head_ready && seq_done && !r_valid_q && !p_valid_q
                     && (count_q == '0);
  assign finish = stop_now || error_now || limit_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q           <= 1'b0;
      second_q            <= 1'b0;
      gs_eng_leg_done     <= 1'b0;
      gs_eng_iterations   <= '0;
      gs_eng_graph_error  <= 1'b0;
      gs_eng_parity_error <= 1'b0;
    end else begin
      gs_eng_leg_done <= finish && !eng_gs_leg_start;
      if (eng_gs_leg_start) begin
        running_q           <= 1'b1;
        second_q            <= 1'b0;
        gs_eng_iterations   <= '0;
        gs_eng_graph_error  <= 1'b0;
        gs_eng_parity_error <= 1'b0;
      end else begin
        if (finish) running_q <= 1'b0;
        if (issue_first) second_q <= head_two;
        else if (issue_second) second_q <= 1'b0;
        if (error_now) gs_eng_graph_error <= 1'b1;
        if (pop) begin
          gs_eng_iterations <= head.iter + 1'b1;
          if (head.parity_bad) gs_eng_parity_error <= 1'b1;
        end
      end
    end
  end

  // ISSUE REGISTER AND EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gs_eng_issue_valid  <= 1'b0;
      gs_eng_stall        <= 1'b0;
      gs_eng_edges        <= '0;
      gs_eng_parity_event <= 1'b0;
      gs_eng_parity_entry <= '0;
    end else begin
      gs_eng_issue_valid  <= pop && !eng_gs_leg_start;
      gs_eng_stall        <= check_valid && !sb_clear && !in_pass;
      gs_eng_edges        <= (pop && !in_pass) ? head.edges : 8'd0;
      gs_eng_parity_event <= pop && head.parity_bad;
      if (pop && head.parity_bad) begin
        gs_eng_parity_entry <= 16'(head.record);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      gs_eng_issue <= head.rec;
    end
  end

  // Passes raise no record, edge or stall event.
  assign gs_eng_record = gs_eng_issue_valid && !in_pass;

endmodule
