// Floating-point add, normalize and round half

module bkn_fp_add_round #(
    parameter  int EXP_WIDTH  = 5,
    parameter  int FRAC_WIDTH = 10,
    localparam int WIDTH      = 1 + EXP_WIDTH + FRAC_WIDTH,
    localparam int SUM_WIDTH  = FRAC_WIDTH + 5,
    localparam int COUNT_WIDTH = $clog2(SUM_WIDTH)
) (
    input  logic [SUM_WIDTH-1:0] i_sum,
    input  logic [COUNT_WIDTH-1:0] i_leading,
    input  logic [EXP_WIDTH-1:0] i_exp,
    input  logic                 i_sign,
    input  logic                 i_zero_sign,
    input  logic                 i_special,
    input  logic [    WIDTH-1:0] i_special_result,
    output logic [    WIDTH-1:0] o_result
);

  localparam int NORM_WIDTH = SUM_WIDTH - 1;
  localparam logic [EXP_WIDTH-1:0] EXP_MAX = '1;

  logic [  EXP_WIDTH-1:0] exp_limit;
  logic [COUNT_WIDTH-1:0] shift;
  logic [ NORM_WIDTH-1:0] normal;
  logic [    EXP_WIDTH:0] normal_exp;
  logic [  EXP_WIDTH-1:0] field_exp;
  logic                   round_up;
  logic [      WIDTH-2:0] magnitude;

  // Normalize by the leading zeros below the carry bit, stopping at the smallest normal exponent
  assign exp_limit = i_exp - 1'b1;
  assign shift = (32'(i_leading) > 32'(exp_limit)) ? COUNT_WIDTH'(exp_limit) : i_leading;

  always_comb begin
    if (i_sum[SUM_WIDTH-1]) begin
      normal     = {i_sum[SUM_WIDTH-1:2], i_sum[1] | i_sum[0]};
      normal_exp = {1'b0, i_exp} + 1'b1;
    end else begin
      normal     = i_sum[NORM_WIDTH-1:0] << shift;
      normal_exp = {1'b0, i_exp} - (EXP_WIDTH + 1)'(shift);
    end
  end

  // Round to nearest even, letting the carry reach the exponent
  assign field_exp = normal[NORM_WIDTH-1] ? normal_exp[EXP_WIDTH-1:0] : '0;
  assign round_up  = normal[2] & (normal[1] | normal[0] | normal[3]);
  assign magnitude = {field_exp, normal[NORM_WIDTH-2:3]} + (WIDTH - 1)'(round_up);

  always_comb begin
    if (i_special) begin
      o_result = i_special_result;
    end else if (i_sum == '0) begin
      o_result = {i_zero_sign, {(WIDTH - 1) {1'b0}}};
    end else if (normal_exp >= {1'b0, EXP_MAX}) begin
      o_result = {i_sign, EXP_MAX, {FRAC_WIDTH{1'b0}}};
    end else begin
      o_result = {i_sign, magnitude};
    end
  end

endmodule
