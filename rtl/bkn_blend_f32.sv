// R32F blend of one sample

module bkn_blend_f32
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
(
    input  logic                   i_clk,
    input  fp32_t                  i_destination,
    input  logic            [63:0] i_source,
    input  blend_factor_e          i_src_color,
    input  blend_factor_e          i_dst_color,
    input  fp32_t           [ 1:0] i_constant,
    input  fp32_t           [ 1:0] i_constant_inverse,
    input  logic                   i_enable,
    input  blend_equation_e        i_equation,
    output fp32_t                  o_result
);

  // Alpha is needed only for the factors, and the destination alpha of R32F is 1.0
  localparam int unsigned RED = 0;
  localparam int unsigned ALPHA = 1;
  localparam int unsigned INVERSES = 3;
  localparam int unsigned INVERSE_DESTINATION = 2;

  // Decode and factor stages: 1 - x of both source channels and of the destination
  fp32_t [INVERSES-1:0] inverse_operand;
  fp32_t [INVERSES-1:0] inverse;

  assign inverse_operand[RED] = i_source[31:0];
  assign inverse_operand[ALPHA] = i_source[63:32];
  assign inverse_operand[INVERSE_DESTINATION] = i_destination;

  for (genvar index = 0; index < INVERSES; index++) begin : g_inverse
    bkn_fp_add_split #(
        .EXP_WIDTH (8),
        .FRAC_WIDTH(23)
    ) u_inverse (
        .i_clk   (i_clk),
        .i_enable(1'b1),
        .i_a     (F32_ONE),
        .i_b     (inverse_operand[index]),
        .i_sub   (1'b1),
        .o_result(inverse[index])
    );
  end

  fp32_t [1:0] factor_source_r;
  fp32_t       factor_destination_r;

  always_ff @(posedge i_clk) begin
    factor_source_r <= {i_source[63:32], i_source[31:0]};
    factor_destination_r <= i_destination;
  end

  // The saturate factor is min(As, 1 - 1.0), so +0 unless As is below +0 or NaN
  logic  saturate_zero;
  fp32_t saturate;

  bkn_fp_lt #(
      .EXP_WIDTH (8),
      .FRAC_WIDTH(23)
  ) u_saturate (
      .i_a   ('0),
      .i_b   (factor_source_r[ALPHA]),
      .o_less(saturate_zero)
  );

  assign saturate = saturate_zero ? '0 : factor_source_r[ALPHA];

  function automatic fp32_t select_factor(blend_factor_e factor, fp32_t [1:0] value_source,
                                          fp32_t value_destination,
                                          fp32_t [INVERSES-1:0] value_inverse,
                                          fp32_t [1:0] value_constant,
                                          fp32_t [1:0] value_constant_inverse,
                                          fp32_t value_saturate);
    case (factor)
      FACTOR_ONE, FACTOR_DST_ALPHA: return F32_ONE;
      FACTOR_SRC_COLOR: return value_source[RED];
      FACTOR_ONE_MINUS_SRC_COLOR: return value_inverse[RED];
      FACTOR_DST_COLOR: return value_destination;
      FACTOR_ONE_MINUS_DST_COLOR: return value_inverse[INVERSE_DESTINATION];
      FACTOR_SRC_ALPHA: return value_source[ALPHA];
      FACTOR_ONE_MINUS_SRC_ALPHA: return value_inverse[ALPHA];
      FACTOR_CONSTANT_COLOR: return value_constant[RED];
      FACTOR_ONE_MINUS_CONSTANT_COLOR: return value_constant_inverse[RED];
      FACTOR_CONSTANT_ALPHA: return value_constant[ALPHA];
      FACTOR_ONE_MINUS_CONSTANT_ALPHA: return value_constant_inverse[ALPHA];
      FACTOR_SRC_ALPHA_SATURATE: return value_saturate;
      default: return '0;
    endcase
  endfunction

  fp32_t multiply_source_r;
  fp32_t multiply_destination_r;
  fp32_t multiply_source_factor_r;
  fp32_t multiply_destination_factor_r;

  always_ff @(posedge i_clk) begin
    multiply_source_r <= factor_source_r[RED];
    multiply_destination_r <= factor_destination_r;
    multiply_source_factor_r <= select_factor(
        i_src_color,
        factor_source_r,
        factor_destination_r,
        inverse,
        i_constant,
        i_constant_inverse,
        saturate
    );
    multiply_destination_factor_r <= select_factor(
        i_dst_color,
        factor_source_r,
        factor_destination_r,
        inverse,
        i_constant,
        i_constant_inverse,
        saturate
    );
  end

  // Multiply and combine stages: both terms
  fp32_t source_term;
  fp32_t destination_term;

  bkn_fp_mul_split #(
      .EXP_WIDTH (8),
      .FRAC_WIDTH(23)
  ) u_source_term (
      .i_clk   (i_clk),
      .i_enable(1'b1),
      .i_a     (multiply_source_r),
      .i_b     (multiply_source_factor_r),
      .o_result(source_term)
  );

  bkn_fp_mul_split #(
      .EXP_WIDTH (8),
      .FRAC_WIDTH(23)
  ) u_destination_term (
      .i_clk   (i_clk),
      .i_enable(1'b1),
      .i_a     (multiply_destination_r),
      .i_b     (multiply_destination_factor_r),
      .o_result(destination_term)
  );

  fp32_t combine_source_r;
  fp32_t combine_destination_r;

  always_ff @(posedge i_clk) begin
    combine_source_r <= multiply_source_r;
    combine_destination_r <= multiply_destination_r;
  end

  // Combine and encode stages: the sum of the terms
  logic  reverse;
  fp32_t sum;

  assign reverse = (i_equation == EQUATION_REVERSE_SUBTRACT);

  // Count the sum's leading zeros ahead of the register, because the rounding that follows it
  // drives the tile buffer's write data
  bkn_fp_add_split #(
      .EXP_WIDTH  (8),
      .FRAC_WIDTH (23),
      .COUNT_AHEAD(1'b1)
  ) u_sum (
      .i_clk   (i_clk),
      .i_enable(1'b1),
      .i_a     (reverse ? destination_term : source_term),
      .i_b     (reverse ? source_term : destination_term),
      .i_sub   ((i_equation == EQUATION_SUBTRACT) || reverse),
      .o_result(sum)
  );

  // Compare for min and max beside the sum
  logic destination_less;
  logic source_less;

  bkn_fp_lt #(
      .EXP_WIDTH (8),
      .FRAC_WIDTH(23)
  ) u_destination_less (
      .i_a   (combine_destination_r),
      .i_b   (combine_source_r),
      .o_less(destination_less)
  );

  bkn_fp_lt #(
      .EXP_WIDTH (8),
      .FRAC_WIDTH(23)
  ) u_source_less (
      .i_a   (combine_source_r),
      .i_b   (combine_destination_r),
      .o_less(source_less)
  );

  // Make every NaN canonical before the register. The sum gives only the canonical NaN.
  fp32_t picked;
  fp32_t picked_r;
  logic  pick_r;

  always_comb begin
    if (i_enable && (i_equation == EQUATION_MIN) && destination_less) begin
      picked = combine_destination_r;
    end else if (i_enable && (i_equation == EQUATION_MAX) && source_less) begin
      picked = combine_destination_r;
    end else begin
      picked = combine_source_r;
    end
    if ((picked[30:23] == 8'hFF) && (picked[22:0] != '0)) picked = F32_NAN;
  end

  always_ff @(posedge i_clk) begin
    pick_r <= !i_enable || (i_equation == EQUATION_MIN) || (i_equation == EQUATION_MAX);
    picked_r <= picked;
  end

  assign o_result = pick_r ? picked_r : sum;

endmodule
