// Command queue descriptor and state record fields

package bkn_cmdq_pkg;
  import bkn_pkg::*;

  typedef logic [31:0] word_t;

  // Field extraction of one descriptor beat
  function automatic desc_t parse_desc_beat(desc_t old_desc, logic [2:0] beat, axi_data_t data);
    desc_t d;
    word_t [7:0] w;
    d = old_desc;
    w = data;
    case (beat)
      3'd0: begin
        d.tile_size = tile_size_e'(w[0][1:0]);
        d.samples = samples_e'(w[0][3:2]);
        d.targets_m1 = w[0][5:4];
        d.depth_format = depth_format_e'(w[0][7:6]);
        d.tile_order = tile_order_e'(w[0][9:8]);
        d.strip_mode = w[0][10];
        d.hiz_off = w[0][11];
        d.strip_rows = w[0][23:16];
        d.width = {1'b0, w[1][11:0]} + 13'd1;
        d.height = {1'b0, w[1][27:16]} + 13'd1;
        d.scissor_x0 = {1'b0, w[2][11:0]};
        d.scissor_y0 = {1'b0, w[2][27:16]};
        d.scissor_x1 = w[3][12:0];
        d.scissor_y1 = w[3][28:16];
        for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
          d.target[t].load = w[4][t];
          d.target[t].discard = w[4][8+t];
        end
        d.depth_load = w[4][16];
        d.depth_discard = w[4][17];
        d.large_threshold = w[5][15:0];
        d.state_base = {w[7][7:0], w[6]};
        d.state_count = {1'b0, w[7][13:8]} + 7'd1;
      end
      3'd1: begin
        d.pool_base = {w[1][7:0], w[0]};
        d.pool_bytes = w[2];
        d.header_base = {w[4][7:0], w[3]};
        d.header_bytes = w[5];
        d.scratch_base = {w[7][7:0], w[6]};
      end
      3'd2: begin
        d.scratch_bytes = w[0];
        d.depth_base = {w[2][7:0], w[1]};
        d.depth_pitch = w[3][23:0];
        d.depth_layout = surface_layout_e'(w[3][24]);
        d.depth_clear = w[4];
        d.stencil_clear = w[5][7:0];
        d.pass_id = w[6];
      end
      3'd3, 3'd4: begin
        for (int unsigned i = 0; i < 2; i++) begin
          int unsigned t;
          t = 2 * (32'(beat) - 3) + i;
          d.target[t].base = {w[4*i+1][7:0], w[4*i]};
          d.target[t].format = color_format_e'(w[4*i+1][9:8]);
          d.target[t].pitch = w[4*i+2][23:0];
          d.target[t].layout = surface_layout_e'(w[4*i+2][24]);
        end
      end
      3'd5: begin
        for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
          d.target[t].clear = {w[2*t+1], w[2*t]};
        end
      end
      default: ;
    endcase
    return d;
  endfunction

  // Field extraction of a state record; unlisted encodings become NONE, ZERO and ADD
  function automatic blend_factor_e factor(logic [3:0] code);
    return (code == 4'd15) ? FACTOR_ZERO : blend_factor_e'(code);
  endfunction

  function automatic blend_equation_e equation(logic [2:0] code);
    return (code > 3'd4) ? EQUATION_ADD : blend_equation_e'(code);
  endfunction

  function automatic stencil_state_t stencil(logic [11:0] ops, logic [7:0] reference,
                                             logic [15:0] masks);
    stencil_state_t s;
    s.func = compare_e'(ops[2:0]);
    s.fail_op = stencil_op_e'(ops[5:3]);
    s.depth_fail_op = stencil_op_e'(ops[8:6]);
    s.pass_op = stencil_op_e'(ops[11:9]);
    s.reference = reference;
    s.read_mask = masks[7:0];
    s.write_mask = masks[15:8];
    return s;
  endfunction

  function automatic state_t parse_state(logic [2*AXI_DATA_WIDTH-1:0] record);
    state_t s;
    word_t [15:0] w;
    w = record;
    s.cull = (w[0][1:0] == 2'd3) ? CULL_NONE : cull_e'(w[0][1:0]);
    s.front_negative = w[0][2];
    s.depth_enable = w[0][3];
    s.depth_func = compare_e'(w[0][6:4]);
    s.depth_write = w[0][7];
    s.stencil_enable = w[0][8];
    s.writes_depth = w[0][9];
    s.may_discard = w[0][10];
    s.front = stencil(w[1][11:0], w[1][23:16], w[2][15:0]);
    s.back = stencil(w[3][11:0], w[3][23:16], w[4][15:0]);
    for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
      s.blend[t].enable = w[5+t][0];
      s.blend[t].src_color = factor(w[5+t][4:1]);
      s.blend[t].dst_color = factor(w[5+t][8:5]);
      s.blend[t].color_equation = equation(w[5+t][11:9]);
      s.blend[t].src_alpha = factor(w[5+t][15:12]);
      s.blend[t].dst_alpha = factor(w[5+t][19:16]);
      s.blend[t].alpha_equation = equation(w[5+t][22:20]);
      s.blend[t].write_mask = w[5+t][27:24];
    end
    for (int unsigned i = 0; i < 4; i++) begin
      s.blend_constant[i] = w[9+i];
    end
    return s;
  endfunction

endpackage
