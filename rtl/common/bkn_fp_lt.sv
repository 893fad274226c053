// Floating-point less-than compare

module bkn_fp_lt #(
    parameter  int EXP_WIDTH  = 5,
    parameter  int FRAC_WIDTH = 10,
    localparam int WIDTH      = 1 + EXP_WIDTH + FRAC_WIDTH
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    output logic             o_less
);

  localparam int MAGNITUDE_WIDTH = WIDTH - 1;

  logic a_nan;
  logic b_nan;
  logic both_zero;
  logic magnitude_less;
  logic magnitude_greater;

  assign a_nan = (i_a[WIDTH-2-:EXP_WIDTH] == '1) && (i_a[FRAC_WIDTH-1:0] != '0);
  assign b_nan = (i_b[WIDTH-2-:EXP_WIDTH] == '1) && (i_b[FRAC_WIDTH-1:0] != '0);
  assign both_zero = (i_a[MAGNITUDE_WIDTH-1:0] == '0) && (i_b[MAGNITUDE_WIDTH-1:0] == '0);
  assign magnitude_less = i_a[MAGNITUDE_WIDTH-1:0] < i_b[MAGNITUDE_WIDTH-1:0];
  assign magnitude_greater = i_a[MAGNITUDE_WIDTH-1:0] > i_b[MAGNITUDE_WIDTH-1:0];

  // Compare sign and magnitude, with NaN unordered and the zeros equal
  always_comb begin
    if (a_nan || b_nan || both_zero) begin
      o_less = 1'b0;
    end else if (i_a[WIDTH-1] != i_b[WIDTH-1]) begin
      o_less = i_a[WIDTH-1];
    end else if (i_a[WIDTH-1]) begin
      o_less = magnitude_greater;
    end else begin
      o_less = magnitude_less;
    end
  end

endmodule
