// Floating-point sample average of one tile buffer word

module bkn_resolve_store_average
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
  import bkn_resolve_store_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_valid,
    input  logic      i_resolve,
    input  logic      i_wide,
    input  logic      i_four,
    input  ram_word_t i_word,
    output ram_word_t o_word
);

  localparam int unsigned F32_PAIRS = 4;
  localparam int unsigned F16_PAIRS = 2;
  localparam int unsigned CHANNELS = 4;
  localparam logic [31:0] F32_HALF = 32'h3F00_0000;
  localparam logic [31:0] F32_QUARTER = 32'h3E80_0000;
  localparam logic [15:0] F16_HALF = 16'h3800;
  localparam logic [15:0] F16_QUARTER = 16'h3400;

  // Delay the word and its mode to the end of the FP32 pipeline
  ram_word_t [RESOLVE_LATENCY-1:0] word_r;
  logic      [RESOLVE_LATENCY-1:0] resolve_r;
  logic      [RESOLVE_LATENCY-1:0] wide_r;
  logic      [RESOLVE_LATENCY-1:0] four_r;

  always_ff @(posedge i_clk) begin
    word_r    <= {word_r[RESOLVE_LATENCY-2:0], i_word};
    resolve_r <= {resolve_r[RESOLVE_LATENCY-2:0], i_resolve && i_valid};
    wide_r    <= {wide_r[RESOLVE_LATENCY-2:0], i_wide};
    four_r    <= {four_r[RESOLVE_LATENCY-2:0], i_four};
  end

  // Add R32F sample pairs, then pairs of pairs at 4x
  logic [F32_PAIRS-1:0][31:0] pair_sum;
  logic [F32_PAIRS-1:0][31:0] pair_late_r;
  logic [F32_PAIRS-1:0][31:0] pair_late_2r;
  logic [          1:0][31:0] quad_sum;

  for (genvar pair = 0; pair < F32_PAIRS; pair++) begin : g_f32_pair
    bkn_f32_add u_add (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (i_valid && i_resolve),
        .i_a     (i_word[64*pair+:32]),
        .i_b     (i_word[64*pair+32+:32]),
        .i_sub   (1'b0),
        /* verilator lint_off PINCONNECTEMPTY */
        // The word delay line carries the valid flag
        .o_valid (),
        /* verilator lint_on PINCONNECTEMPTY */
        .o_result(pair_sum[pair])
    );
  end

  for (genvar quad = 0; quad < 2; quad++) begin : g_f32_quad
    bkn_f32_add u_add (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (resolve_r[1]),
        .i_a     (pair_sum[2*quad]),
        .i_b     (pair_sum[2*quad+1]),
        .i_sub   (1'b0),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_valid (),
        /* verilator lint_on PINCONNECTEMPTY */
        .o_result(quad_sum[quad])
    );
  end

  always_ff @(posedge i_clk) begin
    pair_late_r  <= pair_sum;
    pair_late_2r <= pair_late_r;
  end

  // Scale by one half or one quarter. The multiplier's second operand is a constant power of two,
  // which synthesis can reduce to an exponent adjust
  logic [F32_PAIRS-1:0][31:0] f32_scaled;
  logic                       four_at_scale;

  assign four_at_scale = four_r[3];

  for (genvar pair = 0; pair < F32_PAIRS; pair++) begin : g_f32_scale
    logic [31:0] operand;

    if (pair < 2) begin : g_quad
      assign operand = four_at_scale ? quad_sum[pair] : pair_late_2r[pair];
    end else begin : g_pair
      assign operand = pair_late_2r[pair];
    end

    bkn_f32_mul u_mul (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (resolve_r[3]),
        .i_a     (operand),
        .i_b     (four_at_scale ? F32_QUARTER : F32_HALF),
        /* verilator lint_off PINCONNECTEMPTY */
        // The word delay line carries the valid flag
        .o_valid (),
        /* verilator lint_on PINCONNECTEMPTY */
        .o_result(f32_scaled[pair])
    );
  end

  // Run the same sequence per RGBA16F channel, registered after each step
  logic [F16_PAIRS-1:0][CHANNELS-1:0][15:0] half_sum_r;
  logic [F16_PAIRS-1:0][CHANNELS-1:0][15:0] half_sum_late_r;
  logic [CHANNELS-1:0][15:0]                quad_half_sum_r;
  logic [F16_PAIRS-1:0][CHANNELS-1:0][15:0] f16_scaled_r;

  for (genvar pixel = 0; pixel < F16_PAIRS; pixel++) begin : g_f16_pixel
    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      logic [15:0] sum;
      logic [15:0] scaled;
      logic [15:0] operand;

      bkn_f16_add u_add (
          .i_a     (i_word[128*pixel+16*channel+:16]),
          .i_b     (i_word[128*pixel+64+16*channel+:16]),
          .i_sub   (1'b0),
          .o_result(sum)
      );

      always_ff @(posedge i_clk) begin
        half_sum_r[pixel][channel] <= sum;
      end

      if (pixel == 0) begin : g_quad
        logic [15:0] quad;

        bkn_f16_add u_add (
            .i_a     (half_sum_r[0][channel]),
            .i_b     (half_sum_r[1][channel]),
            .i_sub   (1'b0),
            .o_result(quad)
        );

        always_ff @(posedge i_clk) begin
          quad_half_sum_r[channel] <= quad;
        end

        assign operand = four_r[1] ? quad_half_sum_r[channel] : half_sum_late_r[0][channel];
      end else begin : g_pair
        assign operand = half_sum_late_r[pixel][channel];
      end

      bkn_f16_mul u_mul (
          .i_a     (operand),
          .i_b     (four_r[1] ? F16_QUARTER : F16_HALF),
          .o_result(scaled)
      );

      always_ff @(posedge i_clk) begin
        f16_scaled_r[pixel][channel] <= scaled;
      end
    end
  end

  // Hold pair sums back one step beside the 4x sum
  always_ff @(posedge i_clk) begin
    half_sum_late_r <= half_sum_r;
  end

  // Hold the FP16 results until the FP32 ones are ready
  logic [RESOLVE_LATENCY-4:0][F16_PAIRS-1:0][CHANNELS-1:0][15:0] f16_late_r;

  always_ff @(posedge i_clk) begin
    f16_late_r <= {f16_late_r[RESOLVE_LATENCY-5:0], f16_scaled_r};
  end

  // Make NaN canonical
  logic [F16_PAIRS-1:0][CHANNELS-1:0][15:0] f16_result;
  logic [F32_PAIRS-1:0][31:0]               f32_result;

  always_comb begin
    for (int pixel = 0; pixel < F16_PAIRS; pixel++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        f16_result[pixel][channel] = f16_late_r[RESOLVE_LATENCY-4][pixel][channel];
        if ((f16_result[pixel][channel][14:10] == 5'h1F) && (f16_result[pixel][channel][9:0] != '0))
          f16_result[pixel][channel] = F16_NAN;
      end
    end
    for (int pair = 0; pair < F32_PAIRS; pair++) begin
      f32_result[pair] = f32_scaled[pair];
      if ((f32_result[pair][30:23] == 8'hFF) && (f32_result[pair][22:0] != '0))
        f32_result[pair] = F32_NAN;
    end
  end

  // Place each pixel's average where its sample 0 sits
  logic last_wide;
  logic last_four;

  assign last_wide = wide_r[RESOLVE_LATENCY-1];
  assign last_four = four_r[RESOLVE_LATENCY-1];

  always_comb begin
    o_word = word_r[RESOLVE_LATENCY-1];
    if (resolve_r[RESOLVE_LATENCY-1] && last_wide) begin
      o_word[63:0] = f16_result[0];
      if (!last_four) o_word[191:128] = f16_result[1];
    end else if (resolve_r[RESOLVE_LATENCY-1]) begin
      if (last_four) begin
        o_word[31:0]    = f32_result[0];
        o_word[159:128] = f32_result[1];
      end else begin
        for (int pair = 0; pair < F32_PAIRS; pair++) o_word[64*pair+:32] = f32_result[pair];
      end
    end
  end

endmodule
