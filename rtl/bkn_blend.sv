// Blend of one lane

module bkn_blend
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_retire_beat_valid,
    input  retire_beat_t                   i_retire_beat,
    input  quad_mask_t                     i_survivors,
    input  logic         [PASS_COPIES-1:0] i_rnd_valid,
    input  pass_t        [PASS_COPIES-1:0] i_rnd_pass,
    input  logic                           i_state_write_valid,
    input  state_write_t                   i_state_write,
    output logic                           o_color_rd_en,
    output color_addr_t                    o_color_rd_addr,
    input  ram_word_t                      i_color_rd_data,
    output logic                           o_color_wr_en,
    output color_addr_t                    o_color_wr_addr,
    output ram_word_t                      o_color_wr_data,
    output word_mask_t                     o_color_wr_mask
);

  localparam int unsigned STATE_DEPTH = PASS_COPIES * STATES;
  localparam int unsigned STATE_ADDR_WIDTH = $clog2(STATE_DEPTH);

  // Blend fields of one state, with the constant in FP16 and its red and alpha in FP32
  typedef struct packed {
    blend_state_t [MAX_TARGETS-1:0] blend;
    fp16_t [3:0]                    constant;
    fp32_t [1:0]                    constant_wide;
  } blend_record_t;

  // Word moving down the pipeline, with the sample that each slot of the word holds
  typedef struct packed {
    color_addr_t   addr;
    word_mask_t    mask;
    logic [NARROW_SLOTS-1:0][3:0] sample_bit;
    color_format_e format;
    blend_state_t  state;
  } stage_t;

  // Keep the placement of each rendering copy
  layout_t [PASS_COPIES-1:0] layout_r;

  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      layout_r[copy] <= layout_of(i_rnd_pass[copy]);
    end
  end

  // Keep the blend fields of each rendering copy's states
  blend_record_t                        record_write;
  blend_record_t                        record;
  logic                                 record_write_en;
  logic          [STATE_ADDR_WIDTH-1:0] record_read_addr;

  assign record_write_en = i_rst_n && i_state_write_valid && !i_state_write.bin_copy;
  assign record_write.blend = i_state_write.state.blend;
  assign record_write.constant_wide = {
    i_state_write.state.blend_constant[3], i_state_write.state.blend_constant[0]
  };

  for (genvar channel = 0; channel < 4; channel++) begin : g_constant
    bkn_f32_to_f16 u_constant (
        .i_value (i_state_write.state.blend_constant[channel]),
        .o_result(record_write.constant[channel])
    );
  end

  bkn_ram_1r1w #(
      .WIDTH($bits(blend_record_t)),
      .DEPTH(STATE_DEPTH)
  ) u_record (
      .i_clk    (i_clk),
      .i_rd_en  (o_color_rd_en),
      .i_rd_addr(record_read_addr),
      .o_rd_data(record),
      .i_wr_en  (record_write_en),
      .i_wr_addr(STATE_ADDR_WIDTH'({i_state_write.copy, i_state_write.index})),
      .i_wr_data(record_write)
  );

  // Take the beat and the late test's survivors through registers, so that the read address and the
  // write mask start at flops. The whole pipeline runs one clock behind the retire beat.
  logic               arrived_r;
  retire_beat_t       arrived_beat_r;
  quad_mask_t         survivors_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrived_r <= 1'b0;
    end else begin
      arrived_r <= i_retire_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_retire_beat_valid) begin
      arrived_beat_r <= i_retire_beat;
    end
    survivors_r <= i_survivors;
  end

  // Issue stage: one word per clock, held beats continue with their next word
  logic               beat_in;
  retire_beat_t       beat_r;
  logic               pending_r;
  logic         [1:0] word_r;
  logic         [1:0] last_word_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The colour and mask of a beat are taken from the held copy in the decode stage
  retire_beat_t       current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [1:0] current_word;
  layout_t            issue_layout;
  logic         [5:0] issue_quad;
  logic         [2:0] issue_quad_bytes_log2;
  logic         [1:0] issue_last_word;

  assign beat_in = i_rst_n && arrived_r;
  assign current = beat_in ? arrived_beat_r : beat_r;
  assign current_word = beat_in ? 2'd0 : word_r;
  assign issue_layout = layout_r[current.copy];
  assign issue_quad = lane_quad_index(issue_layout, current.qx, current.qy);
  assign issue_quad_bytes_log2 = issue_layout.quad_bytes_log2[current.target];
  assign issue_last_word = (issue_quad_bytes_log2 > 3'd5) ? 2'((3'd1 << (issue_quad_bytes_log2 - 3'd5)) - 3'd1)
      : 2'd0;

  assign o_color_rd_en = beat_in || (i_rst_n && pending_r);
  assign o_color_rd_addr = color_word(
      issue_layout, current.slot, current.target, issue_quad, current_word
  );
  assign record_read_addr = STATE_ADDR_WIDTH'({current.copy, current.state_id});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      word_r <= '0;
      last_word_r <= '0;
    end else if (beat_in) begin
      pending_r <= (issue_last_word != '0);
      word_r <= 2'd1;
      last_word_r <= issue_last_word;
    end else if (pending_r) begin
      pending_r <= (word_r != last_word_r);
      word_r <= word_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_in) begin
      beat_r <= arrived_beat_r;
    end
  end

  // Decode stage: the read word meets the write of the clock it was read in
  logic              decode_valid_r;
  color_addr_t       decode_addr_r;
  logic        [1:0] decode_word_r;
  logic              last_write_r;
  color_addr_t       last_write_addr_r;
  ram_word_t         last_write_data_r;
  word_mask_t        last_write_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decode_valid_r <= 1'b0;
    end else begin
      decode_valid_r <= o_color_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    decode_addr_r <= o_color_rd_addr;
    decode_word_r <= current_word;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The decode stage needs only the formats and the sample count of the placement
  layout_t                                decode_layout;
  /* verilator lint_on UNUSEDSIGNAL */
  color_format_e                          decode_format;
  logic                                   decode_wide;
  blend_state_t                           decode_state;
  logic          [             1:0]       bytes_log2;
  logic          [             4:0]       decode_quad_offset;
  ram_word_t                              stored;
  logic          [NARROW_SLOTS-1:0][63:0] destination;
  logic          [NARROW_SLOTS-1:0][63:0] source;
  logic          [NARROW_SLOTS-1:0]       covered;
  logic          [NARROW_SLOTS-1:0][ 3:0] sample_bit;
  word_mask_t                             cover_mask;
  word_mask_t                             decode_mask;
  fp16_t         [             3:0]       constant;
  fp16_t         [             3:0]       constant_inverse;

  assign decode_layout = layout_r[beat_r.copy];
  assign decode_format = decode_layout.format[beat_r.target];
  assign decode_wide = is_wide(decode_format);
  assign decode_state = record.blend[beat_r.target];
  assign bytes_log2 = bytes_log2_of(decode_format);
  // Only a 16-byte quad shares its word, with the neighbour of the other column parity
  assign decode_quad_offset = (decode_layout.quad_bytes_log2[beat_r.target] == 3'd4) ? {beat_r.qx[1], 4'd0} : '0;

  always_comb begin
    stored = i_color_rd_data;
    if (last_write_r && (last_write_addr_r == decode_addr_r)) begin
      for (int index = 0; index < WORD_BYTES; index++) begin
        if (last_write_mask_r[index]) stored[8*index+:8] = last_write_data_r[8*index+:8];
      end
    end
  end

  // Map every slot of the word to its pixel and sample
  always_comb begin
    cover_mask = '0;
    for (int slot = 0; slot < NARROW_SLOTS; slot++) begin
      int unsigned byte_index;
      int          item;
      int unsigned pixel;
      int unsigned sample;
      byte_index = decode_wide ? 8 * slot : 4 * slot;
      item = item_at(
        32'(decode_word_r),
        byte_index,
        32'(decode_quad_offset),
        32'(bytes_log2),
        32'(decode_layout.samples_log2)
      );
      if (decode_wide && (slot >= WIDE_SLOTS)) item = -1;
      pixel = (item < 0) ? 0 : (32'(item) >> decode_layout.samples_log2);
      sample = (item < 0) ? 0 : (32'(item) & ((32'd1 << decode_layout.samples_log2) - 1));
      sample_bit[slot] = 4'(4 * pixel + sample);
      covered[slot] = (item >= 0) && beat_r.mask[sample_bit[slot]];
      source[slot] = beat_r.color[pixel[1:0]];
      if (decode_wide) begin
        destination[slot] = (slot < WIDE_SLOTS) ? stored[64*(slot%WIDE_SLOTS)+:64] : '0;
        if (covered[slot]) cover_mask[8*(slot%WIDE_SLOTS)+:8] = '1;
      end else begin
        destination[slot] = {32'd0, stored[32*slot+:32]};
        if (covered[slot]) cover_mask[4*slot+:4] = '1;
      end
    end
  end

  // Nothing is written when every channel is masked off
  always_comb begin
    decode_mask = cover_mask;
    if ((decode_format == FORMAT_R32F) ? !decode_state.write_mask[0] : (decode_state.write_mask == '0)) begin
      decode_mask = '0;
    end
  end

  // Constant clamped like the source, and its inverse for the ONE_MINUS factors
  for (genvar channel = 0; channel < 4; channel++) begin : g_constant_inverse
    fp16_t raw;

    assign raw = record.constant[channel];
    always_comb begin
      constant[channel] = raw;
      if (is_unorm(decode_format)) begin
        if (((raw[14:10] == 5'h1F) && (raw[9:0] != '0)) || raw[15]) constant[channel] = F16_ZERO;
        else if (raw[14:0] > F16_ONE[14:0]) constant[channel] = F16_ONE;
      end
    end

    bkn_f16_add u_inverse (
        .i_a     (F16_ONE),
        .i_b     (constant[channel]),
        .i_sub   (1'b1),
        .o_result(constant_inverse[channel])
    );
  end

  // Control of the later stages
  logic   [4:2] valid_r;
  stage_t [5:2] stage_r;
  fp16_t  [3:0] factor_constant_r;
  fp16_t  [3:0] factor_constant_inverse_r;
  stage_t       decode_stage;

  always_comb begin
    decode_stage.addr   = decode_addr_r;
    decode_stage.mask   = decode_mask;
    decode_stage.sample_bit = sample_bit;
    decode_stage.format = decode_format;
    decode_stage.state  = decode_state;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[3:2], decode_valid_r};
    end
  end

  logic write_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= valid_r[4];
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r <= {stage_r[4:2], decode_stage};
    factor_constant_r <= constant;
    factor_constant_inverse_r <= constant_inverse;
  end

  // Start 1 - K for the FP32 constant, finished in the factor stage
  fp32_t [1:0] constant_wide_r;
  fp32_t [1:0] constant_wide_inverse;

  for (genvar channel = 0; channel < 2; channel++) begin : g_constant_wide
    bkn_fp_add_split #(
        .EXP_WIDTH (8),
        .FRAC_WIDTH(23)
    ) u_inverse (
        .i_clk   (i_clk),
        .i_enable(1'b1),
        .i_a     (F32_ONE),
        .i_b     (record.constant_wide[channel]),
        .i_sub   (1'b1),
        .o_result(constant_wide_inverse[channel])
    );
  end

  always_ff @(posedge i_clk) begin
    constant_wide_r <= record.constant_wide;
  end

  // Datapath of every slot: FP16 for the four-channel formats, FP32 for R32F
  logic  [NARROW_SLOTS-1:0][63:0] result;
  fp32_t [NARROW_SLOTS-1:0]       result_wide;

  for (genvar slot = 0; slot < NARROW_SLOTS; slot++) begin : g_pixel
    bkn_blend_pixel u_pixel (
        .i_clk             (i_clk),
        .i_decode_format   (decode_format),
        .i_destination     (destination[slot]),
        .i_source          (source[slot]),
        .i_src_color       (stage_r[2].state.src_color),
        .i_dst_color       (stage_r[2].state.dst_color),
        .i_src_alpha       (stage_r[2].state.src_alpha),
        .i_dst_alpha       (stage_r[2].state.dst_alpha),
        .i_constant        (factor_constant_r),
        .i_constant_inverse(factor_constant_inverse_r),
        .i_enable          (stage_r[4].state.enable),
        .i_color_equation  (stage_r[4].state.color_equation),
        .i_alpha_equation  (stage_r[4].state.alpha_equation),
        .i_encode_format   (stage_r[5].format),
        .i_write_mask      (stage_r[5].state.write_mask),
        .o_result          (result[slot])
    );

    bkn_blend_f32 u_wide (
        .i_clk             (i_clk),
        .i_destination     (destination[slot][31:0]),
        .i_source          (source[slot]),
        .i_src_color       (stage_r[2].state.src_color),
        .i_dst_color       (stage_r[2].state.dst_color),
        .i_constant        (constant_wide_r),
        .i_constant_inverse(constant_wide_inverse),
        .i_enable          (stage_r[4].state.enable),
        .i_equation        (stage_r[4].state.color_equation),
        .o_result          (result_wide[slot])
    );
  end

  // Write stage: samples that the late test killed keep their stored bytes
  ram_word_t  write_data;
  word_mask_t write_mask;

  always_comb begin
    write_mask = stage_r[5].mask;
    for (int slot = 0; slot < NARROW_SLOTS; slot++) begin
      if (!survivors_r[stage_r[5].sample_bit[slot]]) begin
        if (!is_wide(stage_r[5].format)) begin
          write_mask[4*slot+:4] = '0;
        end else if (slot < WIDE_SLOTS) begin
          write_mask[8*slot+:8] = '0;
        end
      end
    end
  end

  always_comb begin
    write_data = '0;
    for (int slot = 0; slot < NARROW_SLOTS; slot++) begin
      if (is_wide(stage_r[5].format)) begin
        if (slot < WIDE_SLOTS) write_data[64*slot+:64] = result[slot];
      end else if (stage_r[5].format == FORMAT_R32F) begin
        write_data[32*slot+:32] = result_wide[slot];
      end else begin
        write_data[32*slot+:32] = result[slot][31:0];
      end
    end
  end

  assign o_color_wr_en   = i_rst_n && write_valid_r && (write_mask != '0);
  assign o_color_wr_addr = stage_r[5].addr;
  assign o_color_wr_data = write_data;
  assign o_color_wr_mask = write_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_write_r <= 1'b0;
    end else begin
      last_write_r <= o_color_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    last_write_addr_r <= o_color_wr_addr;
    last_write_data_r <= o_color_wr_data;
    last_write_mask_r <= o_color_wr_mask;
  end

`ifdef BKN_ASSERT
  // A beat occupies the lane for its words, so none arrives while words remain
  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arrived_r |-> !pending_r)
  else
    $error(
        "bkn_blend: beat arrived while %0d words of the last beat remain", last_word_r - word_r + 1
    );

  a_copy_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_beat_valid |-> i_rnd_valid[i_retire_beat.copy]);

  // Beats at one position and target are at least five clocks apart, because the
  // stored value is forwarded only from the write of the clock in which it was read
  for (genvar stage = 2; stage <= 5; stage++) begin : g_hazard
    logic stage_valid;
    assign stage_valid = (stage == 5) ? write_valid_r : valid_r[stage];
    a_same_bytes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        decode_valid_r && stage_valid && (stage_r[stage].addr == decode_addr_r)
        |-> (stage_r[stage].mask & cover_mask) == '0)
    else
      $error(
          "bkn_blend: word %0d read %0d clocks after an unwritten beat of the same bytes",
          decode_addr_r,
          stage - 1
      );
  end
`endif

endmodule
