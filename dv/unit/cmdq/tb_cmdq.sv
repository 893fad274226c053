// Command queue testbench

module tb_cmdq;
  import bkn_pkg::*;

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned RULES = 14;

  typedef logic [31:0] word_t;

  // One descriptor as software writes it, with what the specification expects of it
  typedef struct {
    word_t         words[64];
    desc_t         fields;
    bit            reject;
    int            broken_rule;
    pass_derived_t derived;
    int unsigned   state_words_count;
    word_t         state_words[64][16];
  } ring_desc_t;

  typedef struct {
    addr_t       addr;
    int unsigned beats;
    int unsigned beat;
    longint      due;
  } read_t;

  logic i_clk;
  logic i_rst_n;
  longint cycle;
  string seed_name;
  int unsigned failures;

  // Inputs of the unit
  logic enable;
  logic abort;
  addr_t ring_base;
  logic [15:0] ring_size;
  logic [15:0] ring_tail;
  logic req_ready;
  logic data_valid;
  mem_rdata_t data;
  logic bin_pass_end;
  logic bin_done;
  logic pass_stored_valid;
  copy_t pass_stored;

  // Outputs of the unit
  logic [15:0] ring_head;
  status_events_t events;
  logic [4:0] status;
  logic [31:0] last_pass_id;
  logic req_valid;
  mem_req_t req;
  logic data_ready;
  logic bin_valid;
  copy_t bin_copy;
  pass_t bin_pass;
  logic bin_drop;
  logic [PASS_COPIES-1:0] rnd_valid;
  pass_t [PASS_COPIES-1:0] rnd_pass;
  logic state_write_valid;
  state_write_t state_write;
  status_events_t cmdq_events;
  abort_t abort_seq;
  logic abort_done;
  logic aborting;
  logic [1:0] abort_cancelled;
  logic fetch_quiet;

  // Sequence aborts as the top level does, with no memory or shader traffic of its own
  bkn_cmdq_abort u_abort (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort_write   (abort),
      .i_bus_error     (1'b0),
      .i_protocol_error(1'b0),
      .i_busy          (status[0]),
      .i_fetch_quiet   (fetch_quiet),
      .i_mem_quiet     (1'b1),
      .i_order_quiet   (1'b1),
      .i_quad_valid    ('0),
      .i_prim_valid    (1'b0),
      .o_abort         (abort_seq),
      .o_aborting      (aborting),
      .o_abort_done    (abort_done)
  );

  always_comb begin
    events = cmdq_events;
    events.abort_done = abort_done;
  end

  bkn_cmdq u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (enable),
      .i_abort            (abort_seq),
      .i_ring_base        (ring_base),
      .i_ring_size        (ring_size),
      .i_ring_tail        (ring_tail),
      .o_ring_head        (ring_head),
      .o_abort_cancelled  (abort_cancelled),
      .o_fetch_quiet      (fetch_quiet),
      .o_events           (cmdq_events),
      .o_status           (status),
      .o_last_pass_id     (last_pass_id),
      .o_cmd_rd_req_valid (req_valid),
      .i_cmd_rd_req_ready (req_ready),
      .o_cmd_rd_req       (req),
      .i_cmd_rd_data_valid(data_valid),
      .o_cmd_rd_data_ready(data_ready),
      .i_cmd_rd_data      (data),
      .o_bin_valid        (bin_valid),
      .o_bin_copy         (bin_copy),
      .o_bin_pass         (bin_pass),
      .o_bin_drop         (bin_drop),
      .o_rnd_valid        (rnd_valid),
      .o_rnd_pass         (rnd_pass),
      .o_state_write_valid(state_write_valid),
      .o_state_write      (state_write),
      .i_bin_pass_end     (bin_pass_end),
      .i_bin_done         (bin_done),
      .i_pass_stored_valid(pass_stored_valid),
      .i_pass_stored      (pass_stored)
  );

  // Test state
  ring_desc_t descs[$];
  int unsigned next_outcome;
  int unsigned written;
  int unsigned total_descs;
  bit software_on;
  logic [255:0] memory[longint unsigned];
  read_t reads[$];
  int unsigned copy_pass[PASS_COPIES];
  state_t seen_state[PASS_COPIES][2][STATES];
  int unsigned seen_count[PASS_COPIES][2][STATES];
  longint bin_end_due;
  longint bin_done_due;
  longint stored_due[PASS_COPIES];
  bit drop_pending;
  logic bin_valid_q;
  logic bin_drop_q;
  logic [PASS_COPIES-1:0] rnd_valid_q;
  logic [15:0] head_q;
  logic stored_q;
  copy_t stored_copy_q;
  logic enable_q;
  logic req_valid_q;
  int unsigned reset_cycles_left;
  bit check_first_fetch;
  int unsigned bin_latency_max;
  int unsigned render_latency_max;
  int unsigned data_gap_percent;
  int unsigned latency_max;

  // Figures
  int unsigned accepted;
  int unsigned rejected;
  int unsigned done_passes;
  int unsigned rule_hits[RULES];
  longint overlap_cycles;
  longint fetch_cycles;
  longint fetch_count;
  longint fetch_started;
  int unsigned abort_dones;

  function automatic void fail(string what);
    failures++;
    $display("ERROR: cycle %0d: %s", cycle, what);
  endfunction

  function automatic int unsigned seed_hash(string name);
    int unsigned h;
    h = 32'h811C_9DC5;
    for (int i = 0; i < name.len(); i++) h = (h ^ 32'(name[i])) * 32'h0100_0193;
    return h;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  function automatic longint round_up(longint value, longint unit);
    return ((value + unit - 1) / unit) * unit;
  endfunction

  function automatic int unsigned bytes_of(color_format_e format);
    return (format == FORMAT_RGBA16F) ? 8 : 4;
  endfunction

  // Sizes the specification derives from a descriptor
  function automatic void reference_sizes(ref ring_desc_t d, output longint header_need,
                                          output longint scratch_need, output longint color_fp,
                                          output longint ds_fp);
    longint tw, th, spp, color_bytes, ds_bytes, slots, rows;
    tw = (d.fields.tile_size == TILE_16X16) ? 16 : 32;
    th = (d.fields.tile_size == TILE_32X32) ? 32 : 16;
    spp = (d.fields.samples == SAMPLES_4) ? 4 : ((d.fields.samples == SAMPLES_2) ? 2 : 1);
    color_bytes = 0;
    for (int t = 0; t <= int'(d.fields.targets_m1); t++)
    color_bytes += bytes_of(d.fields.target[t].format);
    ds_bytes = (d.fields.depth_format == DEPTH_D24S8) ? 4 : ((d.fields.depth_format == DEPTH_D32F_S8) ? 8 : 0);
    color_fp = tw * th * spp * color_bytes;
    ds_fp = tw * th * spp * ds_bytes;
    d.derived.tile_width = 6'(tw);
    d.derived.tile_height = 6'(th);
    d.derived.tile_width_log2 = (tw == 16) ? 3'd4 : 3'd5;
    d.derived.tile_height_log2 = (th == 16) ? 3'd4 : 3'd5;
    d.derived.tiles_x = 8'((longint'(d.fields.width) + tw - 1) / tw);
    d.derived.tiles_y = 8'((longint'(d.fields.height) + th - 1) / th);
    d.derived.tiles = 15'(longint'(d.derived.tiles_x) * longint'(d.derived.tiles_y));
    rows = longint'(d.fields.strip_rows);
    d.derived.strips = d.fields.strip_mode ? 8'((longint'(d.derived.tiles_y) + rows - 1) / rows) : 8'd1;
    d.derived.color_footprint = 17'(color_fp);
    d.derived.ds_footprint = 15'(ds_fp);
    // Colour and depth-stencil slots are counted apart, each up to 16 per bank
    slots = 16;
    while (slots > 1 && slots * ds_fp > 16384) slots = slots / 2;
    d.derived.zs_slots_per_bank = 5'(slots);
    slots = 16;
    while (slots > 1 && slots * color_fp > 65536) slots = slots / 2;
    d.derived.slots_per_bank = 5'(slots);
    d.derived.tile_slot_stride = 17'(65536 / slots);
    d.derived.strip_header_stride = d.fields.strip_mode ?
        32'(round_up(32 + 8 * longint'(d.derived.tiles_x) * rows, 256)) : 32'd0;
    d.derived.scratch_tile_stride = 32'(round_up(color_fp + ds_fp, 256));
    // The header area ends with the last strip's area, which covers only that strip's tile rows
    if (d.fields.strip_mode) begin
      header_need = (longint'(d.derived.strips) - 1) * longint'(d.derived.strip_header_stride) + 32
          + 8 * longint'(d.derived.tiles_x) * (longint'(d.derived.tiles_y) - (longint'(d.derived.strips) - 1) * rows);
    end else begin
      header_need = 32 + 8 * longint'(d.derived.tiles);
    end
    scratch_need = longint'(d.derived.scratch_tile_stride) * longint'(d.derived.tiles);
  endfunction

  // The descriptor check of the specification
  function automatic bit reference_reject(ref ring_desc_t d);
    longint header_need, scratch_need, color_fp, ds_fp, x1, y1;
    bit reject;
    desc_t f;
    f = d.fields;
    reject = (f.tile_size == 2'd3) || (f.samples == 2'd3) || (f.depth_format == 2'd3) || (f.tile_order == 2'd3);
    reject |= f.strip_mode && (f.strip_rows == 0);
    x1 = (f.scissor_x1 < f.width) ? f.scissor_x1 : f.width;
    y1 = (f.scissor_y1 < f.height) ? f.scissor_y1 : f.height;
    reject |= (f.scissor_x0 >= x1) || (f.scissor_y0 >= y1);
    reject |= (f.state_base % 64 != 0) || (f.pool_base % 512 != 0) || (f.header_base % 256 != 0)
        || (f.scratch_base % 256 != 0);
    reject |= (f.pool_bytes % 512 != 0) || (f.pool_bytes < 8192);
    if (f.depth_format == DEPTH_D24S8 || f.depth_format == DEPTH_D32F_S8) begin
      reject |= (f.depth_base % 256 != 0) || (f.depth_pitch % 256 != 0)
          || (f.depth_pitch < f.width * ((f.depth_format == DEPTH_D24S8) ? 4 : 8));
    end
    for (int t = 0; t <= int'(f.targets_m1); t++) begin
      reject |= (f.target[t].base % 256 != 0) || (f.target[t].pitch % 256 != 0)
          || (f.target[t].pitch < f.width * bytes_of(f.target[t].format));
    end
    if (!reject) begin
      reference_sizes(d, header_need, scratch_need, color_fp, ds_fp);
      reject |= (color_fp > 65536) || (ds_fp > 16384);
      reject |= (longint'(f.header_bytes) < header_need) || (longint'(f.scratch_bytes) < scratch_need);
    end
    return reject;
  endfunction

  // Words of a descriptor from its fields, as in the descriptor table
  function automatic void encode(ref ring_desc_t d);
    desc_t f;
    f = d.fields;
    foreach (d.words[i]) d.words[i] = '0;
    d.words[0] = {
      8'd0,
      f.strip_rows,
      5'd0,
      f.strip_mode,
      f.tile_order,
      f.depth_format,
      f.targets_m1,
      f.samples,
      f.tile_size
    };
    d.words[1] = {4'd0, 12'(f.height - 1), 4'd0, 12'(f.width - 1)};
    d.words[2] = {4'd0, 12'(f.scissor_y0), 4'd0, 12'(f.scissor_x0)};
    d.words[3] = {3'd0, f.scissor_y1, 3'd0, f.scissor_x1};
    for (int t = 0; t < 4; t++) begin
      d.words[4][t]   = f.target[t].load;
      d.words[4][8+t] = f.target[t].discard;
    end
    d.words[4][16] = f.depth_load;
    d.words[4][17] = f.depth_discard;
    d.words[5] = {16'd0, f.large_threshold};
    d.words[6] = f.state_base[31:0];
    d.words[7] = {18'd0, 6'(d.state_words_count - 1), f.state_base[39:32]};
    d.words[8] = f.pool_base[31:0];
    d.words[9] = {24'd0, f.pool_base[39:32]};
    d.words[10] = f.pool_bytes;
    d.words[11] = f.header_base[31:0];
    d.words[12] = {24'd0, f.header_base[39:32]};
    d.words[13] = f.header_bytes;
    d.words[14] = f.scratch_base[31:0];
    d.words[15] = {24'd0, f.scratch_base[39:32]};
    d.words[16] = f.scratch_bytes;
    d.words[17] = f.depth_base[31:0];
    d.words[18] = {24'd0, f.depth_base[39:32]};
    d.words[19] = {8'd0, f.depth_pitch};
    d.words[20] = f.depth_clear;
    d.words[21] = {24'd0, f.stencil_clear};
    d.words[22] = f.pass_id;
    for (int t = 0; t < 4; t++) begin
      d.words[24+4*t] = f.target[t].base[31:0];
      d.words[25+4*t] = {22'd0, f.target[t].format, f.target[t].base[39:32]};
      d.words[26+4*t] = {8'd0, f.target[t].pitch};
      d.words[40+2*t] = f.target[t].clear[31:0];
      d.words[41+2*t] = f.target[t].clear[63:32];
    end
  endfunction

  // A random descriptor, legal or broken by one rule of the check
  function automatic ring_desc_t make_desc(int unsigned slot, int broken_rule);
    ring_desc_t d;
    desc_t f;
    longint header_need, scratch_need, color_fp, ds_fp;
    int unsigned states_field;
    f = '0;
    for (int attempt = 0; attempt < 50; attempt++) begin
      f.tile_size = tile_size_e'(pick(0, 2));
      f.samples = samples_e'(pick(0, 2));
      f.targets_m1 = 2'(pick(0, 3));
      f.depth_format = depth_format_e'(pick(0, 2));
      for (int t = 0; t < 4; t++) f.target[t].format = color_format_e'(pick(0, 3));
      d.fields = f;
      reference_sizes(d, header_need, scratch_need, color_fp, ds_fp);
      if (color_fp <= 65536 && ds_fp <= 16384) break;
    end
    f.tile_order = tile_order_e'(pick(0, 2));
    f.strip_mode = pick(0, 1);
    f.strip_rows = 8'(pick(1, 255));
    if (pick(0, 1)) f.strip_rows = 8'(pick(1, 4));
    f.width = 13'(pick(0, 3) == 0 ? pick(1, 2048) : pick(1, 300));
    f.height = 13'(pick(0, 3) == 0 ? pick(1, 2048) : pick(1, 300));
    f.scissor_x0 = 13'(pick(0, int'(f.width) - 1));
    f.scissor_y0 = 13'(pick(0, int'(f.height) - 1));
    f.scissor_x1 = 13'(pick(int'(f.scissor_x0) + 1, 8191));
    f.scissor_y1 = 13'(pick(int'(f.scissor_y0) + 1, 8191));
    f.depth_load = pick(0, 1);
    f.depth_discard = pick(0, 1);
    f.large_threshold = 16'($urandom);
    states_field = pick(0, 3) == 0 ? pick(1, 64) : pick(1, 6);
    f.state_count = 7'(states_field);
    f.state_base = 40'h20_0000_0000 + (addr_t'(slot) << 20) + (addr_t'(pick(0, 1000)) << 6);
    f.pool_base = addr_t'({$urandom, $urandom}) & 40'hFF_FFFF_FE00;
    f.pool_bytes = 32'(pick(16, 4096)) * 512;
    f.header_base = addr_t'({$urandom, $urandom}) & 40'hFF_FFFF_FF00;
    f.scratch_base = addr_t'({$urandom, $urandom}) & 40'hFF_FFFF_FF00;
    f.depth_clear = $urandom;
    f.stencil_clear = 8'($urandom);
    f.pass_id = $urandom;
    if (f.depth_format != DEPTH_NONE) begin
      f.depth_base = addr_t'({$urandom, $urandom}) & 40'hFF_FFFF_FF00;
      f.depth_pitch = 24'(round_up(longint'(f.width) * ((f.depth_format == DEPTH_D24S8) ? 4 : 8),
                                   256) + 256 * pick(0, 3));
    end
    for (int t = 0; t <= int'(f.targets_m1); t++) begin
      f.target[t].base = addr_t'({$urandom, $urandom}) & 40'hFF_FFFF_FF00;
      f.target[t].pitch =
          24'(round_up(longint'(f.width) * bytes_of(f.target[t].format), 256) + 256 * pick(0, 3));
      f.target[t].load = pick(0, 1);
      f.target[t].discard = pick(0, 1);
      f.target[t].clear = {$urandom, $urandom};
    end
    for (int t = int'(f.targets_m1) + 1; t < 4; t++) f.target[t] = '0;
    d.fields = f;
    d.state_words_count = states_field;
    reference_sizes(d, header_need, scratch_need, color_fp, ds_fp);
    d.fields.header_bytes = 32'(header_need) + (pick(0, 1) ? 32'(pick(0, 5000)) : 32'd0);
    d.fields.scratch_bytes = 32'(scratch_need) + (pick(0, 1) ? 32'(pick(0, 5000)) : 32'd0);

    // Break one rule
    d.broken_rule = broken_rule;
    case (broken_rule)
      0: d.fields.tile_size = tile_size_e'(3);
      1: d.fields.samples = samples_e'(3);
      2: d.fields.depth_format = depth_format_e'(3);
      3: d.fields.tile_order = tile_order_e'(3);
      4: begin
        d.fields.strip_mode = 1'b1;
        d.fields.strip_rows = '0;
      end
      5: begin
        if (pick(0, 1))
          d.fields.scissor_x1 = pick(
              0, 1
          ) ? d.fields.scissor_x0 : 13'(pick(
              0, int'(d.fields.scissor_x0)
          ));
        else d.fields.scissor_y0 = 13'(pick(int'(d.fields.height), 4095));
      end
      6: begin
        case (pick(
            0, 4
        ))
          0: d.fields.state_base[5:0] = 6'(pick(1, 63));
          1: d.fields.pool_base[8:0] = 9'(pick(1, 511));
          2: d.fields.header_base[7:0] = 8'(pick(1, 255));
          3: d.fields.scratch_base[7:0] = 8'(pick(1, 255));
          default: d.fields.target[pick(0, int'(d.fields.targets_m1))].base[7:0] = 8'(pick(1, 255));
        endcase
      end
      7: d.fields.target[pick(0, int'(d.fields.targets_m1))].pitch[7:0] = 8'(pick(1, 255));
      8: begin
        int t;
        t = pick(0, int'(d.fields.targets_m1));
        d.fields.target[t].pitch = 24
            '(round_up(longint'(d.fields.width) * bytes_of(d.fields.target[t].format), 256) - 256);
        if (d.fields.target[t].pitch >= d.fields.width * bytes_of(d.fields.target[t].format))
          d.fields.target[t].pitch[7:0] = 8'd1;
      end
      9:
      d.fields.pool_bytes = pick(0, 1) ? 32'(pick(0, 15)) * 512 :
          d.fields.pool_bytes + 32'(pick(1, 511));
      10: begin
        d.fields.tile_size = TILE_32X32;
        d.fields.samples = SAMPLES_4;
        d.fields.targets_m1 = 2'd3;
        for (int t = 0; t < 4; t++) begin
          d.fields.target[t].format = FORMAT_RGBA16F;
          d.fields.target[t].base   = 40'h30_0000_0000;
          d.fields.target[t].pitch  = 24'h10_0000;
        end
      end
      11: begin
        d.fields.tile_size = TILE_32X32;
        d.fields.samples = SAMPLES_4;
        d.fields.depth_format = DEPTH_D32F_S8;
        d.fields.targets_m1 = 2'd0;
        d.fields.target[0].format = FORMAT_RGBA8;
        d.fields.depth_base = 40'h31_0000_0000;
        d.fields.depth_pitch = 24'h10_0000;
      end
      12, 13: begin
        ring_desc_t probe;
        probe = d;
        reference_sizes(probe, header_need, scratch_need, color_fp, ds_fp);
        if (broken_rule == 12) d.fields.header_bytes = 32'(header_need) - 32'(pick(1, 32));
        else d.fields.scratch_bytes = 32'(scratch_need) - 32'(pick(1, 256));
      end
      default: ;
    endcase

    d.reject = reference_reject(d);
    if (broken_rule >= 0 && !d.reject)
      $display("note: rule %0d did not break descriptor %0d", broken_rule, slot);
    if (!d.reject) reference_sizes(d, header_need, scratch_need, color_fp, ds_fp);
    encode(d);

    // State records, some with encodings outside the tables
    for (int i = 0; i < 64; i++) begin
      for (int w = 0; w < 16; w++) d.state_words[i][w] = (w >= 13) ? 32'd0 : $urandom;
    end
    return d;
  endfunction

  // A state record as the state record table lays it out
  function automatic state_t reference_state(ref ring_desc_t d, int index);
    state_t s;
    word_t w[16];
    int record;
    record = (index < int'(d.fields.state_count)) ? index : 0;
    for (int i = 0; i < 16; i++) w[i] = d.state_words[record][i];
    s = '0;
    s.cull = cull_e'((w[0][1:0] == 2'd3) ? 2'd0 : w[0][1:0]);
    s.front_negative = w[0][2];
    s.depth_enable = w[0][3];
    s.depth_func = compare_e'(w[0][6:4]);
    s.depth_write = w[0][7];
    s.stencil_enable = w[0][8];
    s.writes_depth = w[0][9];
    s.may_discard = w[0][10];
    for (int side = 0; side < 2; side++) begin
      stencil_state_t st;
      word_t ops, masks;
      ops = w[1+2*side];
      masks = w[2+2*side];
      st.func = compare_e'(ops[2:0]);
      st.fail_op = stencil_op_e'(ops[5:3]);
      st.depth_fail_op = stencil_op_e'(ops[8:6]);
      st.pass_op = stencil_op_e'(ops[11:9]);
      st.reference = ops[23:16];
      st.read_mask = masks[7:0];
      st.write_mask = masks[15:8];
      if (side == 0) s.front = st;
      else s.back = st;
    end
    for (int t = 0; t < 4; t++) begin
      word_t b;
      b = w[5+t];
      s.blend[t].enable = b[0];
      s.blend[t].src_color = blend_factor_e'((b[4:1] == 15) ? 0 : b[4:1]);
      s.blend[t].dst_color = blend_factor_e'((b[8:5] == 15) ? 0 : b[8:5]);
      s.blend[t].color_equation = blend_equation_e'((b[11:9] > 4) ? 0 : b[11:9]);
      s.blend[t].src_alpha = blend_factor_e'((b[15:12] == 15) ? 0 : b[15:12]);
      s.blend[t].dst_alpha = blend_factor_e'((b[19:16] == 15) ? 0 : b[19:16]);
      s.blend[t].alpha_equation = blend_equation_e'((b[22:20] > 4) ? 0 : b[22:20]);
      s.blend[t].write_mask = b[27:24];
    end
    for (int i = 0; i < 4; i++) s.blend_constant[i] = w[9+i];
    return s;
  endfunction

  // Software writes a descriptor and its state table, then advances the tail
  function automatic void write_descriptor(int unsigned slot);
    ring_desc_t d;
    int broken;
    broken = (pick(0, 99) < 30) ? pick(0, RULES - 1) : -1;
    d = make_desc(descs.size(), broken);
    if (broken >= 0) rule_hits[broken]++;
    for (int beat = 0; beat < 8; beat++) begin
      logic [255:0] word;
      for (int i = 0; i < 8; i++) word[32*i+:32] = d.words[8*beat+i];
      memory[longint'((ring_base+addr_t'(256*slot)+addr_t'(32*beat))>>5)] = word;
    end
    for (int r = 0; r < int'(d.fields.state_count); r++) begin
      for (int half = 0; half < 2; half++) begin
        logic [255:0] word;
        for (int i = 0; i < 8; i++) word[32*i+:32] = d.state_words[r][8*half+i];
        memory[longint'((d.fields.state_base+addr_t'(64*r+32*half))>>5)] = word;
      end
    end
    descs.push_back(d);
  endfunction

  function automatic void clear_test_state();
    descs.delete();
    reads.delete();
    memory.delete();
    next_outcome = 0;
    written = 0;
    drop_pending = 1'b0;
    bin_end_due = -1;
    bin_done_due = -1;
    for (int c = 0; c < PASS_COPIES; c++) begin
      stored_due[c] = -1;
      for (int k = 0; k < 2; k++) for (int i = 0; i < STATES; i++) seen_count[c][k][i] = 0;
    end
  endfunction

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  // Memory, binning and rendering models, and the checks
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    bin_valid_q <= bin_valid;
    bin_drop_q <= bin_drop;
    rnd_valid_q <= rnd_valid;
    head_q <= ring_head;
    stored_q <= pass_stored_valid;
    stored_copy_q <= pass_stored;
    enable_q <= enable;
    req_valid_q <= req_valid;
    bin_pass_end <= 1'b0;
    bin_done <= 1'b0;
    pass_stored_valid <= 1'b0;

    if (!i_rst_n) begin
      clear_test_state();
      req_ready  <= 1'b0;
      data_valid <= 1'b0;
      if (reset_cycles_left > 1) begin
        reset_cycles_left <= reset_cycles_left - 1;
      end else if (reset_cycles_left == 1) begin
        // Leave reset with descriptors waiting, so the first clock starts a fetch
        reset_cycles_left <= 0;
        for (int i = 0; i < 2; i++) write_descriptor(i);
        written = 2;
        ring_tail <= 16'd2;
        enable <= 1'b1;
        i_rst_n <= 1'b1;
        check_first_fetch <= 1'b1;
      end
    end else begin
      if (check_first_fetch && cycle_since_reset == 1) begin
        check_first_fetch <= 1'b0;
        if (!req_valid) fail("no descriptor request in the second clock after reset");
      end

      if (events.abort_done) abort_dones++;

      // Software fills the ring
      if (software_on && written < total_descs && ((32'(ring_tail) + 1) % 32'(ring_size)) != 32'(ring_head)
          && pick(
              0, 99
          ) < 20) begin
        write_descriptor(32'(ring_tail));
        written++;
        ring_tail <= 16'((32'(ring_tail) + 1) % 32'(ring_size));
      end

      // Memory: requests with backpressure, data in order with random latency and gaps
      if (req_valid && req_ready) begin
        read_t r;
        if (32'(req.addr[7:5]) + 32'(req.beats_m1) > 7)
          fail($sformatf("request %h+%0d crosses 256 bytes", req.addr, req.beats_m1));
        r.addr  = req.addr;
        r.beats = 32'(req.beats_m1) + 1;
        r.beat  = 0;
        r.due   = cycle + longint'(pick(5, latency_max));
        reads.push_back(r);
        if (req.addr >= ring_base && req.addr < ring_base + addr_t'(256) * addr_t'(ring_size)) begin
          if (req.addr != ring_base + addr_t'(256) * addr_t'(ring_head) || req.beats_m1 != 3'd7)
            fail($sformatf("descriptor read %h+%0d with head %0d", req.addr, req.beats_m1, ring_head
                 ));
          fetch_started = cycle;
        end
        if (!memory.exists(longint'(req.addr >> 5)))
          fail($sformatf("read of unwritten address %h", req.addr));
      end
      req_ready <= (pick(0, 99) < 70);
      if (data_valid && data_ready) begin
        reads[0].beat++;
        if (reads[0].beat == reads[0].beats) void'(reads.pop_front());
      end
      if (data_valid && !data_ready) begin
        // Hold the beat until taken
      end else if (reads.size() != 0 && reads[0].due <= cycle && pick(
              0, 99
          ) >= data_gap_percent) begin
        addr_t addr;
        addr = reads[0].addr + addr_t'(32 * reads[0].beat);
        data_valid <= 1'b1;
        data.data  <= memory.exists(longint'(addr >> 5)) ? memory[longint'(addr>>5)] : '0;
        data.last  <= (reads[0].beat + 1 == reads[0].beats);
        data.error <= 1'b0;
      end else begin
        data_valid <= 1'b0;
      end

      // State writes land in a free copy, once per copy side and index
      if (state_write_valid) begin
        copy_t c;
        c = state_write.copy;
        if (rnd_valid[c]) fail($sformatf("state write to copy %0d while it is in use", c));
        seen_state[c][state_write.bin_copy][state_write.index] = state_write.state;
        seen_count[c][state_write.bin_copy][state_write.index]++;
      end

      // Outcome of each descriptor, in ring order
      if (events.desc_error) begin
        if (next_outcome >= descs.size()) fail("descriptor error with no descriptor written");
        else if (!descs[next_outcome].reject)
          fail($sformatf(
               "descriptor %0d rejected, expected accepted: %p",
               next_outcome,
               descs[next_outcome].fields
               ));
        else begin
          rejected++;
          drop_pending = 1'b1;
        end
        next_outcome++;
      end
      if (bin_drop && !bin_drop_q) begin
        if (!drop_pending) fail("stream dropped without a rejected descriptor");
        drop_pending = 1'b0;
        bin_end_due  = cycle + longint'(pick(1, bin_latency_max));
        bin_done_due = -1;
      end
      if (bin_valid && !bin_valid_q) begin
        copy_t c;
        c = bin_copy;
        if (drop_pending) fail("binning started while a rejected descriptor waits for its drop");
        if (next_outcome >= descs.size()) begin
          fail("pass started with no descriptor written");
        end else if (descs[next_outcome].reject) begin
          fail($sformatf(
               "descriptor %0d (rule %0d) accepted, expected rejected",
               next_outcome,
               descs[next_outcome].broken_rule
               ));
        end else begin
          ring_desc_t d;
          d = descs[next_outcome];
          accepted++;
          if (!rnd_valid[c] || rnd_valid_q[c])
            fail("rendering copy not raised with the binning pass");
          if (rnd_pass[c].desc != d.fields)
            fail($sformatf("descriptor %0d fields differ", next_outcome));
          if (rnd_pass[c].derived != d.derived)
            fail($sformatf(
                 "descriptor %0d derived values differ: %p vs expected %p",
                 next_outcome,
                 rnd_pass[c].derived,
                 d.derived
                 ));
          if (bin_pass != rnd_pass[c]) fail("binning pass differs from its rendering copy");
          for (int k = 0; k < 2; k++) begin
            for (int i = 0; i < STATES; i++) begin
              if (seen_count[c][k][i] != 1)
                fail(
                    $sformatf(
                    "state %0d of copy %0d side %0d written %0d times", i, c, k, seen_count[c][k][i]
                    ));
              else if (seen_state[c][k][i] != reference_state(d, i))
                fail($sformatf("state %0d of descriptor %0d differs", i, next_outcome));
              seen_count[c][k][i] = 0;
            end
          end
          copy_pass[c] = next_outcome;
          bin_end_due = cycle + longint'(pick(1, bin_latency_max));
          bin_done_due = cycle + longint'(pick(1, 2 * bin_latency_max));
          stored_due[c] = ((bin_end_due > bin_done_due) ? bin_end_due : bin_done_due)
              + longint'(pick(1, render_latency_max));
          fetch_cycles += cycle - fetch_started;
          fetch_count++;
        end
        next_outcome++;
      end
      if (ring_head != head_q && !(events.desc_error || (bin_valid && !bin_valid_q)))
        fail("ring head moved without a descriptor outcome");
      if ((events.desc_error || (bin_valid && !bin_valid_q))
          && 32'(ring_head) != (32'(head_q) + 1) % 32'(ring_size))
        fail($sformatf("ring head %0d after %0d", ring_head, head_q));

      // Binning and rendering units finish their work
      if (bin_end_due == cycle) bin_pass_end <= 1'b1;
      if (bin_done_due == cycle) bin_done <= 1'b1;
      begin
        bit taken;
        taken = 1'b0;
        for (int c = 0; c < PASS_COPIES; c++) begin
          if (stored_due[c] >= 0 && stored_due[c] <= cycle) begin
            if (!taken) begin
              pass_stored_valid <= 1'b1;
              pass_stored <= copy_t'(c);
              stored_due[c] = -1;
              taken = 1'b1;
            end else begin
              stored_due[c] = cycle + 1;
            end
          end
        end
      end

      // Pass done follows each stored pass
      if (stored_q) begin
        if (!events.pass_done) fail("no pass done after a stored pass");
        else if (last_pass_id != descs[copy_pass[stored_copy_q]].fields.pass_id)
          fail("wrong last pass id");
        else done_passes++;
        if (rnd_valid[stored_copy_q]) fail("rendering copy still valid after its pass was stored");
      end else if (events.pass_done) begin
        fail("pass done without a stored pass");
      end

      // Status follows the pass state
      if (status[1] != (bin_valid || bin_drop) || status[2] != (|rnd_valid)
          || status[0] != (status[1] || status[2] || status[4]) || status[3])
        fail($sformatf("status %b", status));
      if (bin_valid && (|rnd_valid) && (rnd_valid != (PASS_COPIES'(1) << bin_copy)))
        overlap_cycles++;

      // No fetch starts while disabled
      if (req_valid && !req_valid_q && req.beats_m1 == 3'd7 && req.addr == ring_base + addr_t'(256) * addr_t'(ring_head)
          && !enable_q)
        fail("descriptor fetch started while disabled");
    end
  end

  // Outputs stay low after a clock edge in reset
  bit reset_edge_seen;
  longint cycle_since_reset;

  always @(posedge i_clk) begin
    reset_edge_seen   <= !i_rst_n;
    cycle_since_reset <= i_rst_n ? cycle_since_reset + 1 : 0;
  end

  always @(negedge i_clk) begin
    if (!i_rst_n && reset_edge_seen) begin
      if (|{req_valid, data_ready, bin_valid, bin_drop, rnd_valid, state_write_valid, events})
        fail("a valid output is high in reset");
    end
  end

  task automatic run_cycles(int unsigned count);
    repeat (count) @(posedge i_clk);
  endtask

  task automatic wait_idle(int unsigned limit);
    for (int i = 0; i < limit; i++) begin
      if (next_outcome == written && status == 5'd0 && !drop_pending) break;
      run_cycles(1);
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "cmdq";
    if (!$value$plusargs("descriptors=%d", total_descs)) total_descs = 120;
    if (!$value$plusargs("bin_latency=%d", bin_latency_max)) bin_latency_max = 300;
    if (!$value$plusargs("render_latency=%d", render_latency_max)) render_latency_max = 1500;
    if (!$value$plusargs("latency=%d", latency_max)) latency_max = 120;
    seed = seed_hash(seed_name);
    void'($urandom(seed));
    $display("cmdq test: seed %s (%0d), %0d descriptors", seed_name, seed, total_descs);

    data_gap_percent = 20;
    accepted = 0;
    rejected = 0;
    done_passes = 0;
    overlap_cycles = 0;
    fetch_cycles = 0;
    fetch_count = 0;
    fetch_started = 0;
    abort_dones = 0;
    foreach (rule_hits[i]) rule_hits[i] = 0;
    cycle = 0;
    failures = 0;
    software_on = 1'b0;
    enable = 1'b0;
    abort = 1'b0;
    ring_base = addr_t'({$urandom, $urandom}) & 40'h0F_FFFF_FF00;
    ring_size = 16'(pick(3, 9));
    ring_tail = '0;
    bin_pass_end = 1'b0;
    bin_done = 1'b0;
    pass_stored_valid = 1'b0;
    pass_stored = '0;
    i_rst_n = 1'b0;
    reset_cycles_left = 4;
    $display("ring at %h with %0d entries", ring_base, ring_size);

    // Phase 1: random descriptors, then a reset in the middle of a pass
    wait (i_rst_n === 1'b1);
    software_on = 1'b1;
    for (int i = 0; i < 200000 && next_outcome < total_descs / 2; i++) run_cycles(1);
    $display("cycle %0d: %0d accepted, %0d rejected, %0d passes done", cycle, accepted, rejected,
             done_passes);
    wait (bin_valid === 1'b1 || bin_drop === 1'b1);
    run_cycles(pick(1, 50));
    $display("cycle %0d: reset in the middle of traffic", cycle);
    i_rst_n = 1'b0;
    reset_cycles_left = 5;
    wait (i_rst_n === 1'b1);
    $display("cycle %0d: out of reset", cycle);

    // Phase 2: more descriptors with ENABLE toggled, then drain
    for (int i = 0; i < 400000 && written < total_descs; i++) begin
      run_cycles(1);
      if (pick(0, 2999) == 0) begin
        enable = 1'b0;
        run_cycles(pick(50, 400));
        enable = 1'b1;
      end
    end
    wait_idle(200000);
    $display("cycle %0d: %0d accepted, %0d rejected, %0d passes done", cycle, accepted, rejected,
             done_passes);
    if (next_outcome != written || status != 5'd0)
      fail($sformatf("not idle: %0d of %0d descriptors, status %b", next_outcome, written, status));

    // An abort while idle completes at once
    @(negedge i_clk);
    abort = 1'b1;
    @(negedge i_clk);
    abort = 1'b0;
    run_cycles(3);
    if (abort_dones != 1)
      fail($sformatf("%0d abort done events after one abort while idle", abort_dones));

    $display(
        "figures: %0d descriptors accepted, %0d rejected, %0d passes done, ring of %0d entries",
        accepted, rejected, done_passes, ring_size);
    $display("  rules broken: %p", rule_hits);
    $display(
        "  mean fetch time %0.1f cycles from descriptor request to binning start, %0d cycles with a pass binning while another renders",
        (fetch_count != 0) ? real'(fetch_cycles) / real'(fetch_count) : 0.0, overlap_cycles);
    if (overlap_cycles == 0) fail("no pass was binned while another rendered");
    if (accepted == 0 || rejected == 0) fail("test did not see both outcomes");

    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", failures);
      $fatal(1);
    end
  end

endmodule
