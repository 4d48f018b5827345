// One prior lane: merges up to four mechanism LLRs in list order, one box-plus per stage.
module lbv_prior_gen_lane
  import lbv_pkg::*;
(
    input logic clk,

    input logic [           2:0] stage_en,    // capture enables of the three stages
    input logic [MechPerCol-1:0] mech_valid,
    input llr_t [MechPerCol-1:0] mech_llr,

    output llr_t prior
);

  // STAGE 1: mechanisms 0 and 1
  llr_t merge_01;
  logic acc1_valid_q;
  llr_t acc1_q;
  logic [MechPerCol-1:2] rest1_valid_q;
  llr_t [MechPerCol-1:2] rest1_llr_q;

  lbv_boxplus u_merge_01 (
      .a     (mech_llr[0]),
      .b     (mech_llr[1]),
      .result(merge_01)
  );

  always_ff @(posedge clk) begin
    if (stage_en[0]) begin
      acc1_valid_q <= mech_valid[0] || mech_valid[1];
      if (mech_valid[0] && mech_valid[1]) begin
        acc1_q <= merge_01;
      end else begin
        acc1_q <= mech_valid[0] ? mech_llr[0] : mech_llr[1];
      end
      rest1_valid_q <= mech_valid[MechPerCol-1:2];
      rest1_llr_q   <= mech_llr[MechPerCol-1:2];
    end
  end

  // STAGE 2: mechanism 2
  llr_t merge_2;
  logic acc2_valid_q;
  llr_t acc2_q;
  logic rest2_valid_q;
  llr_t rest2_llr_q;

  lbv_boxplus u_merge_2 (
      .a     (acc1_q),
      .b     (rest1_llr_q[2]),
      .result(merge_2)
  );

  always_ff @(posedge clk) begin
    if (stage_en[1]) begin
      acc2_valid_q <= acc1_valid_q || rest1_valid_q[2];
      if (acc1_valid_q && rest1_valid_q[2]) begin
        acc2_q <= merge_2;
      end else begin
        acc2_q <= acc1_valid_q ? acc1_q : rest1_llr_q[2];
      end
      rest2_valid_q <= rest1_valid_q[3];
      rest2_llr_q   <= rest1_llr_q[3];
    end
  end

  // STAGE 3: mechanism 3, empty list
  llr_t merge_3;
  llr_t prior_q;

  lbv_boxplus u_merge_3 (
      .a     (acc2_q),
      .b     (rest2_llr_q),
      .result(merge_3)
  );

  always_ff @(posedge clk) begin
    if (stage_en[2]) begin
      if (acc2_valid_q && rest2_valid_q) begin
        prior_q <= merge_3;
      end else if (acc2_valid_q) begin
        prior_q <= acc2_q;
      end else if (rest2_valid_q) begin
        prior_q <= rest2_llr_q;
      end else begin
        prior_q <= llr_t'(LlrMax);
      end
    end
  end

  assign prior = prior_q;

endmodule
