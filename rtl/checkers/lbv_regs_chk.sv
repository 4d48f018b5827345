// Assertions for the register file: AXI4-Lite responses, the table bus and the configuration rules.
module lbv_regs_chk
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx = 8
) (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic irq,
    input logic regs_all_tbl_valid,
    input tbl_wr_t regs_all_tbl,
    input logic [NumCtx-1:0] regs_ing_abort,
    input ctx_cfg_t [NumCtx-1:0] regs_all_cfg
);

  // READY AND VALID IN RESET
  // Sampled on the clock: the reset is asynchronous, so a combinational check would see the
  // flops in the middle of clearing.
  // Judged from the second edge in reset, as a power-on from random state may
  // show no falling edge of the synchronized reset.
  bit armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  assert property (@(posedge clk) armed && !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !irq && !regs_all_tbl_valid)
  else $error("an output is active in reset");

  // RESPONSES HOLD UNTIL TAKEN
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid)
  else $error("bvalid dropped before bready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ))
  else $error("read response changed before rready");

  // TABLE BUS
  function automatic int unsigned table_words(input tbl_id_e table_id);
    case (table_id)
      TblGraph: return GraphRecWords;
      TblTmplDir, TblMech: return 2;
      TblLeg: return 33;
      default: return 1;
    endcase
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_all_tbl_valid |-> regs_all_tbl.valid[0] && (regs_all_tbl.table_id <= TblHeat))
  else $error("table write without lane 0 or with an unknown table");

  for (genvar j = 0; j < TblLanes; j++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
                     regs_all_tbl_valid && regs_all_tbl.valid[j] |->
                     regs_all_tbl.lane[j].parity == ^regs_all_tbl.lane[j].data)
    else $error("table word with bad parity in lane %0d", j);

    assert property (@(posedge clk) disable iff (!rst_n)
                     regs_all_tbl_valid && regs_all_tbl.valid[j] |->
                     (int'(regs_all_tbl.lane[j].word) < table_words(
        regs_all_tbl.table_id
    )) && (regs_all_tbl.lane[j].last == (int'(regs_all_tbl.lane[j].word) == table_words(
        regs_all_tbl.table_id
    ) - 1)))
    else $error("table word outside its entry in lane %0d", j);

    if (j > 0) begin : g_next
      assert property (@(posedge clk) disable iff (!rst_n)
                       regs_all_tbl_valid && regs_all_tbl.valid[j] |-> regs_all_tbl.valid[j-1])
      else $error("table lane %0d valid above an empty lane", j);

      assert property (@(posedge clk) disable iff (!rst_n)
                       regs_all_tbl_valid && regs_all_tbl.valid[j] && regs_all_tbl.lane[j-1].last |->
                       (regs_all_tbl.lane[j].word == '0) &&
                       (regs_all_tbl.lane[j].entry == regs_all_tbl.lane[j-1].entry + 16'd1))
      else $error("table lane %0d does not start the entry after lane %0d", j, j - 1);

      assert property (@(posedge clk) disable iff (!rst_n)
                       regs_all_tbl_valid && regs_all_tbl.valid[j] && !regs_all_tbl.lane[j-1].last |->
                       (regs_all_tbl.lane[j].word == regs_all_tbl.lane[j-1].word + 7'd1) &&
                       (regs_all_tbl.lane[j].entry == regs_all_tbl.lane[j-1].entry))
      else $error("table lane %0d does not hold the word after lane %0d", j, j - 1);
    end : g_next
  end : g_lane

  // ABORT PULSES AND ENABLED CONFIGURATIONS
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    assert property (@(posedge clk) disable iff (!rst_n) regs_ing_abort[c] |=> !regs_ing_abort[c])
    else $error("abort on context %0d wider than one cycle", c);

    assert property (@(posedge clk) disable iff (!rst_n)
                     regs_all_cfg[c].enable |-> (regs_all_cfg[c].rounds inside {[1 : MaxRounds]}) &&
                     (regs_all_cfg[c].commit inside {[1 : regs_all_cfg[c].rounds]}) &&
                     (regs_all_cfg[c].dets inside {[1 : MaxDetPerRound]}) &&
                     (regs_all_cfg[c].phases inside {2, 3}) && (regs_all_cfg[c].max_iter != 0))
    else $error("context %0d enabled with a configuration the rules refuse", c);

    assert property (@(posedge clk) disable iff (!rst_n) regs_all_cfg[c].enable && $past(
        regs_all_cfg[c].enable
    ) |-> $stable(
        regs_all_cfg[c]
    ))
    else $error("configuration of enabled context %0d changed", c);
  end : g_ctx

endmodule

bind lbv_regs lbv_regs_chk #(
    .NumCtx(NumCtx)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .irq(irq),
    .regs_all_tbl_valid(regs_all_tbl_valid),
    .regs_all_tbl(regs_all_tbl),
    .regs_ing_abort(regs_ing_abort),
    .regs_all_cfg(regs_all_cfg)
);
