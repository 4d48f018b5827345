// Engine sequencer: decode start, sweeps, leg, drain, export and the decode summary.
module lbv_bp_engine_ctl
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx    = 8,
    parameter int unsigned SlotWords = 160,
    parameter bit          HasRelay  = 1'b1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // configuration
    input  ctx_cfg_t    [ NumCtx-1:0]              regs_eng_cfg,
    input  logic        [ AlphaW-1:0]              regs_eng_alpha,
    input  logic        [  BetaW-1:0]              regs_eng_beta,
    output logic        [ AlphaW-1:0]              ctl_cnp_alpha,
    output logic        [  BetaW-1:0]              ctl_cnp_beta,
    input  logic                                   regs_eng_relay_enable,
    input  logic        [   LegW-1:0]              regs_eng_relay_legs,
    input  logic        [   LegW-1:0]              regs_eng_relay_solutions,
    input  logic                                   regs_eng_osd_enable,
    input  logic                                   regs_eng_osd_grow,
    // decode start and done
    input  logic                                   sch_eng_start_valid,
    output logic                                   sch_eng_start_ready,
    input  job_t                                   sch_eng_start_job,
    input  logic                                   sch_eng_start_half,
    input  logic                                   sch_eng_start_buf,
    input  logic        [        1:0]              sch_eng_start_sol,
    output logic                                   eng_sch_done_valid,
    output dec_sum_t                               eng_sch_done_sum,
    // window layout
    input  logic        [        1:0][    WordW:0] gs_eng_words,
    input  logic        [        1:0][WinRowW-1:0] gs_eng_rows,
    input  logic        [        1:0]              gs_eng_layout_error,
    input  logic        [        1:0]              gs_eng_laid,
    input  logic        [        1:0]              gs_eng_filled,
    input  logic        [        1:0]              gs_eng_cancelled,
    // leg
    output logic                                   ctl_leg_start,
    output job_t                                   eng_gs_job,
    output logic                                   eng_gs_buf,
    output logic        [   LegW-1:0]              eng_gs_leg,
    output logic        [  IterW-1:0]              eng_gs_max_iter,
    output logic        [        1:0]              eng_gs_phases,
    output osd_pass_e                              eng_gs_pass,
    output logic                                   eng_gs_pass_parity,
    output logic                                   eng_gs_issue_hold,
    output logic                                   eng_vnu_leg_load,
    output logic                                   eng_vnu_leg_bank,
    input  logic        [  IterW-1:0]              vnu_eng_max_iter,
    output logic        [WinRowW-1:0]              eng_conv_rows,
    input  logic                                   gs_eng_issue_valid,
    input  logic                                   gs_eng_leg_done,
    input  logic                                   gs_eng_graph_error,
    input  logic                                   gs_eng_parity_error,
    input  logic                                   conv_eng_converged,
    input  logic                                   pipe_ctl_iteration,
    input  logic                                   pipe_ctl_resid,
    input  logic                                   vnu_eng_parity_event,
    // sweep
    output sweep_cmd_t                             eng_vnu_sweep,
    input  sweep_status_t                          vnu_eng_sweep,
    // post-processor
    output osd_step_t                              eng_vnu_osd,
    input  osd_step_status_t                       vnu_eng_osd,
    output logic                                   ctl_osd_clear,
    output logic                                   ctl_osd_gather,
    input  logic                                   osd_ctl_row_overflow,
    output logic                                   ctl_osd_solve,
    input  logic                                   osd_ctl_solve_done,
    input  logic                                   osd_ctl_consistent,
    output logic                                   ctl_osd_flip,
    input  logic                                   osd_ctl_flip_done,
    // buffer roles
    output logic                                   eng_sol_swap_valid,
    output logic        [        1:0]              eng_sol_swap_buf,
    // state for events
    output logic                                   ctl_busy,
    output logic                                   ctl_det_wait,
    output logic                                   ctl_osd_busy,
    output window_outcome_t                        ctl_rpt_window
);

  typedef enum logic [4:0] {
    StIdle,
    StSweep,
    StDetWait,
    StLegStart,
    StLeg,
    StDrain,
    StRestart,
    StLegSweep,
    StExport,
    // post-processor, from the end of the last leg to the export
    StClearGap,
    StClearStart,
    StClear,
    StPassStart,
    StPass,
    StPassDrain,
    StWalkGap,
    StWalkStart,
    StWalk,
    StRowWait,
    StSolveStart,
    StSolve,
    StFlipStart,
    StFlip,
    StFlipWait
  } state_e;

  // Window waiting in the start slot or holding the banks.
  typedef struct packed {
    job_t               job;
    logic               half;
    logic               buffer;
    logic [1:0]         sol;
    logic               decode;        // not aborted and the layout fits
    logic [WordW:0]     export_words;
    logic               export_zero;
    logic [WinRowW-1:0] rows;
    logic [IterW-1:0]   max_iter;
    logic [1:0]         phases;
    logic               osd_enable;
    logic               osd_grow;
    dec_sum_t           summary;
  } window_t;

  localparam logic [WordW:0] SlotWordsW = (WordW + 1)'(SlotWords);
  localparam int unsigned DrainW = $clog2(LatPipe + 1);
  localparam int unsigned DrainCycles = LatPipe - 3;  // from the cycle after the last issue
  localparam int unsigned WaitW = 2;
  // Cycles spent in the gap after a drained leg or pass, so that a tag clear
  // or a walk reads the banks only after the last bank write, and in the row
  // and flip waits. The gathered rows are in the matrix at t+16 and a flipped
  // column in its bank a cycle after the flip done, so those waits are margin.
  localparam logic [WaitW-1:0] GapCycles = WaitW'(1);
  localparam logic [WaitW-1:0] RowWaitCycles = WaitW'(0);
  localparam logic [WaitW-1:0] FlipWaitCycles = WaitW'(0);

  state_e                    state;
  window_t                   current;
  logic                      current_valid;
  window_t                   waiting;
  logic                      waiting_valid;
  logic        [ DrainW-1:0] idle_cycles;
  logic                      drained;
  logic                      sweep_busy;
  logic                      weight_busy;
  logic                      leg_done;
  logic        [  IterW-1:0] iterations;
  logic                      start_accept;
  window_t                   start_window;
  logic                      window_begin;
  logic                      leg_end;
  logic                      restart_q;
  logic                      export_q;

  // RELAY DECISION
  logic                      relay_ctl_leg_sweep;
  logic                      relay_ctl_restart;
  logic                      relay_ctl_export;
  logic                      relay_ctl_window_converged;
  logic        [   LegW-1:0] relay_ctl_legs;
  logic        [   LegW-1:0] relay_ctl_leg;
  logic                      relay_ctl_busy;
  logic signed [WeightW-1:0] relay_ctl_weight;

  if (HasRelay) begin : g_relay
    lbv_relay u_relay (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .regs_eng_relay_enable     (regs_eng_relay_enable),
        .regs_eng_relay_legs       (regs_eng_relay_legs),
        .regs_eng_relay_solutions  (regs_eng_relay_solutions),
        .ctl_relay_start           (start_accept),
        .ctl_relay_window          (window_begin),
        .ctl_relay_sol             (current.sol),
        .ctl_relay_leg_end         (leg_end),
        .ctl_relay_converged       (conv_eng_converged),
        .ctl_relay_graph_error     (gs_eng_graph_error),
        .relay_ctl_leg_sweep       (relay_ctl_leg_sweep),
        .relay_ctl_restart         (relay_ctl_restart),
        .relay_ctl_export          (relay_ctl_export),
        .relay_ctl_window_converged(relay_ctl_window_converged),
        .relay_ctl_legs            (relay_ctl_legs),
        .relay_ctl_leg             (relay_ctl_leg),
        .relay_ctl_busy            (relay_ctl_busy),
        .vnu_relay_weight_valid    (vnu_eng_sweep.weight_valid),
        .vnu_relay_weight          (vnu_eng_sweep.weight),
        .relay_ctl_weight          (relay_ctl_weight),
        .relay_sol_swap_valid      (eng_sol_swap_valid),
        .relay_sol_swap_buf        (eng_sol_swap_buf)
    );
  end else begin : g_one_leg
    // One leg, committed as it ends, and no memory term.
    logic unused_relay;

    assign unused_relay = ^{regs_eng_relay_enable, regs_eng_relay_legs, regs_eng_relay_solutions,
                            vnu_eng_sweep.weight_valid, vnu_eng_sweep.weight};
    assign relay_ctl_leg_sweep = 1'b0;
    assign relay_ctl_restart = 1'b0;
    assign relay_ctl_export = 1'b1;
    assign relay_ctl_window_converged = conv_eng_converged && !gs_eng_graph_error;
    assign relay_ctl_legs = LegW'(1);
    assign relay_ctl_leg = '0;
    assign relay_ctl_busy = 1'b0;
    assign relay_ctl_weight = '0;
    assign eng_sol_swap_valid = 1'b0;
    assign eng_sol_swap_buf = '0;
  end

  // START
  // A start is taken when the engine is idle or when it begins the sweep that
  // exports the window it has just finished, once the layout of its buffer is
  // done. Its detectors may still be on their way.
  logic start_laid;

  assign start_laid = sch_eng_start_job.flags.aborted || gs_eng_laid[sch_eng_start_buf];
  assign sch_eng_start_ready = ((state == StIdle) || ((state == StExport) && !relay_ctl_busy)) &&
      start_laid;
  assign start_accept = sch_eng_start_valid && sch_eng_start_ready;

  always_comb begin
    logic           layout_error;
    logic [WordW:0] words;
    layout_error = gs_eng_layout_error[sch_eng_start_buf];
    words = gs_eng_words[sch_eng_start_buf];
    start_window = '0;
    start_window.job = sch_eng_start_job;
    start_window.half = sch_eng_start_half;
    start_window.buffer = sch_eng_start_buf;
    start_window.sol = sch_eng_start_sol;
    start_window.decode = !sch_eng_start_job.flags.aborted && !layout_error;
    start_window.rows = gs_eng_rows[sch_eng_start_buf];
    start_window.max_iter = regs_eng_cfg[sch_eng_start_job.ctx].max_iter;
    start_window.phases = regs_eng_cfg[sch_eng_start_job.ctx].phases;
    start_window.osd_enable = regs_eng_osd_enable;
    start_window.osd_grow = regs_eng_osd_grow;
    if (sch_eng_start_job.flags.aborted) begin
      start_window.export_words = '0;
    end else if (layout_error) begin
      start_window.export_words = (words > SlotWordsW) ? SlotWordsW : words;
      start_window.export_zero = 1'b1;
      start_window.summary.graph_error = 1'b1;
    end else begin
      start_window.export_words = words;
    end
  end

  // SWEEP LAUNCH
  // The export sweep also loads the next window. A leg-end sweep reads the
  // window's own priors, to weigh its solution and to restart the next leg.
  logic export_go;
  logic export_now;

  assign export_go = (state == StExport) && !relay_ctl_busy;
  assign export_now = !current.decode || export_q;

  always_comb begin
    eng_vnu_sweep             = '0;
    eng_vnu_sweep.start       = start_accept || export_go || (state == StRestart);
    eng_vnu_sweep.leg_end     = (state == StRestart);
    eng_vnu_sweep.restart     = restart_q;
    eng_vnu_sweep.export_zero = current.export_zero;
    eng_vnu_sweep.export_sol  = current.sol;
    eng_vnu_sweep.load_half   = sch_eng_start_half;
    if (state == StRestart) begin
      eng_vnu_sweep.export_words = current.export_words;
      eng_vnu_sweep.load_words   = current.export_words;
      eng_vnu_sweep.load_half    = current.half;
    end else if (ctl_osd_busy) begin
      // the tag clear and the walks cover the window's words
      eng_vnu_sweep.export_words = current.export_words;
    end else begin
      if (export_go && export_now) eng_vnu_sweep.export_words = current.export_words;
      if (start_accept && start_window.decode) begin
        eng_vnu_sweep.load_words = gs_eng_words[sch_eng_start_buf];
      end
    end
  end

  // DRAIN
  // A leg ends LatPipe - 2 cycles after its last issue, when convergence and
  // the iteration count have settled, and its sweep starts in the next cycle.
  // The sweep's first read then meets the last bank write and is forwarded.
  // A leg that ends while the sweep before it still runs waits for the sweep
  // and its weight, because the relay takes the next weight as its own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles <= '0;
      sweep_busy  <= 1'b0;
      weight_busy <= 1'b0;
    end else begin
      if (gs_eng_issue_valid) idle_cycles <= '0;
      else if (!drained) idle_cycles <= idle_cycles + 1'b1;
      if (eng_vnu_sweep.start) sweep_busy <= 1'b1;
      else if (vnu_eng_sweep.done) sweep_busy <= 1'b0;
      if ((state == StRestart) && (current.export_words != '0)) weight_busy <= 1'b1;
      else if (vnu_eng_sweep.weight_valid) weight_busy <= 1'b0;
    end
  end

  assign drained = (idle_cycles == DrainW'(DrainCycles));

  // SEQUENCER
  // A window waits for its detectors before its first leg starts. A cancelled
  // load ends it undecoded, as an aborted window. The leg may end in the cycle
  // its done arrives, when it stopped on convergence after its last issue had
  // waited at the scoreboard.
  logic det_filled;
  logic det_cancelled;

  assign det_filled = gs_eng_filled[current.buffer];
  assign det_cancelled = gs_eng_cancelled[current.buffer];
  assign ctl_det_wait = (state == StDetWait) && !det_filled;
  assign window_begin = (state == StDetWait) && det_filled && !det_cancelled;
  assign leg_done = (state == StDrain) || ((state == StLeg) && gs_eng_leg_done);
  assign leg_end = leg_done && drained && !sweep_busy && !weight_busy && !relay_ctl_busy;

  // POST-PROCESSOR STEPS
  // The post-processor follows a last leg that ended without a converged
  // solution or a graph error. Its passes are legs of one iteration and end
  // as a leg does, once the pipeline has drained. The tag clear and the walks
  // wait out a gap first, because they must not read a bank before its last
  // write, while the export sweep after a mark pass starts as after a leg.
  osd_pass_e        pass_kind_q;
  logic             osd_gen_q;
  logic             resid_q;
  logic [WaitW-1:0] wait_q;
  logic             osd_go;
  logic             pass_done;
  logic             pass_end;
  logic             pass_error;
  logic             wait_over;
  logic             grow_next;
  logic             osd_solved;
  logic             osd_overflow;
  logic             osd_failed;
  logic             osd_finish;

  assign osd_go = current.osd_enable && !relay_ctl_restart && !relay_ctl_window_converged &&
      !gs_eng_graph_error;
  assign pass_done = (state == StPassDrain) || ((state == StPass) && gs_eng_leg_done);
  assign pass_end = pass_done && drained;
  assign pass_error = pass_end && gs_eng_graph_error;
  assign wait_over = (wait_q == '0);
  assign grow_next = current.osd_grow && !osd_gen_q;

  always_comb begin
    osd_solved = (pass_end && !gs_eng_graph_error && (pass_kind_q == PassMark) && !resid_q) ||
        ((state == StFlipWait) && wait_over);
    osd_overflow = ((state == StWalk) && vnu_eng_osd.walk_done && vnu_eng_osd.walk_overflow) ||
        ((state == StRowWait) && wait_over && osd_ctl_row_overflow);
    osd_failed = ((state == StSolve) && osd_ctl_solve_done && !osd_ctl_consistent && !grow_next) ||
        pass_error;
    osd_finish = osd_solved || osd_overflow || osd_failed;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= StIdle;
      current_valid <= 1'b0;
      waiting_valid <= 1'b0;
      restart_q     <= 1'b0;
      export_q      <= 1'b0;
    end else begin
      case (state)
        StIdle: begin
          if (start_accept) state <= StSweep;
        end
        StSweep: begin
          if (vnu_eng_sweep.done) begin
            current_valid <= waiting_valid;
            waiting_valid <= 1'b0;
            if (!waiting_valid) state <= StIdle;
            else if (waiting.decode) state <= StDetWait;
            else state <= StExport;
          end
        end
        StDetWait: begin
          if (det_filled) state <= det_cancelled ? StExport : StLegStart;
        end
        StLegStart: begin
          state <= StLeg;
        end
        StLeg, StDrain: begin
          if (leg_end) begin
            restart_q <= relay_ctl_restart;
            export_q  <= relay_ctl_export;
            if (relay_ctl_leg_sweep) state <= StRestart;
            else if (osd_go) state <= StClearGap;
            else state <= StExport;
          end else if (gs_eng_leg_done) begin
            state <= StDrain;
          end
        end
        StRestart: begin
          state <= StLegSweep;
        end
        StLegSweep: begin
          if (restart_q) state <= StLegStart;
          else if (vnu_eng_sweep.done) state <= StExport;
        end
        StExport: begin
          if (!relay_ctl_busy) state <= StSweep;
        end
        StClearGap: begin
          if (wait_over) state <= StClearStart;
        end
        StClearStart: begin
          state <= StClear;
        end
        StClear: begin
          if (vnu_eng_osd.clear_done) state <= StPassStart;
        end
        StPassStart: begin
          state <= StPass;
        end
        StPass, StPassDrain: begin
          if (pass_error) begin
            state <= StExport;
          end else if (pass_end) begin
            case (pass_kind_q)
              PassGather: state <= StRowWait;
              PassMark: state <= resid_q ? StWalkGap : StExport;
              default: state <= StWalkGap;
            endcase
          end else if (gs_eng_leg_done) begin
            state <= StPassDrain;
          end
        end
        StWalkGap: begin
          if (wait_over) state <= StWalkStart;
        end
        StWalkStart: begin
          state <= StWalk;
        end
        StWalk: begin
          if (vnu_eng_osd.walk_done) state <= vnu_eng_osd.walk_overflow ? StExport : StPassStart;
        end
        StRowWait: begin
          if (wait_over) state <= osd_ctl_row_overflow ? StExport : StSolveStart;
        end
        StSolveStart: begin
          state <= StSolve;
        end
        StSolve: begin
          if (osd_ctl_solve_done) begin
            if (osd_ctl_consistent) state <= StFlipStart;
            else if (grow_next) state <= StPassStart;
            else state <= StExport;
          end
        end
        StFlipStart: begin
          state <= StFlip;
        end
        StFlip: begin
          if (osd_ctl_flip_done) state <= StFlipWait;
        end
        StFlipWait: begin
          if (wait_over) state <= StExport;
        end
        default: state <= StIdle;
      endcase
      if (start_accept) waiting_valid <= 1'b1;
    end
  end

  // POST-PROCESSOR STATE
  // The pass kind stays PassNone outside the post-processor, so every BP leg
  // starts with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_kind_q <= PassNone;
      osd_gen_q   <= 1'b0;
      resid_q     <= 1'b0;
      wait_q      <= '0;
    end else begin
      if ((state inside {StLeg, StDrain}) && leg_end && !relay_ctl_leg_sweep && osd_go) begin
        pass_kind_q <= PassMark;
        osd_gen_q   <= 1'b0;
      end else if (osd_finish) begin
        pass_kind_q <= PassNone;
      end else if ((state == StWalk) && vnu_eng_osd.walk_done) begin
        pass_kind_q <= PassGather;
      end else if ((state == StSolve) && osd_ctl_solve_done && !osd_ctl_consistent) begin
        pass_kind_q <= PassGrow;
        osd_gen_q   <= 1'b1;
      end
      if ((state == StPassStart) && (pass_kind_q == PassMark)) resid_q <= 1'b0;
      else if (pipe_ctl_resid) resid_q <= 1'b1;
      if (leg_end) wait_q <= GapCycles;
      else if (pass_end) wait_q <= (pass_kind_q == PassGather) ? RowWaitCycles : GapCycles;
      else if ((state == StFlip) && osd_ctl_flip_done) wait_q <= FlipWaitCycles;
      else if (!wait_over) wait_q <= wait_q - 1'b1;
    end
  end

  assign ctl_leg_start = (state == StLegStart) || (state == StPassStart);
  assign eng_gs_pass = pass_kind_q;
  // The tag clear leaves tag 0 in every slot, so marks take tag 1.
  assign eng_gs_pass_parity = 1'b1;
  assign eng_vnu_osd.mark_parity = 1'b1;
  assign eng_vnu_osd.clear_start = (state == StClearStart);
  assign eng_vnu_osd.walk_start = (state == StWalkStart);
  assign eng_vnu_osd.walk_gen = osd_gen_q;
  assign eng_vnu_osd.flip_start = (state == StFlipStart);
  assign ctl_osd_clear = (state == StPassStart) && (pass_kind_q == PassMark);
  assign ctl_osd_gather = (state == StPassStart) && (pass_kind_q == PassGather);
  assign ctl_osd_solve = (state == StSolveStart);
  assign ctl_osd_flip = (state == StFlipStart);
  assign ctl_osd_busy = (state >= StClearGap);

  // WINDOW RECORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= '0;
      current <= '0;
    end else begin
      if (start_accept) begin
        waiting <= start_window;
      end
      if (state == StSweep && vnu_eng_sweep.done && waiting_valid) begin
        current <= waiting;
      end else begin
        if (state == StLeg && gs_eng_leg_done) begin
          current.summary.graph_error  <= gs_eng_graph_error;
          current.summary.parity_error <= current.summary.parity_error || gs_eng_parity_error;
        end
        if (state == StPass && gs_eng_leg_done && gs_eng_parity_error) begin
          current.summary.parity_error <= 1'b1;
        end
        if ((state != StIdle) && (state != StSweep) && vnu_eng_parity_event) begin
          current.summary.parity_error <= 1'b1;
        end
        if ((state == StDetWait) && det_filled && det_cancelled) begin
          current.decode       <= 1'b0;
          current.export_words <= '0;
        end
        if (leg_end) begin
          current.summary.converged  <= relay_ctl_window_converged;
          current.summary.legs       <= relay_ctl_legs;
          current.summary.iterations <= iterations;
        end
        // A pass stopped by a graph error fails the post-processor and flags the window.
        if (pass_error) begin
          current.summary.graph_error <= 1'b1;
        end
        if (osd_finish) begin
          current.summary.converged    <= osd_solved;
          current.summary.osd          <= osd_solved;
          current.summary.osd_overflow <= osd_overflow;
          current.summary.osd_failed   <= osd_failed;
        end
        if (state == StExport) begin
          current.summary.weight <= relay_ctl_weight;
        end
      end
    end
  end

  // ITERATIONS KEPT
  // Counted over every leg of the window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iterations <= '0;
    end else if (window_begin) begin
      iterations <= '0;
    end else if (pipe_ctl_iteration) begin
      iterations <= iterations + 1'b1;
    end
  end

  // DONE
  logic done_now;

  assign done_now = (state == StSweep) && vnu_eng_sweep.done && current_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_sch_done_valid <= 1'b0;
      ctl_rpt_window     <= '0;
    end else begin
      eng_sch_done_valid <= done_now;
      ctl_rpt_window.done <= done_now && current.decode;
      ctl_rpt_window.legs <= (done_now && current.decode) ? current.summary.legs : '0;
      ctl_rpt_window.unconverged <= done_now && current.decode && !current.summary.converged;
      ctl_rpt_window.graph_error <= done_now && current.summary.graph_error;
      ctl_rpt_window.osd_solved <= done_now && current.summary.osd;
      ctl_rpt_window.osd_overflow <= done_now && current.summary.osd_overflow;
      ctl_rpt_window.osd_failed <= done_now && current.summary.osd_failed;
      ctl_rpt_window.osd <= done_now && (current.summary.osd || current.summary.osd_overflow ||
          current.summary.osd_failed);
    end
  end

  always_ff @(posedge clk) begin
    if (done_now) eng_sch_done_sum <= current.summary;
  end

  // CNP SETTINGS
  // Sampled at each decode start, when every record left in the pipeline is
  // past the check-node units.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_cnp_alpha <= '0;
      ctl_cnp_beta  <= '0;
    end else if (start_accept) begin
      ctl_cnp_alpha <= regs_eng_alpha;
      ctl_cnp_beta  <= regs_eng_beta;
    end
  end

  // LEG CONTROL
  // Leg 0 takes the context's limit. A later leg's table entry is loaded as its
  // restart sweep starts, so that its gamma feeds the sweep.
  assign eng_gs_job = current.job;
  assign eng_gs_buf = current.buffer;
  assign eng_gs_phases = current.phases;
  assign eng_gs_leg = relay_ctl_leg;
  always_comb begin
    if (pass_kind_q != PassNone) eng_gs_max_iter = IterW'(1);
    else if (relay_ctl_leg == '0) eng_gs_max_iter = current.max_iter;
    else eng_gs_max_iter = vnu_eng_max_iter;
  end
  assign eng_conv_rows = current.rows;
  assign eng_vnu_leg_load = HasRelay &&
      (((state == StLegStart) && (relay_ctl_leg == '0)) || ((state == StRestart) && restart_q));
  assign eng_vnu_leg_bank = current.job.tbl_bank;

  // ISSUE HOLD
  // The next leg starts two cycles after its restart sweep, and its first group
  // is held until the sweep reads its second-last word. The group is looked up
  // in that cycle and issues right after the sweep's last read. The sweep
  // writes that word one cycle later, so the VNU forwards the write to the
  // first record's read, and every later read finds it in the banks.
  logic [WordW:0] hold_count;
  logic [WordW:0] hold_cycles;

  assign hold_cycles = (current.export_words > (WordW + 1)'(2)) ?
      current.export_words - (WordW + 1)'(2) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count        <= '0;
      eng_gs_issue_hold <= 1'b0;
    end else if ((state == StRestart) && restart_q) begin
      hold_count        <= hold_cycles;
      eng_gs_issue_hold <= (hold_cycles != '0);
    end else if (eng_gs_issue_hold) begin
      hold_count        <= hold_count - 1'b1;
      eng_gs_issue_hold <= (hold_count != (WordW + 1)'(1));
    end
  end

  assign ctl_busy = (state != StIdle);

endmodule
