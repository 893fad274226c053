// FP32 multiply, two stages

module bkn_f32_mul (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    output logic        o_valid,
    output logic [31:0] o_result
);

  logic        [47:0] product;
  logic signed [10:0] exponent;
  logic               sign;
  logic               special;
  logic        [31:0] special_result;
  logic        [31:0] result;

  logic               valid_r;
  logic        [47:0] product_r;
  logic signed [10:0] exponent_r;
  logic               sign_r;
  logic               special_r;
  logic        [31:0] special_result_r;

  // Stage 1: multiply the significands
  bkn_fp_mul_product #(
      .EXP_WIDTH (8),
      .FRAC_WIDTH(23)
  ) u_product (
      .i_a             (i_a),
      .i_b             (i_b),
      .o_product       (product),
      .o_exp           (exponent),
      .o_sign          (sign),
      .o_special       (special),
      .o_special_result(special_result)
  );

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      product_r        <= product;
      exponent_r       <= exponent;
      sign_r           <= sign;
      special_r        <= special;
      special_result_r <= special_result;
    end
  end

  // Stage 2: normalize and round
  bkn_fp_mul_round #(
      .EXP_WIDTH (8),
      .FRAC_WIDTH(23)
  ) u_round (
      .i_product       (product_r),
      .i_exp           (exponent_r),
      .i_sign          (sign_r),
      .i_special       (special_r),
      .i_special_result(special_result_r),
      .o_result        (result)
  );

  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      o_result <= result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      valid_r <= i_valid;
      o_valid <= valid_r;
    end
  end

endmodule
