// Store beat assembly

module bkn_resolve_store_assembly
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
  import bkn_resolve_store_pkg::*;
#(
    localparam int unsigned PAIR    = 2,
    localparam int unsigned HALVES  = 2,
    localparam int unsigned READERS = HALVES * PAIR
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic       [READERS-1:0] i_main_capture,
    input  capture_t   [READERS-1:0] i_main_info,
    input  logic       [   PAIR-1:0] i_stencil_capture,
    input  capture_t                 i_stencil_info,
    input  ram_word_t  [READERS-1:0] i_color_rd_data,
    input  ram_word_t  [READERS-1:0] i_depth_rd_data,
    input  ram_word_t  [   PAIR-1:0] i_stencil_rd_data,
    output logic       [ HALVES-1:0] o_beat_valid,
    output capture_t   [ HALVES-1:0] o_beat_info,
    output mem_wdata_t [ HALVES-1:0] o_beat
);

  // Capture side: read data arrives one clock after its grant
  logic      [READERS-1:0] main_capture_r;
  logic      [   PAIR-1:0] stencil_capture_r;
  capture_t  [READERS-1:0] main_info_r;
  capture_t  [   PAIR-1:0] stencil_info_r;
  ram_word_t [READERS-1:0] main_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_capture_r <= '0;
      stencil_capture_r <= '0;
    end else begin
      main_capture_r <= i_main_capture;
      stencil_capture_r <= i_stencil_capture;
    end
  end

  always_ff @(posedge i_clk) begin
    main_info_r <= i_main_info;
    stencil_info_r <= {PAIR{i_stencil_info}};
  end

  always_comb begin
    for (int reader = 0; reader < READERS; reader++) begin
      main_data[reader] = main_info_r[reader].shape.depth ? i_depth_rd_data[reader]
          : i_color_rd_data[reader];
    end
  end

  // Average UNORM samples with rounding half up, or take sample 0
  function automatic logic [31:0] resolve_narrow(ram_word_t word, int unsigned first,
                                                 logic [1:0] samples_log2, color_format_e format,
                                                 logic depth);
    logic [31:0] result;
    logic [12:0] sum;
    int unsigned count;
    result = word[32*first+:32];
    count  = 1 << samples_log2;
    if (depth || (samples_log2 == 2'd0) || !is_unorm(format)) return result;
    for (int channel = 0; channel < 4; channel++) begin
      int unsigned width;
      int unsigned low;
      width = (format == FORMAT_RGBA8) ? 8 : ((channel == 3) ? 2 : 10);
      low   = (format == FORMAT_RGBA8) ? 8 * channel : 10 * channel;
      sum   = '0;
      for (int sample = 0; sample < 4; sample ++) begin
        if (sample < count)
          sum = sum + 13'((word[32*(first+sample)+:32] >> low) & ((32'd1 << width) - 1));
      end
      sum = (sum + 13'(count >> 1)) >> samples_log2;
      for (int bit_index = 0; bit_index < 10; bit_index++) begin
        if (bit_index < width) result[low+bit_index] = sum[bit_index];
      end
    end
    return result;
  endfunction

  // Average floating-point samples, and hold every other capture back by the same clocks
  ram_word_t [READERS-1:0] averaged;

  for (genvar reader = 0; reader < READERS; reader++) begin : g_average
    logic          depth;
    logic [1:0]    samples_log2;
    color_format_e format;

    assign depth = main_info_r[reader].shape.depth;
    assign samples_log2 = main_info_r[reader].shape.samples_log2;
    assign format = main_info_r[reader].shape.format;

    bkn_resolve_store_average u_average (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (main_capture_r[reader]),
        .i_resolve(!depth && !main_info_r[reader].shape.unresolved && (samples_log2 != 2'd0)
                   && !is_unorm(format)),
        .i_wide   (is_wide(format)),
        .i_four   (samples_log2 == 2'd2),
        .i_word   (main_data[reader]),
        .o_word   (averaged[reader])
    );
  end

  logic      [RESOLVE_LATENCY-1:0][READERS-1:0] main_capture_d;
  logic      [RESOLVE_LATENCY-1:0][   PAIR-1:0] stencil_capture_d;
  capture_t  [RESOLVE_LATENCY-1:0][READERS-1:0] main_info_d;
  capture_t  [RESOLVE_LATENCY-1:0][   PAIR-1:0] stencil_info_d;
  ram_word_t [RESOLVE_LATENCY-1:0][   PAIR-1:0] stencil_data_d;
  logic      [        READERS-1:0]              main_capture_late;
  logic      [           PAIR-1:0]              stencil_capture_late;
  capture_t  [        READERS-1:0]              main_info_late;
  capture_t  [           PAIR-1:0]              stencil_info_late;
  ram_word_t [           PAIR-1:0]              stencil_data_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_capture_d    <= '0;
      stencil_capture_d <= '0;
    end else begin
      main_capture_d    <= {main_capture_d[RESOLVE_LATENCY-2:0], main_capture_r};
      stencil_capture_d <= {stencil_capture_d[RESOLVE_LATENCY-2:0], stencil_capture_r};
    end
  end

  always_ff @(posedge i_clk) begin
    main_info_d    <= {main_info_d[RESOLVE_LATENCY-2:0], main_info_r};
    stencil_info_d <= {stencil_info_d[RESOLVE_LATENCY-2:0], stencil_info_r};
    stencil_data_d <= {stencil_data_d[RESOLVE_LATENCY-2:0], i_stencil_rd_data};
  end

  assign main_capture_late    = main_capture_d[RESOLVE_LATENCY-1];
  assign stencil_capture_late = stencil_capture_d[RESOLVE_LATENCY-1];
  assign main_info_late       = main_info_d[RESOLVE_LATENCY-1];
  assign stencil_info_late    = stencil_info_d[RESOLVE_LATENCY-1];
  assign stencil_data_late    = stencil_data_d[RESOLVE_LATENCY-1];

  // Bytes each capture adds to the beat of its half
  ram_word_t  [READERS+PAIR-1:0] part_data;
  word_mask_t [READERS+PAIR-1:0] part_mask;
  logic       [READERS+PAIR-1:0] part_valid;
  logic       [READERS+PAIR-1:0] part_half;

  always_comb begin
    part_data = '0;
    part_mask = '0;
    for (int reader = 0; reader < READERS; reader++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // The queue kind of a capture is read from the whole beat
      capture_t    info;
      /* verilator lint_on UNUSEDSIGNAL */
      ram_word_t   word;
      int unsigned offset;
      info = main_info_late[reader];
      word = averaged[reader];
      offset = info.shape.unresolved ? 32'(info.shape.sample) : 0;
      part_valid[reader] = main_capture_late[reader];
      part_half[reader] = info.half;
      for (int pixel = 0; pixel < NARROW_SLOTS; pixel++) begin
        pixel_source_t source;
        source = pixel_source(
          info.shape.kind,
          info.shape.samples_log2,
          info.shape.row[0],
          info.beat[0],
          1'(reader % PAIR),
          info.step[0],
          3'(pixel)
        );
        if (main_capture_late[reader] && source.valid) begin
          case (info.shape.kind)
            STORE_NARROW: begin
              part_data[reader][32*pixel+:32] = resolve_narrow(
                word,
                32'(source.first) + offset,
                info.shape.unresolved ? 2'd0 : info.shape.samples_log2,
                info.shape.format,
                info.shape.depth
              );
              part_mask[reader][4*pixel+:4] = '1;
            end
            STORE_WIDE: begin
              part_data[reader][64*(pixel%WIDE_SLOTS)+:64] =
                  word[64*((32'(source.first)+offset)%WIDE_SLOTS)+:64];
              part_mask[reader][8*(pixel%WIDE_SLOTS)+:8] = '1;
            end
            default: begin
              // Sample 0 of the depth word goes to the low half of the 8-byte pixel. The mask
              // stops there, because the stencil byte may have been captured in an earlier clock.
              part_data[reader][64*(pixel%WIDE_SLOTS)+:32] = word[32*(32'(source.first)+offset)+:32];
              part_mask[reader][8*(pixel%WIDE_SLOTS)+:4]   = '1;
            end
          endcase
        end
      end
    end

    // D32F stencil bytes
    for (int lane = 0; lane < PAIR; lane++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // The stencil byte depends on the quad and pixel, not on the step
      capture_t info;
      /* verilator lint_on UNUSEDSIGNAL */
      info = stencil_info_late[lane];
      part_valid[READERS+lane] = stencil_capture_late[lane];
      part_half[READERS+lane] = 1'b0;
      for (int column = 0; column < 2; column++) begin
        int unsigned pixel;
        int unsigned quad;
        int unsigned position;
        pixel = 2 * lane + column;
        quad = int'(lane_index(info.shape.tile_width_log2, info.beat, 3'(info.shape.row >> 2)));
        position = (((quad << 2) + 2 * int'(info.shape.row[0]) + column) << info.shape.samples_log2)
            + (info.shape.unresolved ? int'(info.shape.sample) : 0);
        if (stencil_capture_late[lane]) begin
          part_data[READERS+lane][64*pixel+32+:8] = stencil_data_late[lane][8*(position%32)+:8];
          part_mask[READERS+lane][8*pixel+4] = 1'b1;
        end
      end
    end
  end

  // Assemble the beats of each half, then queue them with their strobes
  ram_word_t  [HALVES-1:0]      assembly_r;
  logic       [HALVES-1:0][3:0] captured_r;
  ram_word_t  [HALVES-1:0]      merged;
  logic       [HALVES-1:0][3:0] captured;
  logic       [HALVES-1:0][3:0] expected;
  logic       [HALVES-1:0]      half_valid;

  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      merged[half] = assembly_r[half];
      captured[half] = captured_r[half];
      half_valid[half] = 1'b0;
      o_beat_info[half] = stencil_capture_late[0] ? stencil_info_late[0] : stencil_info_late[1];
      for (int reader = READERS - 1; reader >= 0; reader--) begin
        if (main_capture_late[reader] && (main_info_late[reader].half == 1'(half)))
          o_beat_info[half] = main_info_late[reader];
      end
      for (int part = 0; part < READERS + PAIR; part++) begin
        if (part_valid[part] && (part_half[part] == 1'(half))) begin
          half_valid[half] = 1'b1;
          captured[half] = captured[half] + 4'd1;
          for (int index = 0; index < WORD_BYTES; index++) begin
            if (part_mask[part][index]) merged[half][8*index+:8] = part_data[part][8*index+:8];
          end
        end
      end
      expected[half] = (o_beat_info[half].shape.kind == STORE_D32F) ? 4'd4
          : {1'b0, steps_of(o_beat_info[half].shape), 1'b0};
      o_beat_valid[half] = half_valid[half] && (captured[half] == expected[half]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      captured_r <= '0;
      assembly_r <= '0;
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        if (o_beat_valid[half]) begin
          captured_r[half] <= '0;
          assembly_r[half] <= '0;
        end else begin
          captured_r[half] <= captured[half];
          assembly_r[half] <= merged[half];
        end
      end
    end
  end

  // Strobe only the pixels inside the render area
  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      logic [3:0] pixel_log2;
      logic [8:0] first_pixel;
      o_beat[half].data = merged[half];
      o_beat[half].last = (o_beat_info[half].burst_beat == o_beat_info[half].shape.beats_m1);
      pixel_log2 = (o_beat_info[half].shape.kind == STORE_NARROW) ? 4'd3 : 4'd2;
      first_pixel = 9'(o_beat_info[half].beat) << pixel_log2;
      for (int index = 0; index < WORD_BYTES; index++) begin
        logic [8:0] pixel;
        pixel = first_pixel + 9'((o_beat_info[half].shape.kind == STORE_NARROW) ? index / 4 : index / 8);
        o_beat[half].strb[index] = (pixel < 9'(o_beat_info[half].shape.width))
            && (6'(o_beat_info[half].shape.row) < o_beat_info[half].shape.rows);
      end
    end
  end

endmodule
