// Assertions bound to the post-processor's row former.
/* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as their disable
module lbv_osd_rows_chk
  import lbv_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       pipe_rows_valid_t14,
    input osd_pass_e                                  pipe_rows_pass_t14,
    input seg_result_t [     NumCnp-1:0][        1:0] cnp_rows_seg,
    input logic        [OsdRowPorts-1:0]              rows_osd_valid,
    input osd_row_t    [OsdRowPorts-1:0]              rows_osd_row,
    input logic                                       gather_t15,
    input logic        [     NumCnp-1:0]              pending_any,
    input logic        [     NumCnp-1:0][OsdCols-1:0] pending_cols
);

  logic gather_record;

  assign gather_record = pipe_rows_valid_t14 && (pipe_rows_pass_t14 == PassGather);

  // INPUTS
  assert property (@(posedge clk) disable iff (!rst_n) pipe_rows_valid_t14 |-> !$isunknown(
      pipe_rows_pass_t14
  ))
  else $error("rows: pass kind unknown with a record");

  assert property (@(posedge clk) disable iff (!rst_n) gather_record |-> !$isunknown(cnp_rows_seg))
  else $error("rows: row results unknown in a gather pass");

  // HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rows_osd_valid))
  else $error("rows: row valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) (|rows_osd_valid) |-> $past(
      gather_record, 2
  ))
  else $error("rows: row sent two cycles after no gather record");

  for (genvar r = 0; r < OsdRowPorts; r++) begin : g_port
    localparam int unsigned Cnp = r / 2;
    localparam int unsigned Half = r % 2;

    assert property (@(posedge clk) disable iff (!rst_n) rows_osd_valid[r] |-> !$isunknown(
        rows_osd_row[r]
    ))
    else $error("rows: row on port %0d unknown", r);

    assert property (@(posedge clk) disable iff (!rst_n)
        rows_osd_valid[r] |-> (|rows_osd_row[r].cols))
    else $error("rows: row on port %0d reads no indexed column", r);

    // A row leaves on the port of the half that ends it, and half 1 ends a
    // row only in a paired processor.
    assert property (@(posedge clk) disable iff (!rst_n) rows_osd_valid[r] |-> $past(
        cnp_rows_seg[Cnp][Half].valid, 2
    ))
    else $error("rows: row on port %0d without a row end", r);
  end

  // ROW REGISTERS
  assert property (@(posedge clk) disable iff (!rst_n) !gather_t15 |=> $stable(rows_osd_row))
  else $error("rows: row registers changed outside a gather record");

  // PENDING HALF ROWS
  // A processor holds lanes for a row of two records only between the
  // records, so nothing is pending when another kind of record arrives.
  for (genvar k = 0; k < NumCnp; k++) begin : g_cnp
    assert property (@(posedge clk) disable iff (!rst_n) pending_any[k] == (|pending_cols[k]))
    else $error("rows: processor %0d pending flag and columns disagree", k);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_rows_valid_t14 && (pipe_rows_pass_t14 != PassGather) |=> !(|pending_any))
  else $error("rows: half row left pending after a gather pass");

endmodule

bind lbv_osd_rows lbv_osd_rows_chk u_osd_rows_chk (.*);
/* verilator lint_on SYNCASYNCNET */
