// FP32 to FP16 conversion

module bkn_f32_to_f16 (
    input  logic [31:0] i_value,
    output logic [15:0] o_result
);

  logic               sign;
  logic        [ 7:0] exp32;
  logic        [22:0] frac32;
  logic signed [ 9:0] exp16;
  logic        [ 4:0] shift;
  logic        [23:0] significand;
  logic        [22:0] aligned;
  logic               sticky_out;
  logic        [ 4:0] field_exp;
  logic               round_bit;
  logic               sticky;
  logic               round_up;
  logic        [14:0] magnitude;

  assign {sign, exp32, frac32} = i_value;
  assign significand = {1'b1, frac32};
  assign exp16 = $signed({2'b00, exp32}) - 10'sd112;

  // Shift tiny values down to the FP16 subnormal scale
  always_comb begin
    if (exp16 >= 1) begin
      shift = '0;
    end else if (exp16 < -10'sd24) begin
      shift = 5'd25;
    end else begin
      shift = 5'(10'sd1 - exp16);
    end
  end
  assign aligned = 23'(significand >> shift);
  assign sticky_out = (significand & ~(24'hff_ffff << shift)) != '0;

  // Round to nearest even, letting the carry reach the exponent
  assign field_exp = (exp16 >= 1) ? exp16[4:0] : '0;
  assign round_bit = aligned[12];
  assign sticky = (aligned[11:0] != '0) | sticky_out;
  assign round_up = round_bit & (sticky | aligned[13]);
  assign magnitude = {field_exp, aligned[22:13]} + 15'(round_up);

  always_comb begin
    if (exp32 == 8'hff) begin
      o_result = (frac32 != '0) ? 16'h7e00 : {sign, 15'h7c00};
    end else if (exp32 == 8'h00) begin
      o_result = {sign, 15'h0000};
    end else if (exp16 >= 10'sd31) begin
      o_result = {sign, 15'h7c00};
    end else begin
      o_result = {sign, magnitude};
    end
  end

endmodule
