// Assertions on the post-processor solver's request rules, bound into every instance.
/* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as their disable
module lbv_osd_chk
  import lbv_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ctl_osd_clear,
    input logic                                 vnu_osd_col_valid,
    input logic                 [  OsdColW:0]   osd_vnu_col_count,
    input logic                                 ctl_osd_gather,
    input logic                 [OsdRowPorts-1:0] rows_osd_valid,
    input logic                                 ctl_osd_solve,
    input logic                                 osd_ctl_solve_done,
    input logic                                 ctl_osd_flip,
    input logic                                 osd_vnu_flip_valid,
    input logic                                 osd_ctl_flip_done
);

  localparam int unsigned SolveBound = 3 * OsdCols + 16;
  localparam int unsigned FlipBound = 2 * OsdCols + 8;
  localparam int unsigned WaitW = $clog2(SolveBound + 1);

  // REQUEST TRACKING
  logic solving_q;
  logic flipping_q;
  logic [WaitW-1:0] wait_q;
  logic busy;

  // The unit is idle again in the cycle of a done pulse, so a request may come with it.
  assign busy = (solving_q && !osd_ctl_solve_done) || (flipping_q && !osd_ctl_flip_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solving_q  <= 1'b0;
      flipping_q <= 1'b0;
      wait_q     <= '0;
    end else begin
      if (osd_ctl_solve_done || ctl_osd_clear) begin
        solving_q <= 1'b0;
      end
      if (osd_ctl_flip_done || ctl_osd_clear) begin
        flipping_q <= 1'b0;
      end
      if (ctl_osd_solve && !busy && !ctl_osd_clear) begin
        solving_q <= 1'b1;
        wait_q    <= '0;
      end else if (ctl_osd_flip && !busy && !ctl_osd_clear) begin
        flipping_q <= 1'b1;
        wait_q     <= '0;
      end else if (solving_q || flipping_q) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // CONTROL MISUSE
  // The matrix and the column table are the solve's operands, so nothing may write them
  // while a solve or a flip list runs.
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !(|rows_osd_valid))
  else $error("osd: rows gathered during a solve or a flip list");

  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !vnu_osd_col_valid)
  else $error("osd: column appended during a solve or a flip list");

  assert property (@(posedge clk) disable iff (!rst_n)
      busy |-> !(ctl_osd_solve || ctl_osd_flip || ctl_osd_gather || ctl_osd_clear))
  else $error("osd: request during a solve or a flip list");

  assert property (@(posedge clk) disable iff (!rst_n) !(ctl_osd_solve && ctl_osd_flip))
  else $error("osd: solve and flip requested together");

  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_osd_gather || ctl_osd_clear) |-> !(|rows_osd_valid))
  else $error("osd: rows in the cycle of a gather or clear pulse");

  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_osd_clear || ctl_osd_solve || ctl_osd_flip) |-> !vnu_osd_col_valid)
  else $error("osd: column appended with a clear, solve or flip pulse");

  assert property (@(posedge clk) disable iff (!rst_n)
      vnu_osd_col_valid |-> (osd_vnu_col_count < (OsdColW + 1)'(OsdCols)))
  else $error("osd: column appended past index %0d", OsdCols - 1);

  // OUTPUTS
  assert property (@(posedge clk) disable iff (!rst_n) osd_vnu_col_count <= (OsdColW + 1)'(OsdCols))
  else $error("osd: column count %0d above %0d", osd_vnu_col_count, OsdCols);

  assert property (@(posedge clk) disable iff (!rst_n) osd_ctl_solve_done |-> solving_q)
  else $error("osd: solve done without a solve");

  assert property (@(posedge clk) disable iff (!rst_n)
      (osd_vnu_flip_valid || osd_ctl_flip_done) |-> flipping_q)
  else $error("osd: flip output without a flip request");

  assert property (@(posedge clk) disable iff (!rst_n) !(osd_vnu_flip_valid && osd_ctl_flip_done))
  else $error("osd: flip done with a flipped column");

  assert property (@(posedge clk) disable iff (!rst_n) !(solving_q && wait_q >= WaitW'(SolveBound)))
  else $error("osd: solve longer than %0d cycles", SolveBound);

  assert property (@(posedge clk) disable iff (!rst_n) !(flipping_q && wait_q >= WaitW'(FlipBound)))
  else $error("osd: flip list longer than %0d cycles", FlipBound);

endmodule

bind lbv_osd lbv_osd_chk u_osd_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_osd_clear     (ctl_osd_clear),
    .vnu_osd_col_valid (vnu_osd_col_valid),
    .osd_vnu_col_count (osd_vnu_col_count),
    .ctl_osd_gather    (ctl_osd_gather),
    .rows_osd_valid    (rows_osd_valid),
    .ctl_osd_solve     (ctl_osd_solve),
    .osd_ctl_solve_done(osd_ctl_solve_done),
    .ctl_osd_flip      (ctl_osd_flip),
    .osd_vnu_flip_valid(osd_vnu_flip_valid),
    .osd_ctl_flip_done (osd_ctl_flip_done)
);
/* verilator lint_on SYNCASYNCNET */
