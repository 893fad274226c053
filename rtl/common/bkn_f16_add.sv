// FP16 add and subtract

module bkn_f16_add (
    input  logic [15:0] i_a,
    input  logic [15:0] i_b,
    input  logic        i_sub,
    output logic [15:0] o_result
);

  logic [14:0] sum;
  logic [ 4:0] exponent;
  logic        sign;
  logic        zero_sign;
  logic        special;
  logic [15:0] special_result;
  logic [ 3:0] leading;

  bkn_fp_add_align #(
      .EXP_WIDTH (5),
      .FRAC_WIDTH(10)
  ) u_align (
      .i_a             (i_a),
      .i_b             (i_b),
      .i_sub           (i_sub),
      .o_sum           (sum),
      .o_exp           (exponent),
      .o_sign          (sign),
      .o_zero_sign     (zero_sign),
      .o_special       (special),
      .o_special_result(special_result)
  );

  bkn_lzc #(
      .WIDTH(14)
  ) u_lzc (
      .i_value(sum[13:0]),
      .o_count(leading)
  );

  bkn_fp_add_round #(
      .EXP_WIDTH (5),
      .FRAC_WIDTH(10)
  ) u_round (
      .i_sum           (sum),
      .i_leading       (leading),
      .i_exp           (exponent),
      .i_sign          (sign),
      .i_zero_sign     (zero_sign),
      .i_special       (special),
      .i_special_result(special_result),
      .o_result        (o_result)
  );

endmodule
