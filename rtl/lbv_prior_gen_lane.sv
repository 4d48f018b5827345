// One prior lane: merges up to four mechanism LLRs in list order, one box-plus per stage.
module lbv_prior_gen_lane
  import lbv_pkg::*;
(
    input logic clk,

    input logic [           3:0] stage_en,    // capture enables of the four stages
    input logic [MechPerCol-1:0] mech_valid,
    input logic [MechPerCol-1:0] mech_sign,
    input mag_t [MechPerCol-1:0] mech_mag,

    output llr_t prior
);

  // The accumulator is kept in sign and magnitude, so no stage negates.

  // STAGE 1: mechanisms 0 and 1
  logic                  merge_01_sign;
  mag_t                  merge_01_mag;
  logic                  acc1_valid_q;
  logic                  acc1_sign_q;
  mag_t                  acc1_mag_q;
  logic [MechPerCol-1:2] rest1_valid_q;
  logic [MechPerCol-1:2] rest1_sign_q;
  mag_t [MechPerCol-1:2] rest1_mag_q;

  lbv_boxplus u_merge_01 (
      .a_sign(mech_sign[0]),
      .a_mag (mech_mag[0]),
      .b_sign(mech_sign[1]),
      .b_mag (mech_mag[1]),
      .sign  (merge_01_sign),
      .mag   (merge_01_mag)
  );

  always_ff @(posedge clk) begin
    if (stage_en[0]) begin
      acc1_valid_q <= mech_valid[0] || mech_valid[1];
      if (mech_valid[0] && mech_valid[1]) begin
        acc1_sign_q <= merge_01_sign;
        acc1_mag_q  <= merge_01_mag;
      end else begin
        acc1_sign_q <= mech_valid[0] ? mech_sign[0] : mech_sign[1];
        acc1_mag_q  <= mech_valid[0] ? mech_mag[0] : mech_mag[1];
      end
      rest1_valid_q <= mech_valid[MechPerCol-1:2];
      rest1_sign_q  <= mech_sign[MechPerCol-1:2];
      rest1_mag_q   <= mech_mag[MechPerCol-1:2];
    end
  end

  // STAGE 2: mechanism 2
  logic merge_2_sign;
  mag_t merge_2_mag;
  logic acc2_valid_q;
  logic acc2_sign_q;
  mag_t acc2_mag_q;
  logic rest2_valid_q;
  logic rest2_sign_q;
  mag_t rest2_mag_q;

  lbv_boxplus u_merge_2 (
      .a_sign(acc1_sign_q),
      .a_mag (acc1_mag_q),
      .b_sign(rest1_sign_q[2]),
      .b_mag (rest1_mag_q[2]),
      .sign  (merge_2_sign),
      .mag   (merge_2_mag)
  );

  always_ff @(posedge clk) begin
    if (stage_en[1]) begin
      acc2_valid_q <= acc1_valid_q || rest1_valid_q[2];
      if (acc1_valid_q && rest1_valid_q[2]) begin
        acc2_sign_q <= merge_2_sign;
        acc2_mag_q  <= merge_2_mag;
      end else begin
        acc2_sign_q <= acc1_valid_q ? acc1_sign_q : rest1_sign_q[2];
        acc2_mag_q  <= acc1_valid_q ? acc1_mag_q : rest1_mag_q[2];
      end
      rest2_valid_q <= rest1_valid_q[3];
      rest2_sign_q  <= rest1_sign_q[3];
      rest2_mag_q   <= rest1_mag_q[3];
    end
  end

  // STAGE 3: mechanism 3, empty list
  logic merge_3_sign;
  mag_t merge_3_mag;
  logic acc3_sign_q;
  mag_t acc3_mag_q;

  lbv_boxplus u_merge_3 (
      .a_sign(acc2_sign_q),
      .a_mag (acc2_mag_q),
      .b_sign(rest2_sign_q),
      .b_mag (rest2_mag_q),
      .sign  (merge_3_sign),
      .mag   (merge_3_mag)
  );

  always_ff @(posedge clk) begin
    if (stage_en[2]) begin
      if (acc2_valid_q && rest2_valid_q) begin
        acc3_sign_q <= merge_3_sign;
        acc3_mag_q  <= merge_3_mag;
      end else if (acc2_valid_q) begin
        acc3_sign_q <= acc2_sign_q;
        acc3_mag_q  <= acc2_mag_q;
      end else if (rest2_valid_q) begin
        acc3_sign_q <= rest2_sign_q;
        acc3_mag_q  <= rest2_mag_q;
      end else begin
        acc3_sign_q <= 1'b0;
        acc3_mag_q  <= mag_t'(LlrMax);
      end
    end
  end

  // STAGE 4: back to two's complement
  llr_t prior_q;

  always_ff @(posedge clk) begin
    if (stage_en[3]) begin
      prior_q <= acc3_sign_q ? -llr_t'({1'b0, acc3_mag_q}) : llr_t'({1'b0, acc3_mag_q});
    end
  end

  assign prior = prior_q;

endmodule
