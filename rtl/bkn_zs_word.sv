// Depth and stencil test of one depth word

module bkn_zs_word
  import bkn_pkg::*;
  import bkn_zs_pkg::*;
(
    input  samples_e                                  i_samples,
    input  depth_format_e                             i_depth_format,
    input  logic          [                2:0]       i_quad_index,
    input  logic                                      i_word,
    input  quad_mask_t                                i_mask,
    input  logic          [QUAD_MASK_WIDTH-1:0][31:0] i_depth,
    /* verilator lint_off UNUSEDSIGNAL */
    // The late flags were decided before the quad got here
    input  zs_state_t                                 i_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      i_front,
    input  ram_word_t                                 i_depth_word,
    input  ram_word_t                                 i_stencil_word,
    output ram_word_t                                 o_depth_word,
    output byte_mask_t                                o_depth_mask,
    output ram_word_t                                 o_stencil_word,
    output byte_mask_t                                o_stencil_mask,
    output quad_mask_t                                o_killed
);

  stencil_state_t       stencil;
  logic                 depth_update;
  logic                 float_depth;
  logic           [4:0] stencil_base;

  assign stencil = i_front ? i_state.front : i_state.back;
  assign depth_update = i_state.depth_enable && i_state.depth_write;
  assign float_depth = (i_depth_format == DEPTH_D32F_S8);

  // Place the quad's stencil bytes within the stencil word
  always_comb begin
    case (i_samples)
      SAMPLES_2: stencil_base = {i_quad_index[1:0], 3'd0};
      SAMPLES_4: stencil_base = {i_quad_index[0], 4'd0};
      default:   stencil_base = {i_quad_index[2:0], 2'd0};
    endcase
  end

  // Test every sample lane of the word
  always_comb begin
    o_depth_word = i_depth_word;
    o_stencil_word = i_stencil_word;
    o_depth_mask = '0;
    o_stencil_mask = '0;
    o_killed = '0;
    for (int lane = 0; lane < WORD_SAMPLES; lane++) begin
      logic               in_quad;
      logic        [ 3:0] bit_index;
      logic        [ 3:0] sample_index;
      logic        [ 4:0] stencil_byte;
      logic               covered;
      logic        [31:0] incoming;
      logic        [31:0] stored;
      logic        [ 7:0] stencil_old;
      logic        [ 7:0] stencil_new;
      logic               stencil_pass;
      logic               depth_pass;
      stencil_op_e        op;
      logic        [31:0] depth_new;

      // Map the lane to a pixel and sample of the quad
      case (i_samples)
        SAMPLES_2: begin
          in_quad = 1'b1;
          bit_index = {lane[2:1], 1'b0, lane[0]};
          sample_index = 4'(lane);
        end
        SAMPLES_4: begin
          in_quad = 1'b1;
          bit_index = {i_word, 3'(lane)};
          sample_index = {i_word, 3'(lane)};
        end
        default: begin
          in_quad = (lane[2] == i_quad_index[0]);
          bit_index = {lane[1:0], 2'b00};
          sample_index = {2'b00, lane[1:0]};
        end
      endcase
      covered = in_quad && i_mask[bit_index];
      stencil_byte = stencil_base + 5'(sample_index);

      // Read the stored values in the attachment's format
      incoming = i_depth[bit_index];
      if (float_depth) begin
        stored = i_depth_word[32*lane+:32];
        stencil_old = i_stencil_word[8*stencil_byte+:8];
      end else begin
        stored = {8'd0, i_depth_word[32*lane+:D24_MASK_BITS]};
        stencil_old = i_depth_word[32*lane+D24_MASK_BITS+:8];
      end

      // Stencil test first, then depth
      stencil_pass = !i_state.stencil_enable || compare(
        stencil.func,
        {24'd0, stencil.reference & stencil.read_mask},
        {24'd0, stencil_old & stencil.read_mask}
      );
      depth_pass = !i_state.depth_enable || compare(i_state.depth_func, incoming, stored);
      if (!stencil_pass) begin
        op = stencil.fail_op;
      end else if (!depth_pass) begin
        op = stencil.depth_fail_op;
      end else begin
        op = stencil.pass_op;
      end
      stencil_new = i_state.stencil_enable ?
          stencil_update(op, stencil_old, stencil.reference, stencil.write_mask) : stencil_old;
      depth_new = (stencil_pass && depth_pass && depth_update) ? incoming : stored;

      // Write back only covered samples
      if (covered) begin
        o_killed[bit_index] = !(stencil_pass && depth_pass);
        if (float_depth) begin
          o_depth_word[32*lane+:32] = depth_new;
          o_depth_mask[4*lane+:4] = {4{depth_update}};
          o_stencil_word[8*stencil_byte+:8] = stencil_new;
          o_stencil_mask[stencil_byte] = i_state.stencil_enable;
        end else begin
          o_depth_word[32*lane+:32] = {stencil_new, depth_new[D24_MASK_BITS-1:0]};
          o_depth_mask[4*lane+:4]   = {i_state.stencil_enable, {3{depth_update}}};
        end
      end
    end
  end

endmodule
