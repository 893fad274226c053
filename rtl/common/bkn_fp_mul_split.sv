// Floating-point multiply over a clock edge

module bkn_fp_mul_split #(
    parameter  int EXP_WIDTH  = 8,
    parameter  int FRAC_WIDTH = 23,
    localparam int WIDTH      = 1 + EXP_WIDTH + FRAC_WIDTH,
    localparam int SIG_WIDTH  = FRAC_WIDTH + 1
) (
    input  logic             i_clk,
    input  logic             i_enable,
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    output logic [WIDTH-1:0] o_result
);

  logic        [2*SIG_WIDTH-1:0] product;
  logic signed [  EXP_WIDTH+2:0] exponent;
  logic                          sign;
  logic                          special;
  logic        [      WIDTH-1:0] special_result;

  logic        [2*SIG_WIDTH-1:0] product_r;
  logic signed [  EXP_WIDTH+2:0] exponent_r;
  logic                          sign_r;
  logic                          special_r;
  logic        [      WIDTH-1:0] special_result_r;

  // Multiply the significands in the clock of the operands
  bkn_fp_mul_product #(
      .EXP_WIDTH (EXP_WIDTH),
      .FRAC_WIDTH(FRAC_WIDTH)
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
    if (i_enable) begin
      product_r        <= product;
      exponent_r       <= exponent;
      sign_r           <= sign;
      special_r        <= special;
      special_result_r <= special_result;
    end
  end

  // Normalize and round in the next clock
  bkn_fp_mul_round #(
      .EXP_WIDTH (EXP_WIDTH),
      .FRAC_WIDTH(FRAC_WIDTH)
  ) u_round (
      .i_product       (product_r),
      .i_exp           (exponent_r),
      .i_sign          (sign_r),
      .i_special       (special_r),
      .i_special_result(special_result_r),
      .o_result        (o_result)
  );

endmodule
