// FP16 less-than compare

module bkn_f16_lt (
    input  logic [15:0] i_a,
    input  logic [15:0] i_b,
    output logic        o_less
);

  logic a_nan;
  logic b_nan;
  logic both_zero;
  logic magnitude_less;
  logic magnitude_greater;

  assign a_nan = (i_a[14:10] == 5'h1f) && (i_a[9:0] != '0);
  assign b_nan = (i_b[14:10] == 5'h1f) && (i_b[9:0] != '0);
  assign both_zero = (i_a[14:0] == '0) && (i_b[14:0] == '0);
  assign magnitude_less = i_a[14:0] < i_b[14:0];
  assign magnitude_greater = i_a[14:0] > i_b[14:0];

  // Compare sign and magnitude, with NaN unordered and the zeros equal
  always_comb begin
    if (a_nan || b_nan || both_zero) begin
      o_less = 1'b0;
    end else if (i_a[15] != i_b[15]) begin
      o_less = i_a[15];
    end else if (i_a[15]) begin
      o_less = magnitude_greater;
    end else begin
      o_less = magnitude_less;
    end
  end

endmodule
