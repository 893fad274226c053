// FP32 add and subtract, two stages

module bkn_f32_add (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    input  logic        i_sub,
    output logic        o_valid,
    output logic [31:0] o_result
);

  logic [27:0] sum;
  logic [ 7:0] exponent;
  logic        sign;
  logic        zero_sign;
  logic        special;
  logic [31:0] special_result;
  logic [31:0] result;

  logic        valid_r;
  logic [27:0] sum_r;
  logic [ 7:0] exponent_r;
  logic        sign_r;
  logic        zero_sign_r;
  logic        special_r;
  logic [31:0] special_result_r;

  // Stage 1: align and add
  bkn_fp_add_align #(
      .EXP_WIDTH (8),
      .FRAC_WIDTH(23)
  ) u_align (
      .i_a             (i_a),
      .i_b             (i_b),
      .i_sub           (i_sub),
      .o_sum           (sum),
      .o_exp           (exponent),
      .o_sign          (sign),
      .o_zero_sign     (zero_sign),
      .o_special       (special),
      .o_special_result(special_result)
  );

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      sum_r            <= sum;
      exponent_r       <= exponent;
      sign_r           <= sign;
      zero_sign_r      <= zero_sign;
      special_r        <= special;
      special_result_r <= special_result;
    end
  end

  // Stage 2: normalize and round
  bkn_fp_add_round #(
      .EXP_WIDTH (8),
      .FRAC_WIDTH(23)
  ) u_round (
      .i_sum           (sum_r),
      .i_exp           (exponent_r),
      .i_sign          (sign_r),
      .i_zero_sign     (zero_sign_r),
      .i_special       (special_r),
      .i_special_result(special_result_r),
      .o_result        (result)
  );

  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      o_result <= result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      valid_r <= i_valid;
      o_valid <= valid_r;
    end
  end

endmodule
