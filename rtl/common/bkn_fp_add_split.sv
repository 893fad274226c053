// Floating-point add over a clock edge

module bkn_fp_add_split #(
    parameter  int EXP_WIDTH   = 8,
    parameter  int FRAC_WIDTH  = 23,
    parameter  bit COUNT_AHEAD = 1'b0,
    localparam int WIDTH       = 1 + EXP_WIDTH + FRAC_WIDTH,
    localparam int SUM_WIDTH   = FRAC_WIDTH + 5,
    localparam int COUNT_WIDTH = $clog2(SUM_WIDTH)
) (
    input  logic             i_clk,
    input  logic             i_enable,
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_sub,
    output logic [WIDTH-1:0] o_result
);

  logic [SUM_WIDTH-1:0] sum;
  logic [EXP_WIDTH-1:0] exponent;
  logic                 sign;
  logic                 zero_sign;
  logic                 special;
  logic [    WIDTH-1:0] special_result;

  logic [SUM_WIDTH-1:0] sum_r;
  logic [EXP_WIDTH-1:0] exponent_r;
  logic                 sign_r;
  logic                 zero_sign_r;
  logic                 special_r;
  logic [    WIDTH-1:0] special_result_r;

  // Align and add in the clock of the operands
  bkn_fp_add_align #(
      .EXP_WIDTH (EXP_WIDTH),
      .FRAC_WIDTH(FRAC_WIDTH)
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
    if (i_enable) begin
      sum_r            <= sum;
      exponent_r       <= exponent;
      sign_r           <= sign;
      zero_sign_r      <= zero_sign;
      special_r        <= special;
      special_result_r <= special_result;
    end
  end

  // Count the leading zeros of the sum in either clock. Counted ahead, they leave the second clock
  // with only the shift and the rounding.
  logic [COUNT_WIDTH-1:0] leading;

  if (COUNT_AHEAD) begin : g_ahead
    logic [COUNT_WIDTH-1:0] count;
    logic [COUNT_WIDTH-1:0] count_r;

    bkn_lzc #(
        .WIDTH(SUM_WIDTH - 1)
    ) u_lzc (
        .i_value(sum[SUM_WIDTH-2:0]),
        .o_count(count)
    );

    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        count_r <= count;
      end
    end

    assign leading = count_r;
  end else begin : g_behind
    bkn_lzc #(
        .WIDTH(SUM_WIDTH - 1)
    ) u_lzc (
        .i_value(sum_r[SUM_WIDTH-2:0]),
        .o_count(leading)
    );
  end

  // Normalize and round in the next clock
  bkn_fp_add_round #(
      .EXP_WIDTH (EXP_WIDTH),
      .FRAC_WIDTH(FRAC_WIDTH)
  ) u_round (
      .i_sum           (sum_r),
      .i_leading       (leading),
      .i_exp           (exponent_r),
      .i_sign          (sign_r),
      .i_zero_sign     (zero_sign_r),
      .i_special       (special_r),
      .i_special_result(special_result_r),
      .o_result        (o_result)
  );

endmodule
