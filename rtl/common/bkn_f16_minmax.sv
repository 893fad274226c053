// FP16 minimum and maximum

module bkn_f16_minmax (
    input  logic [15:0] i_a,
    input  logic [15:0] i_b,
    output logic [15:0] o_min,
    output logic [15:0] o_max
);

  logic a_less;
  logic b_less;

  bkn_f16_lt u_a_less (
      .i_a   (i_a),
      .i_b   (i_b),
      .o_less(a_less)
  );

  bkn_f16_lt u_b_less (
      .i_a   (i_b),
      .i_b   (i_a),
      .o_less(b_less)
  );

  // Keep a unless b is strictly on the wanted side, so NaN in b yields a
  assign o_min = b_less ? i_b : i_a;
  assign o_max = a_less ? i_b : i_a;

endmodule
