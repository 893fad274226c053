// Floating-point multiply, normalize and round half

module bkn_fp_mul_round #(
    parameter  int EXP_WIDTH  = 5,
    parameter  int FRAC_WIDTH = 10,
    localparam int WIDTH      = 1 + EXP_WIDTH + FRAC_WIDTH,
    localparam int SIG_WIDTH  = FRAC_WIDTH + 1
) (
    input  logic        [2*SIG_WIDTH-1:0] i_product,
    input  logic signed [  EXP_WIDTH+2:0] i_exp,
    input  logic                          i_sign,
    input  logic                          i_special,
    input  logic        [      WIDTH-1:0] i_special_result,
    output logic        [      WIDTH-1:0] o_result
);

  localparam int PRODUCT_WIDTH = 2 * SIG_WIDTH;
  localparam int COUNT_WIDTH = $clog2(PRODUCT_WIDTH + 1);
  localparam int DENORM_WIDTH = $clog2(PRODUCT_WIDTH + 1);
  localparam logic [EXP_WIDTH-1:0] EXP_MAX = '1;

  logic        [  COUNT_WIDTH-1:0] leading;
  logic signed [    EXP_WIDTH+2:0] top_exp;
  logic        [PRODUCT_WIDTH-1:0] normal;
  logic signed [    EXP_WIDTH+2:0] denorm_distance;
  logic        [ DENORM_WIDTH-1:0] denorm_shift;
  logic        [PRODUCT_WIDTH-1:0] aligned;
  logic                            denorm_sticky;
  logic        [    EXP_WIDTH-1:0] field_exp;
  logic                            round_bit;
  logic                            sticky;
  logic                            round_up;
  logic        [        WIDTH-2:0] magnitude;

  bkn_lzc #(
      .WIDTH(PRODUCT_WIDTH)
  ) u_lzc (
      .i_value(i_product),
      .o_count(leading)
  );

  // Normalize the product and find the exponent of its leading one
  assign normal = i_product << leading;
  assign top_exp = i_exp + (EXP_WIDTH + 3)'(1) - $signed({1'b0, (EXP_WIDTH + 2)'(leading)});

  // Shift tiny results down to the subnormal scale
  assign denorm_distance = (EXP_WIDTH + 3)'(1) - top_exp;
  always_comb begin
    if (top_exp >= 1) begin
      denorm_shift = '0;
    end else if (denorm_distance > (EXP_WIDTH + 3)'(PRODUCT_WIDTH)) begin
      denorm_shift = DENORM_WIDTH'(PRODUCT_WIDTH);
    end else begin
      denorm_shift = DENORM_WIDTH'(denorm_distance);
    end
  end
  assign aligned = normal >> denorm_shift;
  assign denorm_sticky = (normal & ~({PRODUCT_WIDTH{1'b1}} << denorm_shift)) != '0;

  // Round to nearest even, letting the carry reach the exponent
  assign field_exp = (top_exp >= 1) ? top_exp[EXP_WIDTH-1:0] : '0;
  assign round_bit = aligned[SIG_WIDTH-1];
  assign sticky = (aligned[SIG_WIDTH-2:0] != '0) | denorm_sticky;
  assign round_up = round_bit & (sticky | aligned[SIG_WIDTH]);
  assign magnitude = {field_exp, aligned[PRODUCT_WIDTH-2:SIG_WIDTH]} + (WIDTH - 1)'(round_up);

  always_comb begin
    if (i_special) begin
      o_result = i_special_result;
    end else if (top_exp >= $signed({3'b000, EXP_MAX})) begin
      o_result = {i_sign, EXP_MAX, {FRAC_WIDTH{1'b0}}};
    end else begin
      o_result = {i_sign, magnitude};
    end
  end

endmodule
