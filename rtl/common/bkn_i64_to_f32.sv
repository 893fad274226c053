// Integer to FP32 conversion

module bkn_i64_to_f32 (
    input  logic [50:0] i_value,
    output logic [31:0] o_result
);

  logic [ 5:0] leading;
  logic [49:0] normal;
  logic        round_up;
  logic [30:0] magnitude;

  bkn_lzc #(
      .WIDTH(51)
  ) u_lzc (
      .i_value(i_value),
      .o_count(leading)
  );

  // Normalize, dropping the leading one, and round to nearest even
  assign normal = 50'(i_value << leading);
  assign round_up = normal[26] & ((normal[25:0] != '0) | normal[27]);
  assign magnitude = {8'(8'd177 - 8'(leading)), normal[49:27]} + 31'(round_up);

  assign o_result = (i_value == '0) ? 32'h0000_0000 : {1'b0, magnitude};

endmodule
