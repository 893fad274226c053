// Blend of one colour sample

module bkn_blend_pixel
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
(
    input  logic                   i_clk,
    input  color_format_e          i_decode_format,
    input  logic            [63:0] i_destination,
    input  logic            [63:0] i_source,
    input  blend_factor_e          i_src_color,
    input  blend_factor_e          i_dst_color,
    input  blend_factor_e          i_src_alpha,
    input  blend_factor_e          i_dst_alpha,
    input  fp16_t           [ 3:0] i_constant,
    input  fp16_t           [ 3:0] i_constant_inverse,
    input  logic                   i_enable,
    input  blend_equation_e        i_color_equation,
    input  blend_equation_e        i_alpha_equation,
    input  color_format_e          i_encode_format,
    input  logic            [ 3:0] i_write_mask,
    output logic            [63:0] o_result
);

  function automatic fp16_t clamp_unit(fp16_t value);
    if ((value[14:10] == 5'h1F) && (value[9:0] != '0)) return F16_ZERO;
    if (value[15]) return F16_ZERO;
    if (value[14:0] > F16_ONE[14:0]) return F16_ONE;
    return value;
  endfunction

  function automatic logic is_nan16(logic [14:0] magnitude);
    return (magnitude[14:10] == 5'h1F) && (magnitude[9:0] != '0);
  endfunction

  // Decode stage: destination to FP16, source clamped for UNORM targets
  fp16_t [3:0] unorm8;
  fp16_t [2:0] unorm10;
  fp16_t       unorm2;
  fp16_t [3:0] destination;
  fp16_t [3:0] source;

  for (genvar channel = 0; channel < 4; channel++) begin : g_unorm8
    bkn_unorm_to_f16 #(
        .BITS(8)
    ) u_unorm8 (
        .i_value (i_destination[8*channel+:8]),
        .o_result(unorm8[channel])
    );
  end

  for (genvar channel = 0; channel < 3; channel++) begin : g_unorm10
    bkn_unorm_to_f16 #(
        .BITS(10)
    ) u_unorm10 (
        .i_value (i_destination[10*channel+:10]),
        .o_result(unorm10[channel])
    );
  end

  bkn_unorm_to_f16 #(
      .BITS(2)
  ) u_unorm2 (
      .i_value (i_destination[31:30]),
      .o_result(unorm2)
  );

  // Decode the stored value and the source
  always_comb begin
    for (int channel = 0; channel < 4; channel++) begin
      case (i_decode_format)
        FORMAT_RGBA8: begin
          destination[channel] = unorm8[channel];
          source[channel] = clamp_unit(i_source[16*channel+:16]);
        end
        FORMAT_RGB10A2: begin
          destination[channel] = (channel == 3) ? unorm2 : unorm10[channel%3];
          source[channel] = clamp_unit(i_source[16*channel+:16]);
        end
        default: begin
          destination[channel] = i_destination[16*channel+:16];
          source[channel] = i_source[16*channel+:16];
        end
      endcase
    end
  end

  // Factor stage
  fp16_t [ 3:0] factor_source_r;
  fp16_t [ 3:0] factor_destination_r;
  logic  [63:0] factor_raw_r;

  always_ff @(posedge i_clk) begin
    factor_source_r <= source;
    factor_destination_r <= destination;
    factor_raw_r <= i_destination;
  end

  fp16_t [3:0] source_inverse;
  fp16_t [3:0] destination_inverse;
  fp16_t       saturate;
  fp16_t [3:0] source_factor;
  fp16_t [3:0] destination_factor;

  for (genvar channel = 0; channel < 4; channel++) begin : g_inverse
    bkn_f16_add u_source_inverse (
        .i_a     (F16_ONE),
        .i_b     (factor_source_r[channel]),
        .i_sub   (1'b1),
        .o_result(source_inverse[channel])
    );

    bkn_f16_add u_destination_inverse (
        .i_a     (F16_ONE),
        .i_b     (factor_destination_r[channel]),
        .i_sub   (1'b1),
        .o_result(destination_inverse[channel])
    );
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the minimum is needed for the saturate factor
  bkn_f16_minmax u_saturate (
      .i_a  (factor_source_r[3]),
      .i_b  (destination_inverse[3]),
      .o_min(saturate),
      .o_max()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  function automatic fp16_t select_factor(
      blend_factor_e factor, int channel, fp16_t [3:0] value_source,
      fp16_t [3:0] value_source_inverse, fp16_t [3:0] value_destination,
      fp16_t [3:0] value_destination_inverse, fp16_t [3:0] value_constant, fp16_t [3:0] value_constant_inverse,
      fp16_t value_saturate);
    case (factor)
      FACTOR_ONE: return F16_ONE;
      FACTOR_SRC_COLOR: return value_source[channel];
      FACTOR_ONE_MINUS_SRC_COLOR: return value_source_inverse[channel];
      FACTOR_DST_COLOR: return value_destination[channel];
      FACTOR_ONE_MINUS_DST_COLOR: return value_destination_inverse[channel];
      FACTOR_SRC_ALPHA: return value_source[3];
      FACTOR_ONE_MINUS_SRC_ALPHA: return value_source_inverse[3];
      FACTOR_DST_ALPHA: return value_destination[3];
      FACTOR_ONE_MINUS_DST_ALPHA: return value_destination_inverse[3];
      FACTOR_CONSTANT_COLOR: return value_constant[channel];
      FACTOR_ONE_MINUS_CONSTANT_COLOR: return value_constant_inverse[channel];
      FACTOR_CONSTANT_ALPHA: return value_constant[3];
      FACTOR_ONE_MINUS_CONSTANT_ALPHA: return value_constant_inverse[3];
      FACTOR_SRC_ALPHA_SATURATE: return (channel == 3) ? F16_ONE : value_saturate;
      default: return F16_ZERO;
    endcase
  endfunction

  always_comb begin
    for (int channel = 0; channel < 4; channel++) begin
      source_factor[channel] = select_factor(
        (channel == 3) ? i_src_alpha : i_src_color,
        channel,
        factor_source_r,
        source_inverse,
        factor_destination_r,
        destination_inverse,
        i_constant,
        i_constant_inverse,
        saturate
      );
      destination_factor[channel] = select_factor(
        (channel == 3) ? i_dst_alpha : i_dst_color,
        channel,
        factor_source_r,
        source_inverse,
        factor_destination_r,
        destination_inverse,
        i_constant,
        i_constant_inverse,
        saturate
      );
    end
  end

  // Multiply stage
  fp16_t [ 3:0] multiply_source_r;
  fp16_t [ 3:0] multiply_destination_r;
  fp16_t [ 3:0] multiply_source_factor_r;
  fp16_t [ 3:0] multiply_destination_factor_r;
  logic  [63:0] multiply_raw_r;

  always_ff @(posedge i_clk) begin
    multiply_source_r <= factor_source_r;
    multiply_destination_r <= factor_destination_r;
    multiply_source_factor_r <= source_factor;
    multiply_destination_factor_r <= destination_factor;
    multiply_raw_r <= factor_raw_r;
  end

  fp16_t [3:0] source_term;
  fp16_t [3:0] destination_term;

  for (genvar channel = 0; channel < 4; channel++) begin : g_multiply
    bkn_f16_mul u_source_term (
        .i_a     (multiply_source_r[channel]),
        .i_b     (multiply_source_factor_r[channel]),
        .o_result(source_term[channel])
    );

    bkn_f16_mul u_destination_term (
        .i_a     (multiply_destination_r[channel]),
        .i_b     (multiply_destination_factor_r[channel]),
        .o_result(destination_term[channel])
    );
  end

  // Combine stage
  fp16_t [ 3:0] combine_source_r;
  fp16_t [ 3:0] combine_destination_r;
  fp16_t [ 3:0] combine_source_term_r;
  fp16_t [ 3:0] combine_destination_term_r;
  logic  [63:0] combine_raw_r;

  always_ff @(posedge i_clk) begin
    combine_source_r <= multiply_source_r;
    combine_destination_r <= multiply_destination_r;
    combine_source_term_r <= source_term;
    combine_destination_term_r <= destination_term;
    combine_raw_r <= multiply_raw_r;
  end

  fp16_t [3:0] sum;
  fp16_t [3:0] minimum;
  fp16_t [3:0] maximum;
  fp16_t [3:0] blended;

  for (genvar channel = 0; channel < 4; channel++) begin : g_combine
    blend_equation_e equation;
    logic            reverse;

    assign equation = (channel == 3) ? i_alpha_equation : i_color_equation;
    assign reverse  = (equation == EQUATION_REVERSE_SUBTRACT);

    bkn_f16_add u_sum (
        .i_a     (reverse ? combine_destination_term_r[channel] : combine_source_term_r[channel]),
        .i_b     (reverse ? combine_source_term_r[channel] : combine_destination_term_r[channel]),
        .i_sub   (equation == EQUATION_SUBTRACT || reverse),
        .o_result(sum[channel])
    );

    bkn_f16_minmax u_minmax (
        .i_a  (combine_source_r[channel]),
        .i_b  (combine_destination_r[channel]),
        .o_min(minimum[channel]),
        .o_max(maximum[channel])
    );

    always_comb begin
      if (!i_enable) begin
        blended[channel] = combine_source_r[channel];
      end else begin
        case (equation)
          EQUATION_MIN: blended[channel] = minimum[channel];
          EQUATION_MAX: blended[channel] = maximum[channel];
          default: blended[channel] = sum[channel];
        endcase
      end
    end
  end

  // Encode stage
  fp16_t [ 3:0] encode_value_r;
  logic  [63:0] encode_raw_r;

  always_ff @(posedge i_clk) begin
    encode_value_r <= blended;
    encode_raw_r   <= combine_raw_r;
  end

  logic [3:0][7:0] packed8;
  logic [2:0][9:0] packed10;
  logic [1:0]      packed2;

  for (genvar channel = 0; channel < 4; channel++) begin : g_pack8
    bkn_f16_to_unorm #(
        .BITS(8)
    ) u_pack8 (
        .i_value (encode_value_r[channel]),
        .o_result(packed8[channel])
    );
  end

  for (genvar channel = 0; channel < 3; channel++) begin : g_pack10
    bkn_f16_to_unorm #(
        .BITS(10)
    ) u_pack10 (
        .i_value (encode_value_r[channel]),
        .o_result(packed10[channel])
    );
  end

  bkn_f16_to_unorm #(
      .BITS(2)
  ) u_pack2 (
      .i_value (encode_value_r[3]),
      .o_result(packed2)
  );

  // Keep the stored bits of every channel that the write mask excludes
  always_comb begin
    o_result = encode_raw_r;
    case (i_encode_format)
      FORMAT_RGBA8: begin
        for (int channel = 0; channel < 4; channel++) begin
          if (i_write_mask[channel]) o_result[8*channel+:8] = packed8[channel];
        end
      end
      FORMAT_RGB10A2: begin
        for (int channel = 0; channel < 3; channel++) begin
          if (i_write_mask[channel]) o_result[10*channel+:10] = packed10[channel];
        end
        if (i_write_mask[3]) o_result[31:30] = packed2;
      end
      default: begin
        for (int channel = 0; channel < 4; channel++) begin
          if (i_write_mask[channel]) begin
            o_result[16*channel+:16] = is_nan16(encode_value_r[channel][14:0]) ? F16_NAN :
                encode_value_r[channel];
          end
        end
      end
    endcase
  end

endmodule
