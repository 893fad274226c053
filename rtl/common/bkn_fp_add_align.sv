// Floating-point add, alignment half

module bkn_fp_add_align #(
    parameter  int EXP_WIDTH  = 5,
    parameter  int FRAC_WIDTH = 10,
    localparam int WIDTH      = 1 + EXP_WIDTH + FRAC_WIDTH,
    localparam int SUM_WIDTH  = FRAC_WIDTH + 5
) (
    input  logic [    WIDTH-1:0] i_a,
    input  logic [    WIDTH-1:0] i_b,
    input  logic                 i_sub,
    output logic [SUM_WIDTH-1:0] o_sum,
    output logic [EXP_WIDTH-1:0] o_exp,
    output logic                 o_sign,
    output logic                 o_zero_sign,
    output logic                 o_special,
    output logic [    WIDTH-1:0] o_special_result
);

  localparam int SIG_WIDTH = FRAC_WIDTH + 1;
  localparam int EXT_WIDTH = SIG_WIDTH + 3;
  localparam int SHIFT_WIDTH = $clog2(EXT_WIDTH + 1);
  localparam logic [EXP_WIDTH-1:0] EXP_MAX = '1;
  localparam logic [WIDTH-1:0] QUIET_NAN = {1'b0, EXP_MAX, 1'b1, {(FRAC_WIDTH - 1) {1'b0}}};

  logic                   a_sign;
  logic                   b_sign;
  logic [  EXP_WIDTH-1:0] a_exp;
  logic [  EXP_WIDTH-1:0] b_exp;
  logic [ FRAC_WIDTH-1:0] a_frac;
  logic [ FRAC_WIDTH-1:0] b_frac;
  logic                   a_nan;
  logic                   b_nan;
  logic                   a_inf;
  logic                   b_inf;
  logic                   effective_sub;
  logic                   swap;
  logic [  EXP_WIDTH-1:0] big_exp;
  logic [  EXP_WIDTH-1:0] small_exp;
  logic [  SIG_WIDTH-1:0] big_sig;
  logic [  SIG_WIDTH-1:0] small_sig;
  logic [  EXP_WIDTH-1:0] distance;
  logic [SHIFT_WIDTH-1:0] shift;
  logic [  EXT_WIDTH-1:0] small_ext;
  logic [  EXT_WIDTH-1:0] small_aligned;
  logic                   sticky;

  // Unpack, folding the subtraction into the sign of b
  assign {a_sign, a_exp, a_frac} = i_a;
  assign b_sign = i_b[WIDTH-1] ^ i_sub;
  assign {b_exp, b_frac} = i_b[WIDTH-2:0];

  assign a_nan = (a_exp == EXP_MAX) && (a_frac != '0);
  assign b_nan = (b_exp == EXP_MAX) && (b_frac != '0);
  assign a_inf = (a_exp == EXP_MAX) && (a_frac == '0);
  assign b_inf = (b_exp == EXP_MAX) && (b_frac == '0);
  assign effective_sub = a_sign ^ b_sign;

  // Order the operands by magnitude
  assign swap = i_b[WIDTH-2:0] > i_a[WIDTH-2:0];
  assign big_exp = swap ? b_exp : a_exp;
  assign small_exp = swap ? a_exp : b_exp;
  assign big_sig = swap ? {b_exp != '0, b_frac} : {a_exp != '0, a_frac};
  assign small_sig = swap ? {a_exp != '0, a_frac} : {b_exp != '0, b_frac};

  // Align the smaller operand with guard, round and sticky bits
  assign distance = ((big_exp == '0) ? EXP_WIDTH'(1) : big_exp)
                  - ((small_exp == '0) ? EXP_WIDTH'(1) : small_exp);
  assign shift = (32'(distance) > EXT_WIDTH) ? SHIFT_WIDTH'(EXT_WIDTH) : SHIFT_WIDTH'(distance);
  assign small_ext = {small_sig, 3'b000};
  assign small_aligned = small_ext >> shift;
  assign sticky = (small_ext & ~({EXT_WIDTH{1'b1}} << shift)) != '0;

  // Add or subtract the magnitudes
  assign o_sum = effective_sub
      ? {1'b0, big_sig, 3'b000} - {1'b0, small_aligned[EXT_WIDTH-1:1], small_aligned[0] | sticky}
      : {1'b0, big_sig, 3'b000} + {1'b0, small_aligned[EXT_WIDTH-1:1], small_aligned[0] | sticky};
  assign o_exp = (big_exp == '0) ? EXP_WIDTH'(1) : big_exp;
  assign o_sign = swap ? b_sign : a_sign;
  assign o_zero_sign = a_sign & b_sign;

  // Resolve NaN and infinity operands
  always_comb begin
    o_special = 1'b1;
    o_special_result = QUIET_NAN;
    if (a_nan || b_nan || (a_inf && b_inf && effective_sub)) begin
      o_special_result = QUIET_NAN;
    end else if (a_inf) begin
      o_special_result = {a_sign, EXP_MAX, {FRAC_WIDTH{1'b0}}};
    end else if (b_inf) begin
      o_special_result = {b_sign, EXP_MAX, {FRAC_WIDTH{1'b0}}};
    end else begin
      o_special = 1'b0;
    end
  end

endmodule
