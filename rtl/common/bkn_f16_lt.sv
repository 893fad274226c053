// FP16 less-than compare

module bkn_f16_lt (
    input  logic [15:0] i_a,
    input  logic [15:0] i_b,
    output logic        o_less
);

  bkn_fp_lt #(
      .EXP_WIDTH (5),
      .FRAC_WIDTH(10)
  ) u_lt (
      .i_a   (i_a),
      .i_b   (i_b),
      .o_less(o_less)
  );

endmodule
