// FP32 multiply, two stages

module bkn_f32_mul (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  logic [31:0] i_a,
    input  logic [31:0] i_b,
    output logic        o_valid,
    output logic [31:0] o_result
);

  logic        valid_r;
  logic [31:0] result;

  // Stage 1 multiplies the significands, stage 2 normalizes and rounds
  bkn_fp_mul_split #(
      .EXP_WIDTH (8),
      .FRAC_WIDTH(23)
  ) u_mul (
      .i_clk   (i_clk),
      .i_enable(i_valid),
      .i_a     (i_a),
      .i_b     (i_b),
      .o_result(result)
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
