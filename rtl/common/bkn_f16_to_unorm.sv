// FP16 to UNORM conversion

module bkn_f16_to_unorm #(
    parameter int BITS = 8
) (
    input  logic [    15:0] i_value,
    output logic [BITS-1:0] o_result
);

  localparam int FRACTION = BITS + 11;
  localparam int FIXED_WIDTH = BITS + 12;
  localparam int PRODUCT_WIDTH = FIXED_WIDTH + BITS;
  localparam int SHIFT_WIDTH = $clog2(BITS + 1);

  if (BITS < 2 || BITS > 13) begin : g_bits_check
    $error("bkn_f16_to_unorm: BITS must be 2 to 13");
  end

  logic                     sign;
  logic [              4:0] exponent;
  logic [              9:0] fraction;
  logic                     below_half;
  logic [  SHIFT_WIDTH-1:0] shift;
  logic [  FIXED_WIDTH-1:0] fixed;
  logic [PRODUCT_WIDTH-1:0] product;
  logic                     round_up;

  assign {sign, exponent, fraction} = i_value;

  // Values below 2^-(n+1) scale to less than one half
  assign below_half = 32'(exponent) < 14 - BITS;
  assign shift = below_half ? '0 : SHIFT_WIDTH'(32'(exponent) - (14 - BITS));

  // Scale exactly by 2^n - 1 in fixed point
  assign fixed = FIXED_WIDTH'({1'b1, fraction}) << shift;
  assign product = (PRODUCT_WIDTH'(fixed) << BITS) - PRODUCT_WIDTH'(fixed);

  // Round to the nearest integer, ties to even
  assign round_up = product[FRACTION-1] & ((product[FRACTION-2:0] != '0) | product[FRACTION]);

  // Map NaN, negatives and small values to zero and clamp at one
  always_comb begin
    if (sign || below_half || ((exponent == 5'h1f) && (fraction != '0))) begin
      o_result = '0;
    end else if (exponent >= 5'd15) begin
      o_result = '1;
    end else begin
      o_result = product[FRACTION+:BITS] + BITS'(round_up);
    end
  end

endmodule
