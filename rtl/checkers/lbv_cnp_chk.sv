// Assertions on the check-node processor: message bounds, row control and check-state access.
module lbv_cnp_chk
  import lbv_pkg::*;
#(
    parameter  int unsigned CsWords = 512,
    localparam int unsigned CsAddrW = (CsWords > 1) ? $clog2(CsWords) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic     gs_cnp_valid,
    input cnp_ctl_t gs_cnp_ctl,
    input logic     gs_cnp_first_iter,
    input osd_pass_e gs_cnp_pass,

    input logic                       cnp_vnu_valid,
    input post_t       [CnpLanes-1:0] cnp_vnu_q,
    input llr_t        [CnpLanes-1:0] cnp_vnu_r,
    input logic        [CnpLanes-1:0] cnp_vnu_lane_valid,
    input seg_result_t [         1:0] cnp_conv_seg,

    input logic                r_old_valid,
    input llr_t [CnpLanes-1:0] r_old,

    input cnp_ctl_t                ctl_t6,
    input lane_rd_t [CnpLanes-1:0] lane_t6,

    input logic [1:0]              cs_wr_en,
    input logic [1:0][CsAddrW-1:0] cs_wr_addr
);

  localparam int unsigned LatWrite = 14;  // issue to check-state write
  localparam int unsigned LatRead = 4;  // issue to check-state read
  localparam int unsigned LatLanes = 6;  // issue to lanes
  localparam int unsigned LatOut = 6 + LatCnp;
  localparam int unsigned Depth = (LatOut > LatWrite) ? LatOut : LatWrite;

  typedef struct packed {
    logic                    valid;
    logic                    pass;  // a post-processor pass, which sends words unsaturated
    logic [1:0]              ends;   // the row of a half ends here, so its state is written
    logic [1:0][CsAddrW-1:0] addr;
  } issued_t;

  function automatic logic first_of_two(input cnp_ctl_t ctl);
    return !ctl.pair && ctl.seg[0].valid && ctl.seg[0].first && !ctl.seg[0].last;
  endfunction

  function automatic logic second_of_two(input cnp_ctl_t ctl);
    return !ctl.pair && ctl.seg[0].valid && !ctl.seg[0].first;
  endfunction

  function automatic logic format_ok(input cnp_ctl_t ctl);
    if (ctl.pair) begin
      return (!ctl.seg[0].valid || (ctl.seg[0].first && ctl.seg[0].last))
          && (!ctl.seg[1].valid || (ctl.seg[1].first && ctl.seg[1].last));
    end
    return !ctl.seg[1].valid && (!ctl.seg[0].valid || ctl.seg[0].first || ctl.seg[0].last);
  endfunction

  // Assertions see reset through this alias so that lint does not count it as a synchronous use.
  logic in_reset;
  assign in_reset = !rst_n;

  // ISSUE HISTORY
  issued_t        issued_t0;
  issued_t        history          [Depth:1];
  logic     [1:0] reads_t0;
  cnp_ctl_t       prev_ctl;
  logic           prev_valid;
  logic     [1:0] read_meets_write;

  always_comb begin
    issued_t0.valid = gs_cnp_valid;
    issued_t0.pass = gs_cnp_valid && (gs_cnp_pass != PassNone);
    for (int h = 0; h < 2; h++) begin
      if (gs_cnp_ctl.pair) begin
        issued_t0.ends[h] = gs_cnp_valid && gs_cnp_ctl.seg[h].valid && gs_cnp_ctl.seg[h].last;
        issued_t0.addr[h] = CsAddrW'(gs_cnp_ctl.seg[h].slot);
        reads_t0[h] = gs_cnp_valid && !gs_cnp_first_iter && gs_cnp_ctl.seg[h].valid;
      end else begin
        issued_t0.ends[h] = gs_cnp_valid && gs_cnp_ctl.seg[0].valid && gs_cnp_ctl.seg[0].last;
        issued_t0.addr[h] = CsAddrW'(gs_cnp_ctl.seg[0].slot);
        reads_t0[h] = gs_cnp_valid && !gs_cnp_first_iter && gs_cnp_ctl.seg[0].valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= Depth; k++) begin
        history[k] <= '0;
      end
      prev_valid <= 1'b0;
      prev_ctl   <= '0;
    end else begin
      history[1] <= issued_t0;
      for (int k = 2; k <= Depth; k++) begin
        history[k] <= history[k-1];
      end
      prev_valid <= gs_cnp_valid;
      prev_ctl   <= gs_cnp_ctl;
    end
  end

  // A row read before the previous write of its word has landed gets stale messages. Only a
  // record with an edge in the half's row uses what it read, and such a record names a column
  // that the scoreboard holds, so the check waits for the lanes.
  logic [LatLanes:1][1:0] meets_q;
  logic [1:0] edge_t6;

  always_comb begin
    read_meets_write = '0;
    for (int h = 0; h < 2; h++) begin
      for (int k = 1; k <= LatWrite - LatRead; k++) begin
        if (reads_t0[h] && history[k].ends[h] && history[k].addr[h] == issued_t0.addr[h]) begin
          read_meets_write[h] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meets_q <= '0;
    end else begin
      meets_q <= {meets_q[LatLanes-1:1], read_meets_write};
    end
  end

  always_comb begin
    edge_t6 = '0;
    for (int lane = 0; lane < CnpLanes; lane++) begin
      for (int h = 0; h < 2; h++) begin
        if (lane_t6[lane].valid && (!ctl_t6.pair || (lane / SegLanes == h))) begin
          edge_t6[h] = 1'b1;
        end
      end
    end
  end

  // ROW CONTROL
  a_pass_first_iter :
  assert property (@(posedge clk) disable iff (in_reset)
      gs_cnp_valid && gs_cnp_pass != PassNone |-> gs_cnp_first_iter)
  else $error("post-processor pass issued outside a first iteration");

  a_row_format :
  assert property (@(posedge clk) disable iff (in_reset) gs_cnp_valid |-> format_ok(gs_cnp_ctl))
  else $error("row control with an impossible first/last/pair combination");

  a_two_records_next :
  assert property (@(posedge clk) disable iff (in_reset) prev_valid && first_of_two(
      prev_ctl
  ) |-> gs_cnp_valid && second_of_two(
      gs_cnp_ctl
  ) && gs_cnp_ctl.seg[0].slot == prev_ctl.seg[0].slot)
  else $error("first record of a 32-edge row not followed by its second record");

  a_two_records_prev :
  assert property (@(posedge clk) disable iff (in_reset) gs_cnp_valid && second_of_two(
      gs_cnp_ctl
  ) |-> prev_valid && first_of_two(
      prev_ctl
  ))
  else $error("second record of a 32-edge row without its first record");

  // CHECK-STATE ACCESS
  for (genvar h = 0; h < 2; h++) begin : g_cs_half
    a_cs_write_once :
    assert property (@(posedge clk) disable iff (in_reset) cs_wr_en[h] == history[LatWrite].ends[h])
    else $error("check-state write of half %0d not exactly once per row", h);

    a_cs_write_addr :
    assert property (@(posedge clk) disable iff (in_reset)
        cs_wr_en[h] |-> cs_wr_addr[h] == history[LatWrite].addr[h])
    else $error("check-state write of half %0d to the wrong word", h);

    a_cs_read_clear :
    assert property (@(posedge clk) disable iff (in_reset) !(meets_q[LatLanes][h] && edge_t6[h]))
    else $error("row of half %0d issued again before its check state was written", h);
  end

  // OUTPUTS
  a_out_latency :
  assert property (@(posedge clk) disable iff (in_reset) cnp_vnu_valid == history[LatOut].valid)
  else $error("output valid not exactly %0d cycles after issue", LatOut);

  for (genvar h = 0; h < 2; h++) begin : g_seg
    a_seg_valid :
    assert property (@(posedge clk) disable iff (in_reset) cnp_conv_seg[h].valid |-> cnp_vnu_valid)
    else $error("row result of half %0d without a record", h);

    a_seg_satisfied :
    assert property (@(posedge clk) disable iff (in_reset)
        cnp_conv_seg[h].satisfied |-> cnp_conv_seg[h].valid)
    else $error("satisfied set on an invalid half %0d", h);
  end

  for (genvar lane = 0; lane < CnpLanes; lane++) begin : g_lane
    a_r_new_bound :
    assert property (@(posedge clk) disable iff (in_reset)
        cnp_vnu_valid |-> cnp_vnu_r[lane] != llr_t'(-LlrMax - 1))
    else $error("R_new of lane %0d beyond the message range", lane);

    a_r_new_idle :
    assert property (@(posedge clk) disable iff (in_reset)
        cnp_vnu_valid && !cnp_vnu_lane_valid[lane] |-> cnp_vnu_r[lane] == '0)
    else $error("R_new on invalid lane %0d", lane);

    a_q_bound :
    assert property (@(posedge clk) disable iff (in_reset)
        cnp_vnu_valid && cnp_vnu_lane_valid[lane] && !history[LatOut].pass
        |-> cnp_vnu_q[lane] != post_t'(-PostMax - 1))
    else $error("Q of lane %0d beyond the posterior range", lane);

    a_r_old_bound :
    assert property (@(posedge clk) disable iff (in_reset)
        r_old_valid |-> r_old[lane] != llr_t'(-LlrMax - 1))
    else $error("R_old of lane %0d beyond the message range", lane);
  end

endmodule

bind lbv_cnp lbv_cnp_chk #(
    .CsWords(CsWords)
) u_lbv_cnp_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .gs_cnp_valid      (gs_cnp_valid),
    .gs_cnp_ctl        (gs_cnp_ctl),
    .gs_cnp_first_iter (gs_cnp_first_iter),
    .gs_cnp_pass       (gs_cnp_pass),
    .cnp_vnu_valid     (cnp_vnu_valid),
    .cnp_vnu_q         (cnp_vnu_q),
    .cnp_vnu_r         (cnp_vnu_r),
    .cnp_vnu_lane_valid(cnp_vnu_lane_valid),
    .cnp_conv_seg      (cnp_conv_seg),
    .r_old_valid       (stage_valid[6]),
    .r_old             (r_old_t6),
    .ctl_t6            (stage_ctl[6].ctl),
    .lane_t6           (rdn_cnp_lane),
    .cs_wr_en          (cs_wr_en_t14),
    .cs_wr_addr        (cs_wr_addr_t14)
);
