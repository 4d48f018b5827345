// Engine parity reports and the event register.
module lbv_bp_engine_report
  import lbv_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // window accept
    input  logic               sch_rpt_start_valid,
    input  logic               ctl_rpt_start_ready,
    // parity errors of the graph pool and the leg table
    input  logic               gs_rpt_parity_event,
    input  logic    [    15:0] gs_rpt_parity_entry,
    input  logic               vnu_rpt_parity_event,
    input  logic    [    15:0] vnu_rpt_parity_entry,
    // activity
    input  logic               ctl_rpt_busy,
    input  logic               ctl_rpt_det_wait,
    input  window_outcome_t    ctl_rpt_window,
    input  logic               ctl_rpt_osd_busy,
    input  logic               gs_rpt_record,
    input  logic    [     7:0] gs_rpt_edges,
    input  logic               gs_rpt_stall,
    input  logic               gs_rpt_load_owed,
    input  logic               pipe_rpt_iteration,
    // events
    output events_t            rpt_regs_events
);

  // PARITY REPORTS
  // Each table is reported once per window, over all of its legs. The window's
  // reads have all ended before the next window is accepted.
  logic graph_parity_reported;
  logic leg_parity_reported;
  logic graph_parity_report;
  logic leg_parity_report;
  logic window_accept;

  assign window_accept = sch_rpt_start_valid && ctl_rpt_start_ready;
  assign graph_parity_report = gs_rpt_parity_event && !graph_parity_reported;
  assign leg_parity_report = vnu_rpt_parity_event && !leg_parity_reported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      graph_parity_reported <= 1'b0;
      leg_parity_reported   <= 1'b0;
    end else if (window_accept || graph_parity_report || leg_parity_report) begin
      graph_parity_reported <= !window_accept && (graph_parity_reported || graph_parity_report);
      leg_parity_reported   <= !window_accept && (leg_parity_reported || leg_parity_report);
    end
  end

  // EVENTS
  // A parity error of the leg table waits one cycle when it meets one of the
  // graph pool, so that both reach the registers.
  logic leg_parity_pending;
  logic [15:0] leg_parity_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leg_parity_pending <= 1'b0;
      leg_parity_entry   <= '0;
    end else if (leg_parity_report && graph_parity_report) begin
      leg_parity_pending <= 1'b1;
      leg_parity_entry   <= vnu_rpt_parity_entry;
    end else if (!graph_parity_report) begin
      leg_parity_pending <= 1'b0;
    end
  end

  events_t events;

  always_comb begin
    events              = '0;
    // The post-processor's cycles count on their own, not as decode cycles.
    events.decode_cycle = ctl_rpt_busy && !ctl_rpt_det_wait && !ctl_rpt_osd_busy;
    events.osd_cycle    = ctl_rpt_osd_busy;
    events.record       = gs_rpt_record;
    events.edges        = gs_rpt_edges;
    events.stall        = gs_rpt_stall;
    events.window       = ctl_rpt_window.done;
    events.legs         = ctl_rpt_window.legs;
    events.unconverged  = ctl_rpt_window.unconverged;
    events.iteration    = pipe_rpt_iteration;
    events.graph_error  = ctl_rpt_window.graph_error;
    events.osd_window   = ctl_rpt_window.osd;
    events.osd_solved   = ctl_rpt_window.osd_solved;
    events.osd_overflow = ctl_rpt_window.osd_overflow;
    events.osd_failed   = ctl_rpt_window.osd_failed;
    // A started window that waits for its detectors leaves the engine idle.
    events.idle_carry   = ctl_rpt_det_wait && gs_rpt_load_owed;
    events.idle_ingest  = ctl_rpt_det_wait && !gs_rpt_load_owed;
    events.parity_table = TblGraph;
    if (graph_parity_report) begin
      events.parity_error = 1'b1;
      events.parity_entry = gs_rpt_parity_entry;
    end else if (leg_parity_pending) begin
      events.parity_error = 1'b1;
      events.parity_table = TblLeg;
      events.parity_entry = leg_parity_entry;
    end else if (leg_parity_report) begin
      events.parity_error = 1'b1;
      events.parity_table = TblLeg;
      events.parity_entry = vnu_rpt_parity_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rpt_regs_events <= '0;
    else rpt_regs_events <= events;
  end

endmodule
