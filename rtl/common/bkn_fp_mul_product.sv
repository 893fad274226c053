// Floating-point multiply, product half

module bkn_fp_mul_product #(
    parameter  int EXP_WIDTH  = 5,
    parameter  int FRAC_WIDTH = 10,
    localparam int WIDTH      = 1 + EXP_WIDTH + FRAC_WIDTH,
    localparam int SIG_WIDTH  = FRAC_WIDTH + 1
) (
    input  logic        [      WIDTH-1:0] i_a,
    input  logic        [      WIDTH-1:0] i_b,
    output logic        [2*SIG_WIDTH-1:0] o_product,
    output logic signed [  EXP_WIDTH+2:0] o_exp,
    output logic                          o_sign,
    output logic                          o_special,
    output logic        [      WIDTH-1:0] o_special_result
);

  localparam int BIAS = (1 << (EXP_WIDTH - 1)) - 1;
  localparam logic [EXP_WIDTH-1:0] EXP_MAX = '1;
  localparam logic [WIDTH-1:0] QUIET_NAN = {1'b0, EXP_MAX, 1'b1, {(FRAC_WIDTH - 1) {1'b0}}};

  logic [ EXP_WIDTH-1:0] a_exp;
  logic [ EXP_WIDTH-1:0] b_exp;
  logic [FRAC_WIDTH-1:0] a_frac;
  logic [FRAC_WIDTH-1:0] b_frac;
  logic                  a_zero;
  logic                  b_zero;
  logic                  a_nan;
  logic                  b_nan;
  logic                  a_inf;
  logic                  b_inf;

  assign {a_exp, a_frac} = i_a[WIDTH-2:0];
  assign {b_exp, b_frac} = i_b[WIDTH-2:0];
  assign a_zero = i_a[WIDTH-2:0] == '0;
  assign b_zero = i_b[WIDTH-2:0] == '0;
  assign a_nan = (a_exp == EXP_MAX) && (a_frac != '0);
  assign b_nan = (b_exp == EXP_MAX) && (b_frac != '0);
  assign a_inf = (a_exp == EXP_MAX) && (a_frac == '0);
  assign b_inf = (b_exp == EXP_MAX) && (b_frac == '0);
  assign o_sign = i_a[WIDTH-1] ^ i_b[WIDTH-1];

  // Multiply the significands and sum the exponents
  assign o_product = {a_exp != '0, a_frac} * {b_exp != '0, b_frac};
  assign o_exp = $signed(
      {3'b000, (a_exp == '0) ? EXP_WIDTH'(1) : a_exp}
  ) + $signed(
      {3'b000, (b_exp == '0) ? EXP_WIDTH'(1) : b_exp}
  ) - (EXP_WIDTH + 3)'(BIAS);

  // Resolve NaN, infinity and zero operands
  always_comb begin
    o_special = 1'b1;
    o_special_result = QUIET_NAN;
    if (a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf)) begin
      o_special_result = QUIET_NAN;
    end else if (a_inf || b_inf) begin
      o_special_result = {o_sign, EXP_MAX, {FRAC_WIDTH{1'b0}}};
    end else if (a_zero || b_zero) begin
      o_special_result = {o_sign, {(WIDTH - 1) {1'b0}}};
    end else begin
      o_special = 1'b0;
    end
  end

endmodule
