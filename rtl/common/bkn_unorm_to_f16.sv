// UNORM to FP16 conversion

module bkn_unorm_to_f16 #(
    parameter int BITS = 8
) (
    input  logic [BITS-1:0] i_value,
    output logic [    15:0] o_result
);

  localparam int COUNT_WIDTH = $clog2(BITS + 1);
  localparam int REPEATS = (BITS + 11 + BITS - 1) / BITS;
  localparam int PATTERN_WIDTH = REPEATS * BITS;

  if (BITS < 2 || BITS > 14) begin : g_bits_check
    $error("bkn_unorm_to_f16: BITS must be 2 to 14");
  end

  logic [  COUNT_WIDTH-1:0] leading;
  logic [PATTERN_WIDTH-1:0] pattern;
  logic [PATTERN_WIDTH-1:0] normal;
  logic [              4:0] exponent;
  logic [             14:0] magnitude;

  bkn_lzc #(
      .WIDTH(BITS)
  ) u_lzc (
      .i_value(i_value),
      .o_count(leading)
  );

  // Expand u/(2^n-1) as the repeated pattern of u and normalize it
  assign pattern = {REPEATS{i_value}};
  assign normal = pattern << leading;

  // Round up on the round bit alone, because the quotient never ends in a tie
  assign exponent = 5'(14 - 32'(leading));
  assign magnitude = {exponent, normal[PATTERN_WIDTH-2-:10]} + 15'(normal[PATTERN_WIDTH-12]);

  assign o_result = (i_value == '0) ? 16'h0000 : {1'b0, magnitude};

endmodule
