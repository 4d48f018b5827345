// Convergence: credits rows at write-back and ends the leg at a group end once every row holds.
module lbv_conv
  import lbv_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            eng_conv_leg_start,
    input  logic        [ WinRowW-1:0]      eng_conv_rows,
    // record at t+15
    input  logic                            eng_conv_valid,
    input  logic        [NumLanes-1:0]      vnu_conv_flip,
    input  seg_result_t [  NumCnp-1:0][1:0] eng_conv_seg,
    input  logic        [  NumCnp-1:0]      eng_conv_pair,
    input  logic                            eng_conv_group_last,
    output logic                            conv_eng_kill,
    output logic                            conv_gs_stop,
    output logic                            conv_eng_converged
);

  localparam int unsigned Slots = 2 * NumCnp;  // row slots per record in credit order
  localparam int unsigned SlotCountW = $clog2(Slots + 1);

  logic [WinRowW-1:0] rows_q;
  logic [WinRowW-1:0] count_q;
  logic converged_q;
  logic [NumCnp-1:0] carry_flip_q;  // flips of a 32-edge row's first record

  // FLIPS PER ROW
  logic [NumCnp-1:0][1:0] half_flip;
  logic [NumCnp-1:0] cnp_flip;

  always_comb begin
    for (int k = 0; k < NumCnp; k++) begin
      for (int h = 0; h < 2; h++) begin
        half_flip[k][h] = |vnu_conv_flip[k*CnpLanes+h*SegLanes+:SegLanes];
      end
      cnp_flip[k] = half_flip[k][0] || half_flip[k][1];
    end
  end

  // ROW SLOTS
  // Slot 2k + h is processor k, half h. A processor without its pair bit carries one row on
  // half 0, and its flips include those of the first record of a 32-edge row.
  logic [ Slots-1:0] slot_valid;
  logic [ Slots-1:0] slot_good;
  logic [NumCnp-1:0] row_ends;

  always_comb begin
    for (int k = 0; k < NumCnp; k++) begin
      if (eng_conv_pair[k]) begin
        for (int h = 0; h < 2; h++) begin
          slot_valid[2*k+h] = eng_conv_seg[k][h].valid;
          slot_good[2*k+h]  = eng_conv_seg[k][h].satisfied && !half_flip[k][h];
        end
        row_ends[k] = 1'b1;
      end else begin
        slot_valid[2*k]   = eng_conv_seg[k][0].valid;
        slot_good[2*k]    = eng_conv_seg[k][0].satisfied && !cnp_flip[k] && !carry_flip_q[k];
        slot_valid[2*k+1] = 1'b0;
        slot_good[2*k+1]  = 1'b0;
        row_ends[k]       = eng_conv_seg[k][0].valid;
      end
    end
  end

  // COUNT AFTER THIS RECORD
  // A bad row resets the count, so only the good rows after the last bad one add to it.
  logic [Slots-1:0] slot_bad;
  logic [Slots-1:0] bad_after;
  logic [SlotCountW-1:0] good_all;
  logic [SlotCountW-1:0] good_tail;
  logic [WinRowW:0] count_sum;
  logic [WinRowW-1:0] count_next;
  logic [WinRowW:0] rows_left;
  logic rows_reached;
  logic rows_passed;

  // The rows still missing are formed from the registers beside the flip count, so the saturation
  // and the decision compare the count alone and do not wait for the sum.
  assign rows_left = (WinRowW + 1)'(rows_q) - (WinRowW + 1)'(count_q);

  always_comb begin
    slot_bad = slot_valid & ~slot_good;
    bad_after[Slots-1] = 1'b0;
    for (int i = Slots - 2; i >= 0; i--) begin
      bad_after[i] = bad_after[i+1] || slot_bad[i+1];
    end
    good_all  = '0;
    good_tail = '0;
    for (int i = 0; i < Slots; i++) begin
      good_all += SlotCountW'(slot_valid[i] && slot_good[i]);
      good_tail += SlotCountW'(slot_valid[i] && slot_good[i] && !bad_after[i]);
    end
    if (|slot_bad) begin
      count_sum = (WinRowW + 1)'(good_tail);
      rows_reached = ((WinRowW + 1)'(good_tail) >= (WinRowW + 1)'(rows_q));
      rows_passed = ((WinRowW + 1)'(good_tail) > (WinRowW + 1)'(rows_q));
    end else begin
      count_sum = (WinRowW + 1)'(count_q) + (WinRowW + 1)'(good_all);
      rows_reached = rows_left[WinRowW] || ((WinRowW + 1)'(good_all) >= rows_left);
      rows_passed = rows_left[WinRowW] || ((WinRowW + 1)'(good_all) > rows_left);
    end
    count_next = rows_passed ? rows_q : count_sum[WinRowW-1:0];
  end

  logic unused_sum;
  assign unused_sum = count_sum[WinRowW];  // set only with rows_passed

  // STATE
  logic record_counts;
  logic converges;

  assign record_counts = eng_conv_valid && !converged_q;
  assign converges = record_counts && eng_conv_group_last && rows_reached;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_q       <= '0;
      count_q      <= '0;
      converged_q  <= 1'b0;
      carry_flip_q <= '0;
    end else if (eng_conv_leg_start) begin
      rows_q       <= eng_conv_rows;
      count_q      <= '0;
      converged_q  <= 1'b0;
      carry_flip_q <= '0;
    end else if (record_counts) begin
      count_q     <= count_next;
      converged_q <= converges;
      for (int k = 0; k < NumCnp; k++) begin
        carry_flip_q[k] <= row_ends[k] ? 1'b0 : (carry_flip_q[k] || cnp_flip[k]);
      end
    end
  end

  assign conv_eng_kill      = eng_conv_valid && converged_q;
  assign conv_gs_stop       = converged_q;
  assign conv_eng_converged = converged_q;

endmodule
