// Commit unit: carry to the ingest, frame flips and the result packet of each window.
module lbv_commit
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx      = 8,
    parameter int unsigned SlotWords   = 160,
    parameter int unsigned MechEntries = 32768,
    parameter int unsigned ObsEntries  = 4096,
    parameter int unsigned BndEntries  = 4096,
    parameter bit          HasCorr     = 1'b1
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */  // ready outputs are gated by the reset itself
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic           sch_cmt_start_valid,
    output logic           sch_cmt_start_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the table bank is not read at commit
    input  job_t           sch_cmt_start_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dec_sum_t       sch_cmt_start_sum,
    input  logic     [1:0] sch_cmt_start_sol,
    output logic           cmt_sch_done,

    input ctx_cfg_t  [      NumCtx-1:0] regs_cmt_cfg,
    input tmpl_dir_t [MaxTemplates-1:0] regs_cmt_tmpl,
    input logic                         regs_cmt_corr_out,

    input logic    regs_all_tbl_valid,
    input tbl_wr_t regs_all_tbl,

    output logic                cmt_sol_rd_en,
    output logic [         1:0] cmt_sol_rd_buf,
    output logic [   WordW-1:0] cmt_sol_rd_word,
    input  logic [NumBanks-1:0] sol_cmt_rd_bits,

    output logic   cmt_ing_carry_valid,
    input  logic   cmt_ing_carry_ready,
    output carry_t cmt_ing_carry,

    output logic        m_axis_res_tvalid,
    input  logic        m_axis_res_tready,
    output logic [63:0] m_axis_res_tdata,
    output logic        m_axis_res_tlast,

    output events_t       cmt_regs_events,
    output logic    [1:0] cmt_regs_parity_count
);

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned CarryBeats = 24;  // three target rounds of up to eight beats
  localparam int unsigned BaseW = 13;

  typedef enum logic [2:0] {
    StIdle,
    StWalk,
    StCarry,
    StHeader,
    StFlips,
    StCorr,
    StDrain
  } cmt_state_e;

  // fields of the job and summary that reach the result
  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [ExpTagW-1:0]   exp_tag;
    logic [SeqW-1:0]      win_seq;
    logic [RoundW-1:0]    first_round;
    logic [RoundCntW-1:0] commit;
    job_flags_t           flags;
    logic                 converged;
    logic                 osd;
    logic                 osd_overflow;
    logic                 osd_failed;
    logic                 graph_error;
    logic                 parity_error;
    logic [IterW-1:0]     iterations;
    logic [LegW-1:0]      legs;
  } window_t;

  cmt_state_e             state_q;
  window_t                job_q;
  logic       [      1:0] sol_q;
  logic                   corr_q;  // correction vector sent with this result
  logic                   parity_q;
  logic       [BaseW-1:0] words_q;

  // START
  logic                   start;
  logic                   carry_needed;
  logic                   start_ready_q;

  assign sch_cmt_start_ready = rst_n && start_ready_q;
  assign start = sch_cmt_start_valid && sch_cmt_start_ready;
  assign carry_needed = !job_q.flags.aborted && !job_q.flags.exp_last;

  always_ff @(posedge clk) begin
    if (start) begin
      job_q.ctx          <= sch_cmt_start_job.ctx;
      job_q.exp_tag      <= sch_cmt_start_job.exp_tag;
      job_q.win_seq      <= sch_cmt_start_job.win_seq;
      job_q.first_round  <= sch_cmt_start_job.first_round;
      job_q.commit       <= sch_cmt_start_job.commit;
      job_q.flags        <= sch_cmt_start_job.flags;
      job_q.converged    <= sch_cmt_start_sum.converged;
      job_q.osd          <= sch_cmt_start_sum.osd;
      job_q.osd_overflow <= sch_cmt_start_sum.osd_overflow;
      job_q.osd_failed   <= sch_cmt_start_sum.osd_failed;
      job_q.graph_error  <= sch_cmt_start_sum.graph_error;
      job_q.parity_error <= sch_cmt_start_sum.parity_error;
      job_q.iterations   <= sch_cmt_start_sum.iterations;
      job_q.legs         <= sch_cmt_start_sum.legs;
      sol_q              <= sch_cmt_start_sol;
      corr_q             <= HasCorr && regs_cmt_corr_out && !sch_cmt_start_job.flags.aborted;
    end
  end

  // COLUMN WALK
  logic                  walk_start;
  logic                  walk_done;
  logic    [  BaseW-1:0] walk_words;
  logic                  walk_sol_rd_en;
  logic    [  WordW-1:0] walk_sol_rd_word;
  logic    [        1:0] walk_sol_rd_buf;
  logic                  walk_obs_valid;
  logic    [        5:0] walk_obs;
  logic                  walk_carry_valid;
  logic    [        1:0] walk_carry_round;
  logic    [   DetW-1:0] walk_carry_det;
  logic                  walk_parity_valid;
  logic    [        1:0] walk_parity_count;
  tbl_id_e               walk_parity_table;
  logic    [       15:0] walk_parity_entry;
  logic    [CtxIdxW-1:0] start_idx;

  assign start_idx = sch_cmt_start_job.ctx[CtxIdxW-1:0];

  logic unused_start;
  assign unused_start = ^{sch_cmt_start_job.ring_base, sch_cmt_start_job.bpr,
                          sch_cmt_start_job.deadline, sch_cmt_start_job.sched,
                          sch_cmt_start_sum.weight};
  assign walk_start = start && !sch_cmt_start_job.flags.aborted;

  lbv_commit_walk #(
      .SlotWords  (SlotWords),
      .MechEntries(MechEntries),
      .ObsEntries (ObsEntries),
      .BndEntries (BndEntries)
  ) u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_all_tbl_valid(regs_all_tbl_valid),
      .regs_all_tbl      (regs_all_tbl),
      .regs_cmt_tmpl     (regs_cmt_tmpl),
      .walk_start        (walk_start),
      .walk_rounds       (sch_cmt_start_job.rounds),
      .walk_commit       (sch_cmt_start_job.commit),
      .walk_exp_first    (sch_cmt_start_job.flags.exp_first),
      .walk_exp_last     (sch_cmt_start_job.flags.exp_last),
      .walk_pos_map      (regs_cmt_cfg[start_idx].pos_map),
      .walk_sol          (sch_cmt_start_sol),
      .walk_carry_en     (!sch_cmt_start_job.flags.exp_last),
      .walk_done         (walk_done),
      .walk_words        (walk_words),
      .cmt_sol_rd_en     (walk_sol_rd_en),
      .cmt_sol_rd_buf    (walk_sol_rd_buf),
      .cmt_sol_rd_word   (walk_sol_rd_word),
      .sol_cmt_rd_bits   (sol_cmt_rd_bits),
      .walk_obs_valid    (walk_obs_valid),
      .walk_obs          (walk_obs),
      .walk_carry_valid  (walk_carry_valid),
      .walk_carry_round  (walk_carry_round),
      .walk_carry_det    (walk_carry_det),
      .walk_parity_valid (walk_parity_valid),
      .walk_parity_count (walk_parity_count),
      .walk_parity_table (walk_parity_table),
      .walk_parity_entry (walk_parity_entry)
  );

  // FRAME AND CARRY BUFFER
  logic                                  carry_valid_q;
  carry_t                                carry_q;
  logic                                  carry_go;
  logic                                  carry_load;
  logic                                  carry_done_next;
  logic                                  carry_last_next;
  logic   [$clog2(CarryBeats)-1:0]       carry_pick;

  logic   [            NumObs-1:0]       frame_q;
  logic   [        CarryBeats-1:0][63:0] carry_bits_q;
  logic   [        CarryBeats-1:0]       carry_touched_q;
  logic   [$clog2(CarryBeats)-1:0]       carry_slot;

  assign carry_slot = $clog2(CarryBeats)'({walk_carry_round, walk_carry_det[DetW-1:6]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q         <= '0;
      carry_touched_q <= '0;
      parity_q        <= 1'b0;
    end else if (start) begin
      frame_q         <= '0;
      carry_touched_q <= '0;
      parity_q        <= 1'b0;
    end else begin
      if (walk_obs_valid) begin
        frame_q[walk_obs] <= !frame_q[walk_obs];
      end
      if (walk_carry_valid) begin
        carry_touched_q[carry_slot] <= 1'b1;
      end
      if (carry_go && carry_load && !carry_done_next) begin
        carry_touched_q[carry_pick] <= 1'b0;
      end
      if (walk_parity_valid) begin
        parity_q <= 1'b1;
      end
    end
  end

  // A beat's bits are cleared when it is first touched, so the buffer needs
  // no clearing pass between windows. A slot past the buffer reads as an
  // untouched beat.
  logic [63:0] carry_slot_bits;

  always_comb begin
    carry_slot_bits = '0;
    for (int k = 0; k < CarryBeats; k++) begin
      if ((carry_slot == $clog2(CarryBeats)'(k)) && carry_touched_q[k]) begin
        carry_slot_bits = carry_bits_q[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_carry_valid) begin
      carry_bits_q[carry_slot] <= carry_slot_bits ^ (64'd1 << walk_carry_det[5:0]);
    end
  end

  // CARRY OUT
  logic [63:0] carry_pick_bits;

  always_comb begin
    carry_pick = '0;
    for (int k = CarryBeats - 1; k >= 0; k--) begin
      if (carry_touched_q[k]) carry_pick = $clog2(CarryBeats)'(k);
    end
    carry_pick_bits = '0;
    for (int k = 0; k < CarryBeats; k++) begin
      if (carry_pick == $clog2(CarryBeats)'(k)) carry_pick_bits = carry_bits_q[k];
    end
  end

  // The first beat is formed in the cycle the walk ends.
  assign carry_go = (state_q == StCarry) || ((state_q == StWalk) && walk_done && carry_needed);
  assign carry_load = !carry_valid_q || cmt_ing_carry_ready;
  assign carry_done_next = (carry_touched_q == '0);
  assign carry_last_next = ((carry_touched_q & (carry_touched_q - 1'b1)) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_valid_q <= 1'b0;
    end else if (carry_go && carry_load && !(carry_valid_q && carry_q.done)) begin
      carry_valid_q <= 1'b1;
    end else if (cmt_ing_carry_ready) begin
      carry_valid_q <= 1'b0;
    end
  end

  // The last data beat carries done, and a separate done beat goes only when
  // no beat was touched.
  always_ff @(posedge clk) begin
    if (carry_go && carry_load && !(carry_valid_q && carry_q.done)) begin
      carry_q         <= '0;
      carry_q.ctx     <= job_q.ctx;
      carry_q.exp_tag <= job_q.exp_tag;
      if (carry_done_next) begin
        carry_q.done      <= 1'b1;
        carry_q.only_done <= 1'b1;
      end else begin
        carry_q.round <= job_q.first_round + RoundW'(job_q.commit) + RoundW'(carry_pick[4:3]);
        carry_q.beat  <= carry_pick[2:0];
        carry_q.bits  <= carry_pick_bits;
        carry_q.done  <= carry_last_next;
      end
    end
  end

  assign cmt_ing_carry_valid = carry_valid_q;
  assign cmt_ing_carry = carry_q;

  // RESULT OUT
  // Beats leave through a queue of two, so that tready moves only the read
  // side. A beat is formed while the queue is not full, which leaves the
  // correction vector's reads and the state free of the port's handshake.
  localparam int unsigned OutDepth = 2;

  typedef struct packed {
    logic [63:0] data;
    logic        last;
  } out_beat_t;

  out_beat_t [OutDepth-1:0] out_mem_q;
  logic                     out_wr_q;
  logic                     out_rd_q;
  logic      [         1:0] out_count_q;
  logic                     out_load;
  logic                     out_fire;
  logic                     beat_valid;
  logic      [        63:0] beat_data;
  logic                     beat_last;
  logic                     drain_end;

  assign out_load = (out_count_q != 2'(OutDepth));
  assign out_fire = (out_count_q != '0) && m_axis_res_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_q    <= 1'b0;
      out_rd_q    <= 1'b0;
      out_count_q <= '0;
    end else begin
      if (out_load && beat_valid) out_wr_q <= !out_wr_q;
      if (out_fire) out_rd_q <= !out_rd_q;
      out_count_q <= out_count_q + 2'(out_load && beat_valid) - 2'(out_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && beat_valid) begin
      out_mem_q[out_wr_q] <= '{data: beat_data, last: beat_last};
    end
  end

  assign m_axis_res_tvalid = (out_count_q != '0);
  assign m_axis_res_tdata  = out_mem_q[out_rd_q].data;
  assign m_axis_res_tlast  = out_mem_q[out_rd_q].last;

  // HEADER
  res_hdr_t header;
  always_comb begin
    header             = '0;
    header.ctx         = job_q.ctx;
    header.truncated   = job_q.flags.truncated;
    header.aborted     = job_q.flags.aborted;
    header.exp_last    = job_q.flags.exp_last;
    header.commit      = job_q.commit;
    header.first_round = job_q.first_round;
    header.win_seq     = job_q.win_seq;
    if (!job_q.flags.aborted) begin
      header.converged    = job_q.converged;
      header.osd          = job_q.osd;
      header.osd_overflow = job_q.osd_overflow;
      header.osd_failed   = job_q.osd_failed;
      header.graph_error  = job_q.graph_error;
      header.parity_error = job_q.parity_error || parity_q;
      header.iterations   = job_q.iterations;
      header.legs         = job_q.legs;
    end
  end

  // CORRECTION VECTOR
  // Each solution word gives two beats. A read reaches the solution store a
  // cycle after it is issued and returns a cycle later, and the store holds
  // its output until the next read. The low half goes out from that output,
  // once the high half of the word before has left, and the next read is
  // issued as the low half leaves.
  logic [BaseW-1:0] corr_next_q;  // next word to read
  logic             corr_sent_q;  // read at the solution store
  logic             corr_rd_pend_q;  // read data held at the store's output
  logic [     63:0] corr_high_bits_q;
  logic             corr_high_q;  // high half of the last word still to send
  logic             corr_rd;
  logic             corr_low_out;
  logic             corr_high_out;
  logic             corr_reads_done;

  assign corr_high_out = (state_q == StCorr) && corr_high_q && out_load;
  assign corr_low_out = (state_q == StCorr) && corr_rd_pend_q && !corr_high_q && out_load;
  assign corr_rd = (state_q == StCorr) && (corr_next_q != words_q) && !corr_sent_q &&
                   (!corr_rd_pend_q || corr_low_out);
  assign corr_reads_done = (corr_next_q == words_q) && !corr_sent_q && !corr_rd_pend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_next_q    <= '0;
      corr_sent_q    <= 1'b0;
      corr_rd_pend_q <= 1'b0;
      corr_high_q    <= 1'b0;
    end else begin
      if (state_q == StFlips) begin
        corr_next_q <= '0;
      end else if (corr_rd) begin
        corr_next_q <= corr_next_q + 1'b1;
      end

      corr_sent_q <= corr_rd;

      if (corr_sent_q) begin
        corr_rd_pend_q <= 1'b1;
      end else if (corr_low_out) begin
        corr_rd_pend_q <= 1'b0;
      end

      if (corr_low_out) begin
        corr_high_q <= 1'b1;
      end else if (corr_high_out) begin
        corr_high_q <= 1'b0;
      end
    end
  end

  // Words beyond the build are not read and go out as zero.
  logic                corr_zero_q;
  logic [NumBanks-1:0] corr_rd_bits;

  assign corr_rd_bits = corr_zero_q ? '0 : sol_cmt_rd_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_zero_q <= 1'b0;
    end else if (corr_rd) begin
      corr_zero_q <= !(32'(corr_next_q) < SlotWords);
    end
  end

  always_ff @(posedge clk) begin
    if (corr_low_out) begin
      corr_high_bits_q <= corr_rd_bits[127:64];
    end
  end

  // BEAT SELECT
  always_comb begin
    beat_valid = 1'b0;
    beat_data  = '0;
    beat_last  = 1'b0;
    unique case (state_q)
      StHeader: begin
        beat_valid = 1'b1;
        beat_data  = 64'(header);
      end
      StFlips: begin
        beat_valid = 1'b1;
        beat_data  = frame_q;
        beat_last  = !corr_q || (words_q == '0);
      end
      StCorr: begin
        if (corr_high_q) begin
          beat_valid = 1'b1;
          beat_data  = corr_high_bits_q;
          beat_last  = corr_reads_done;
        end else if (corr_rd_pend_q) begin
          beat_valid = 1'b1;
          beat_data  = corr_rd_bits[63:0];
        end
      end
      default: beat_valid = 1'b0;
    endcase
  end

  // SOLUTION READ PORT
  logic             sol_rd_en;
  logic [      1:0] sol_rd_buf;
  logic [WordW-1:0] sol_rd_word;
  logic             sol_rd_en_q;
  logic [      1:0] sol_rd_buf_q;
  logic [WordW-1:0] sol_rd_word_q;

  always_comb begin
    if (state_q == StCorr) begin
      sol_rd_en   = corr_rd && (32'(corr_next_q) < SlotWords);
      sol_rd_buf  = sol_q;
      sol_rd_word = WordW'(corr_next_q);
    end else begin
      sol_rd_en   = walk_sol_rd_en;
      sol_rd_buf  = walk_sol_rd_buf;
      sol_rd_word = walk_sol_rd_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sol_rd_en_q <= 1'b0;
    end else begin
      sol_rd_en_q <= sol_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (sol_rd_en) begin
      sol_rd_buf_q  <= sol_rd_buf;
      sol_rd_word_q <= sol_rd_word;
    end
  end

  assign cmt_sol_rd_en = sol_rd_en_q;
  assign cmt_sol_rd_buf = sol_rd_buf_q;
  assign cmt_sol_rd_word = sol_rd_word_q;

  // CONTROL
  assign drain_end = (state_q == StDrain) && out_fire && m_axis_res_tlast;

  // Ready is registered as the state enters or stays in idle, so that it
  // leaves from a flop. It resets high, so that a start is taken in the first
  // cycle after reset, and the port is held low by the reset itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ready_q <= 1'b1;
    end else begin
      start_ready_q <= ((state_q == StIdle) && !start) || drain_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      words_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start) begin
            words_q <= '0;
            state_q <= sch_cmt_start_job.flags.aborted ? StHeader : StWalk;
          end
        end
        StWalk: begin
          if (walk_done) begin
            words_q <= walk_words;
            state_q <= carry_needed ? StCarry : StHeader;
          end
        end
        StCarry: begin
          if (carry_valid_q && carry_q.done && cmt_ing_carry_ready) begin
            state_q <= StHeader;
          end
        end
        StHeader: begin
          if (out_load) state_q <= StFlips;
        end
        StFlips: begin
          if (out_load) state_q <= (corr_q && (words_q != '0)) ? StCorr : StDrain;
        end
        StCorr: begin
          if (corr_high_out && corr_reads_done) begin
            state_q <= StDrain;
          end
        end
        StDrain: begin
          if (drain_end) state_q <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Done is registered, a cycle after the last beat is taken, because the
  // handshake of that beat is an input.
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= drain_end;
    end
  end

  assign cmt_sch_done = done_q;

  // EVENTS
  always_comb begin
    cmt_regs_events              = '0;
    cmt_regs_events.result       = done_q;
    cmt_regs_events.parity_error = walk_parity_valid;
    cmt_regs_events.parity_table = walk_parity_table;
    cmt_regs_events.parity_entry = walk_parity_entry;
  end

  assign cmt_regs_parity_count = walk_parity_count;

endmodule
