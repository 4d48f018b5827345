// Box-plus of two LLRs in sign and magnitude: min-sum with the table correction.
module lbv_boxplus
  import lbv_pkg::*;
(
    input  logic            a_sign,
    input  logic [MagW-1:0] a_mag,
    input  logic            b_sign,
    input  logic [MagW-1:0] b_mag,
    output logic            sign,
    output logic [MagW-1:0] mag
);

  localparam logic [7:0][2:0] Corr = {3'd0, 3'd0, 3'd0, 3'd1, 3'd1, 3'd2, 3'd3, 3'd5};

  // Steps of four LSBs, the last step covering everything above.
  function automatic logic [2:0] corr(input logic [5:0] step);
    return (step > 6'd7) ? Corr[7] : Corr[step[2:0]];
  endfunction

  logic                   a_smaller;
  logic        [MagW-1:0] mag_min;
  logic        [     7:0] mag_sum;
  logic        [MagW-1:0] mag_diff;
  logic signed [     3:0] corr_delta;
  logic signed [     7:0] t;

  assign a_smaller = a_mag < b_mag;
  assign mag_min = a_smaller ? a_mag : b_mag;
  assign mag_sum = 8'(a_mag) + 8'(b_mag);
  assign mag_diff = a_smaller ? b_mag - a_mag : a_mag - b_mag;

  // The two corrections are at most 5 apart, so their difference is formed beside the minimum.
  assign corr_delta = 4'(corr(6'(mag_sum >> 2))) - 4'(corr(6'(mag_diff >> 2)));
  assign t = 8'(mag_min) + 8'(corr_delta);

  // The upper end of the saturation is never reached: a positive correction needs both
  // magnitudes below 20, and two magnitudes of 127 give 122.
  assign mag = t[7] ? '0 : t[MagW-1:0];

  // Zero counts as positive.
  assign sign = (a_sign ^ b_sign) && (mag != '0);

endmodule
