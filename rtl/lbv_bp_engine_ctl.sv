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
    input  logic                                   vnu_eng_parity_event,
    // sweep
    output logic                                   eng_vnu_sweep_start,
    output logic                                   eng_vnu_sweep_leg_end,
    output logic                                   eng_vnu_sweep_restart,
    output logic        [    WordW:0]              eng_vnu_export_words,
    output logic                                   eng_vnu_export_zero,
    output logic        [        1:0]              eng_vnu_export_sol,
    output logic        [    WordW:0]              eng_vnu_load_words,
    output logic                                   eng_vnu_load_half,
    input  logic                                   vnu_eng_sweep_done,
    input  logic                                   vnu_eng_weight_valid,
    input  logic signed [WeightW-1:0]              vnu_eng_weight,
    // buffer roles
    output logic                                   eng_sol_swap_valid,
    output logic        [        1:0]              eng_sol_swap_buf,
    // state for events
    output logic                                   ctl_busy,
    output logic                                   ctl_window_done,
    output logic        [   LegW-1:0]              ctl_window_legs,
    output logic                                   ctl_window_unconverged,
    output logic                                   ctl_graph_error_done,
    output logic                                   ctl_det_wait
);

  typedef enum logic [3:0] {
    StIdle,
    StSweep,
    StDetWait,
    StLegStart,
    StLeg,
    StDrain,
    StRestart,
    StLegSweep,
    StExport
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
    dec_sum_t           summary;
  } window_t;

  localparam logic [WordW:0] SlotWordsW = (WordW + 1)'(SlotWords);
  localparam int unsigned DrainW = $clog2(LatPipe + 1);
  localparam int unsigned DrainCycles = LatPipe - 3;  // from the cycle after the last issue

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
        .vnu_relay_weight_valid    (vnu_eng_weight_valid),
        .vnu_relay_weight          (vnu_eng_weight),
        .relay_ctl_weight          (relay_ctl_weight),
        .relay_sol_swap_valid      (eng_sol_swap_valid),
        .relay_sol_swap_buf        (eng_sol_swap_buf)
    );
  end else begin : g_one_leg
    // One leg, committed as it ends, and no memory term.
    logic unused_relay;

    assign unused_relay = ^{regs_eng_relay_enable, regs_eng_relay_legs, regs_eng_relay_solutions,
                            vnu_eng_weight_valid, vnu_eng_weight};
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

  assign eng_vnu_sweep_start = start_accept || export_go || (state == StRestart);
  assign eng_vnu_sweep_leg_end = (state == StRestart);
  assign eng_vnu_sweep_restart = restart_q;

  always_comb begin
    eng_vnu_export_words = '0;
    eng_vnu_load_words   = '0;
    eng_vnu_load_half    = sch_eng_start_half;
    if (state == StRestart) begin
      eng_vnu_export_words = current.export_words;
      eng_vnu_load_words   = current.export_words;
      eng_vnu_load_half    = current.half;
    end else begin
      if (export_go && export_now) eng_vnu_export_words = current.export_words;
      if (start_accept && start_window.decode) eng_vnu_load_words = gs_eng_words[sch_eng_start_buf];
    end
  end

  assign eng_vnu_export_zero = current.export_zero;
  assign eng_vnu_export_sol  = current.sol;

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
      if (eng_vnu_sweep_start) sweep_busy <= 1'b1;
      else if (vnu_eng_sweep_done) sweep_busy <= 1'b0;
      if ((state == StRestart) && (current.export_words != '0)) weight_busy <= 1'b1;
      else if (vnu_eng_weight_valid) weight_busy <= 1'b0;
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
          if (vnu_eng_sweep_done) begin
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
            state     <= relay_ctl_leg_sweep ? StRestart : StExport;
          end else if (gs_eng_leg_done) begin
            state <= StDrain;
          end
        end
        StRestart: begin
          state <= StLegSweep;
        end
        StLegSweep: begin
          if (restart_q) state <= StLegStart;
          else if (vnu_eng_sweep_done) state <= StExport;
        end
        StExport: begin
          if (!relay_ctl_busy) state <= StSweep;
        end
        default: state <= StIdle;
      endcase
      if (start_accept) waiting_valid <= 1'b1;
    end
  end

  // WINDOW RECORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= '0;
      current <= '0;
    end else begin
      if (start_accept) begin
        waiting <= start_window;
      end
      if (state == StSweep && vnu_eng_sweep_done && waiting_valid) begin
        current <= waiting;
      end else begin
        if (state == StLeg && gs_eng_leg_done) begin
          current.summary.graph_error  <= gs_eng_graph_error;
          current.summary.parity_error <= current.summary.parity_error || gs_eng_parity_error;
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

  assign done_now = (state == StSweep) && vnu_eng_sweep_done && current_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_sch_done_valid     <= 1'b0;
      ctl_window_done        <= 1'b0;
      ctl_window_legs        <= '0;
      ctl_window_unconverged <= 1'b0;
      ctl_graph_error_done   <= 1'b0;
    end else begin
      eng_sch_done_valid     <= done_now;
      ctl_window_done        <= done_now && current.decode;
      ctl_window_legs        <= (done_now && current.decode) ? current.summary.legs : '0;
      ctl_window_unconverged <= done_now && current.decode && !current.summary.converged;
      ctl_graph_error_done   <= done_now && current.summary.graph_error;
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
  assign ctl_leg_start = (state == StLegStart);
  assign eng_gs_job = current.job;
  assign eng_gs_buf = current.buffer;
  assign eng_gs_leg = relay_ctl_leg;
  assign eng_gs_max_iter = (relay_ctl_leg == '0) ? current.max_iter : vnu_eng_max_iter;
  assign eng_conv_rows = current.rows;
  assign eng_vnu_leg_load = HasRelay &&
      (((state == StLegStart) && (relay_ctl_leg == '0)) || ((state == StRestart) && restart_q));
  assign eng_vnu_leg_bank = current.job.tbl_bank;

  // ISSUE HOLD
  // The next leg starts two cycles after its restart sweep, and its first group
  // is held until the sweep reads its second-last word. The group is looked up
  // in that cycle and issues right after the sweep's last read, when the
  // sweep's last write is forwarded to it.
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
