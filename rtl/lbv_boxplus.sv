// Box-plus of two LLRs: min-sum with the table correction.
module lbv_boxplus
  import lbv_pkg::*;
(
    input  llr_t a,
    input  llr_t b,
    output llr_t result
);

  localparam logic [7:0][2:0] Corr = {3'd0, 3'd0, 3'd0, 3'd1, 3'd1, 3'd2, 3'd3, 3'd5};

  // Steps of four LSBs, the last step covering everything above.
  function automatic logic [2:0] corr(input logic [5:0] step);
    return (step > 6'd7) ? Corr[7] : Corr[step[2:0]];
  endfunction

  logic                   sign;
  logic        [MagW-1:0] mag_a;
  logic        [MagW-1:0] mag_b;
  logic        [MagW-1:0] mag_min;
  logic        [MagW-1:0] mag_max;
  logic        [     7:0] mag_sum;
  logic        [MagW-1:0] mag_diff;
  logic signed [     9:0] t;
  logic        [MagW-1:0] mag_out;

  // Operands are never -128: table values are clamped on the way in.
  assign sign = a[LlrW-1] ^ b[LlrW-1];
  assign mag_a = a[LlrW-1] ? MagW'(-a) : MagW'(a);
  assign mag_b = b[LlrW-1] ? MagW'(-b) : MagW'(b);
  assign mag_min = (mag_a < mag_b) ? mag_a : mag_b;
  assign mag_max = (mag_a < mag_b) ? mag_b : mag_a;
  assign mag_sum = 8'(mag_a) + 8'(mag_b);
  assign mag_diff = mag_max - mag_min;

  assign t = 10'(mag_min) + 10'(corr(6'(mag_sum >> 2))) - 10'(corr(6'(mag_diff >> 2)));

  always_comb begin
    if (t[9]) begin
      mag_out = '0;
    end else if (t > 10'sd127) begin
      mag_out = MagW'(LlrMax);
    end else begin
      mag_out = t[MagW-1:0];
    end
  end

  assign result = sign ? -llr_t'({1'b0, mag_out}) : llr_t'({1'b0, mag_out});

endmodule
