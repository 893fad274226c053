// FP16 multiply

module bkn_f16_mul (
    input  logic [15:0] i_a,
    input  logic [15:0] i_b,
    output logic [15:0] o_result
);

  logic        [21:0] product;
  logic signed [ 7:0] exponent;
  logic               sign;
  logic               special;
  logic        [15:0] special_result;

  bkn_fp_mul_product #(
      .EXP_WIDTH (5),
      .FRAC_WIDTH(10)
  ) u_product (
      .i_a             (i_a),
      .i_b             (i_b),
      .o_product       (product),
      .o_exp           (exponent),
      .o_sign          (sign),
      .o_special       (special),
      .o_special_result(special_result)
  );

  bkn_fp_mul_round #(
      .EXP_WIDTH (5),
      .FRAC_WIDTH(10)
  ) u_round (
      .i_product       (product),
      .i_exp           (exponent),
      .i_sign          (sign),
      .i_special       (special),
      .i_special_result(special_result),
      .o_result        (o_result)
  );

endmodule
