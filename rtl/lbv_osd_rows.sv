// Gather rows: the indexed columns and residual of each row a gather pass reads, in credit order.
module lbv_osd_rows
  import lbv_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // CNP outputs at t+14
    input  logic                                pipe_rows_valid_t14,
    input  osd_pass_e                           pipe_rows_pass_t14,
    input  post_t       [     NumLanes-1:0]      cnp_rows_q,
    input  logic        [     NumLanes-1:0]      cnp_rows_mark,
    input  logic        [     NumLanes-1:0]      cnp_rows_lane_valid,
    input  seg_result_t [       NumCnp-1:0][1:0] cnp_rows_seg,
    // rows at t+16
    output logic        [  OsdRowPorts-1:0]      rows_osd_valid,
    output osd_row_t    [  OsdRowPorts-1:0]      rows_osd_row
);

  typedef logic [OsdCols-1:0] cols_t;

  // HALF ROWS (t+14)
  // Every marked lane is indexed by the time of a gather pass, so the low bits
  // of its word are its column index.
  logic                           gather_t14;
  cols_t [NumCnp-1:0][1:0]        half_cols_t14;
  logic  [NumCnp-1:0][1:0]        half_any_t14;

  assign gather_t14 = pipe_rows_valid_t14 && (pipe_rows_pass_t14 == PassGather);

  always_comb begin
    for (int unsigned k = 0; k < NumCnp; k++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        half_cols_t14[k][h] = '0;
        half_any_t14[k][h]  = 1'b0;
        for (int unsigned i = 0; i < SegLanes; i++) begin
          int unsigned lane;
          logic        marked;
          lane = k * CnpLanes + h * SegLanes + i;
          marked = cnp_rows_lane_valid[lane] && cnp_rows_mark[lane];
          half_any_t14[k][h] |= marked;
          for (int unsigned c = 0; c < OsdCols; c++) begin
            half_cols_t14[k][h][c] |= marked && (cnp_rows_q[lane][OsdColW-1:0] == OsdColW'(c));
          end
        end
      end
    end
  end

  // HALF ROWS (t+15)
  logic                           gather_t15;
  cols_t       [NumCnp-1:0][1:0]  half_cols_t15;
  logic        [NumCnp-1:0][1:0]  half_any_t15;
  seg_result_t [NumCnp-1:0][1:0]  seg_t15;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gather_t15 <= 1'b0;
    else gather_t15 <= gather_t14;
  end

  always_ff @(posedge clk) begin
    if (gather_t14) begin
      half_cols_t15 <= half_cols_t14;
      half_any_t15  <= half_any_t14;
      seg_t15       <= cnp_rows_seg;
    end
  end

  // ROWS (t+15)
  // Half 1 ends a row of its own only in a paired processor, and otherwise its
  // lanes belong to the row of half 0. A record that ends no row at a processor
  // is the first of a two-record row there (or leaves the processor idle), and
  // its lanes wait for the second record.
  cols_t [NumCnp-1:0]             pending_cols;
  logic  [NumCnp-1:0]             pending_any;
  cols_t [OsdRowPorts-1:0]        row_cols;
  logic  [OsdRowPorts-1:0]        row_valid;
  logic  [OsdRowPorts-1:0]        row_resid;

  always_comb begin
    for (int unsigned k = 0; k < NumCnp; k++) begin
      logic paired;
      paired = seg_t15[k][1].valid;
      row_cols[2*k] = pending_cols[k] | half_cols_t15[k][0]
          | (paired ? cols_t'(0) : half_cols_t15[k][1]);
      row_valid[2*k] = gather_t15 && seg_t15[k][0].valid
          && (pending_any[k] || half_any_t15[k][0] || (!paired && half_any_t15[k][1]));
      row_resid[2*k] = !seg_t15[k][0].satisfied;
      row_cols[2*k+1] = half_cols_t15[k][1];
      row_valid[2*k+1] = gather_t15 && paired && half_any_t15[k][1];
      row_resid[2*k+1] = !seg_t15[k][1].satisfied;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_any  <= '0;
      pending_cols <= '0;
    end else if (gather_t15) begin
      for (int unsigned k = 0; k < NumCnp; k++) begin
        if (!seg_t15[k][0].valid && !seg_t15[k][1].valid) begin
          pending_any[k]  <= half_any_t15[k][0] || half_any_t15[k][1];
          pending_cols[k] <= half_cols_t15[k][0] | half_cols_t15[k][1];
        end else begin
          pending_any[k]  <= 1'b0;
          pending_cols[k] <= '0;
        end
      end
    end
  end

  // OUTPUT REGISTERS (t+16)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rows_osd_valid <= '0;
    else rows_osd_valid <= row_valid;
  end

  always_ff @(posedge clk) begin
    if (gather_t15) begin
      for (int unsigned r = 0; r < OsdRowPorts; r++) begin
        rows_osd_row[r].cols  <= row_cols[r];
        rows_osd_row[r].resid <= row_resid[r];
      end
    end
  end

endmodule
