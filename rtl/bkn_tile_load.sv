// Tile load

module bkn_tile_load
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
  import bkn_resolve_store_pkg::*;
#(
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS,
    parameter int unsigned BURST_DEPTH = 16
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic          [    PASS_COPIES-1:0] i_rnd_valid,
    input  pass_t         [    PASS_COPIES-1:0] i_rnd_pass,
    input  logic                                i_prep_valid,
    output logic                                o_prep_ready,
    input  tile_job_t                           i_prep,
    output logic                                o_load_rd_req_valid,
    input  logic                                i_load_rd_req_ready,
    output mem_req_t                            o_load_rd_req,
    input  logic                                i_load_rd_data_valid,
    output logic                                o_load_rd_data_ready,
    input  mem_rdata_t                          i_load_rd_data,
    output logic          [          LANES-1:0] o_load_color_wr_en,
    input  logic          [          LANES-1:0] i_load_color_wr_grant,
    output color_addr_t   [          LANES-1:0] o_load_color_wr_addr,
    output ram_word_t     [          LANES-1:0] o_load_color_wr_data,
    output word_mask_t    [          LANES-1:0] o_load_color_wr_mask,
    output logic          [          LANES-1:0] o_load_depth_wr_en,
    input  logic          [          LANES-1:0] i_load_depth_wr_grant,
    output depth_addr_t   [          LANES-1:0] o_load_depth_wr_addr,
    output ram_word_t     [          LANES-1:0] o_load_depth_wr_data,
    output word_mask_t    [          LANES-1:0] o_load_depth_wr_mask,
    output logic          [          LANES-1:0] o_load_stencil_wr_en,
    input  logic          [          LANES-1:0] i_load_stencil_wr_grant,
    output stencil_addr_t [          LANES-1:0] o_load_stencil_wr_addr,
    output ram_word_t     [          LANES-1:0] o_load_stencil_wr_data,
    output word_mask_t    [          LANES-1:0] o_load_stencil_wr_mask,
    output logic                                o_clear_valid,
    output tile_slot_t                          o_clear_slot,
    output tile_slot_t                          o_clear_zs_slot,
    output copy_t                               o_clear_copy,
    output logic          [TILE_SLOT_COUNT-1:0] o_slot_ready,
    output tile_job_t                           o_scratch_query,
    input  logic                                i_scratch_wait,
    input  logic                                i_slot_free_valid,
    input  tile_slot_t                          i_slot_free
);

  localparam int unsigned SLOT_WIDTH = $clog2(TILE_SLOT_COUNT);
  localparam int unsigned PAIR = 2;

  // A row burst waiting for its data
  typedef struct packed {
    shape_t     shape;
    tile_slot_t slot;
    logic       last;
  } record_t;

  // Placement of each rendering copy
  layout_t [PASS_COPIES-1:0] layout_r;

  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      layout_r[copy] <= layout_of(i_rnd_pass[copy]);
    end
  end

  // Job being turned into requests: the clear first, then each loaded surface row by row
  logic                     job_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The job gives its copy, slot and tile position; the modes come from the pass
  tile_job_t                job_r;
  pass_t                    prep_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     clear_r;
  logic      [SURFACES-1:0] surfaces_r;
  logic      [         2:0] surface_r;
  logic      [         4:0] row_r;
  logic                     column_r;
  logic      [         5:0] rows_r;
  logic      [         1:0] sample_r;
  logic      [         1:0] last_sample;
  logic      [        23:0] scratch_units_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bursts take the addresses, formats and area of the pass, the rest comes with the placement
  pass_t                    job_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  layout_t                  job_layout;
  logic      [SURFACES-1:0] prep_surfaces;
  logic      [         5:0] prep_height;
  logic      [        12:0] prep_rows_left;
  logic                     generate_burst;
  logic                     generate_room;
  logic                     last_burst;
  logic      [         2:0] next_surface;

  assign prep_pass = i_rnd_pass[i_prep.copy];
  assign prep_height = (prep_pass.desc.tile_size == TILE_32X32) ? 6'd32 : 6'd16;
  assign prep_rows_left = prep_pass.desc.height - ((13'(i_prep.tile_y) << 4) << (prep_height == 6'd32));

  always_comb begin
    for (int target = 0; target < MAX_TARGETS; target++) begin
      prep_surfaces[target] = (2'(target) <= prep_pass.desc.targets_m1)
          && (prep_pass.desc.target[target].load || i_prep.loaded);
    end
    prep_surfaces[SURFACE_DEPTH] = (prep_pass.desc.depth_format != DEPTH_NONE)
        && (prep_pass.desc.depth_load || i_prep.loaded);
  end

  assign o_prep_ready = i_rst_n && !job_valid_r;
  assign job_pass = i_rnd_pass[job_r.copy];
  assign job_layout = layout_r[job_r.copy];
  assign next_surface = first_surface(surfaces_r, surface_r + 3'd1);
  assign last_sample = job_r.loaded ? 2'((3'd1 << job_layout.samples_log2) - 3'd1) : 2'd0;
  // A blocked surface is read in granules: rows of a block column, the block columns of a tile
  // 32 pixels wide one after the other
  logic       job_blocked;
  logic       job_two_columns;
  logic [5:0] job_next_row;
  logic       job_row_next;

  assign job_blocked = !job_r.loaded && surface_blocked(job_pass, surface_r);
  assign job_two_columns = job_blocked && (job_layout.tile_width_log2 == 3'd5)
      && (job_pass.desc.width - (13'(job_r.tile_x) << 5) > 13'd16);
  assign job_next_row = 6'(row_r) + (!job_blocked ? 6'd1 : (surface_narrow(job_pass, surface_r) ? 6'd4 : 6'd2));
  assign job_row_next = job_two_columns && !column_r;
  assign last_burst = !job_row_next && (job_next_row >= rows_r) && (sample_r == last_sample)
      && (next_surface == 3'(SURFACES));

  // A load from scratch waits until the earlier segment's stores of its tile are acknowledged
  assign o_scratch_query = job_r;
  assign generate_burst = job_valid_r && !clear_r && (surface_r != 3'(SURFACES)) && generate_room
      && !(job_r.loaded && i_scratch_wait);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      clear_r <= 1'b0;
    end else if (i_prep_valid && o_prep_ready) begin
      job_valid_r <= 1'b1;
      clear_r <= 1'b1;
    end else if (clear_r) begin
      clear_r <= 1'b0;
      job_valid_r <= (surface_r != 3'(SURFACES));
    end else if (generate_burst && last_burst) begin
      job_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_prep_valid && o_prep_ready) begin
      job_r <= i_prep;
      surfaces_r <= prep_surfaces;
      surface_r <= first_surface(prep_surfaces, 3'd0);
      row_r <= '0;
      column_r <= 1'b0;
      sample_r <= '0;
      scratch_units_r <= scratch_units(i_prep.tile, prep_pass.derived.scratch_tile_stride);
      rows_r <= (prep_rows_left < 13'(prep_height)) ? 6'(prep_rows_left) : prep_height;
    end else if (generate_burst) begin
      column_r <= 1'b0;
      if (job_row_next) begin
        column_r <= 1'b1;
      end else if (job_next_row < rows_r) begin
        row_r <= 5'(job_next_row);
      end else if (sample_r != last_sample) begin
        row_r <= '0;
        sample_r <= sample_r + 2'd1;
      end else begin
        row_r <= '0;
        sample_r <= '0;
        surface_r <= next_surface;
      end
    end
  end

  assign o_clear_valid = clear_r;
  assign o_clear_slot  = job_r.slot;
  assign o_clear_zs_slot = job_r.zs_slot;
  assign o_clear_copy  = job_r.copy;

  // Shape and address of the burst
  burst_t  generate_data;
  record_t generate_record;

  always_comb begin
    generate_data = surface_burst(job_pass, job_layout, job_r, surface_r, row_r, sample_r, column_r,
                                  job_blocked, job_r.loaded,
                                  job_pass.desc.scratch_base + (addr_t'(scratch_units_r) << 8), rows_r);
    generate_record.shape = generate_data.shape;
    generate_record.slot = job_r.slot;
    generate_record.last = last_burst;
  end

  // Row address over two stages, as in the store
  logic                                 address_in_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The address stages take the row, pitch, offset and beat count of the burst
  burst_t                               address_burst_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 product_valid_r;
  logic     [                     35:0] product_low_r;
  logic     [                     35:0] product_high_r;
  addr_t                                product_offset_r;
  logic     [                      2:0] product_beats_r;
  logic                                 request_push_ready;
  mem_req_t                             request_push_data;
  logic     [                      2:0] request_count;
  logic                                 record_push_ready;
  logic     [$clog2(BURST_DEPTH+1)-1:0] record_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      address_in_r <= 1'b0;
      product_valid_r <= 1'b0;
    end else begin
      address_in_r <= generate_burst;
      product_valid_r <= address_in_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (generate_burst) address_burst_r <= generate_data;
    product_low_r <= 36'(address_burst_r.row_abs) * 36'(address_burst_r.pitch[11:0]);
    product_high_r <= 36'(address_burst_r.row_abs) * 36'(address_burst_r.pitch[23:12]);
    product_offset_r <= address_burst_r.offset;
    product_beats_r <= address_burst_r.shape.beats_m1;
  end

  assign request_push_data.addr = product_offset_r + addr_t'(product_low_r) + (addr_t'(product_high_r) << 12);
  assign request_push_data.beats_m1 = product_beats_r;

  bkn_fifo #(
      .WIDTH($bits(mem_req_t)),
      .DEPTH(4)
  ) u_requests (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(product_valid_r),
      .o_push_ready(request_push_ready),
      .i_push_data (request_push_data),
      .o_pop_valid (o_load_rd_req_valid),
      .i_pop_ready (i_load_rd_req_ready),
      .o_pop_data  (o_load_rd_req),
      .o_count     (request_count)
  );

  // Records wait in request order for their data
  logic    record_valid;
  record_t record;
  logic    record_pop;

  bkn_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(BURST_DEPTH)
  ) u_records (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(generate_burst),
      .o_push_ready(record_push_ready),
      .i_push_data (generate_record),
      .o_pop_valid (record_valid),
      .i_pop_ready (record_pop),
      .o_pop_data  (record),
      .o_count     (record_count)
  );

  assign generate_room = (32'(request_count) + 32'(address_in_r) + 32'(product_valid_r) < 4)
      && (32'(record_count) < BURST_DEPTH);

  // Take each returned beat into a register, so that no input reaches a tile buffer write port
  logic       beat_valid;
  logic       beat_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // A read error raises the bus error in the memory port and aborts the pass
  mem_rdata_t beat;
  /* verilator lint_on UNUSEDSIGNAL */

  bkn_skid #(
      .WIDTH($bits(mem_rdata_t))
  ) u_beat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_load_rd_data_valid),
      .o_ready(o_load_rd_data_ready),
      .i_data (i_load_rd_data),
      .o_valid(beat_valid),
      .i_ready(beat_ready),
      .o_data (beat)
  );

  // Data side: each beat is written to its two lanes, one word per lane and step
  logic                 data_valid;
  logic [     2:0]      beat_r;
  logic [PAIR-1:0][1:0] step_r;
  logic [     1:0]      steps;
  logic                 two_rams;
  logic                 lane_high;
  logic [PAIR-1:0]      write_free;
  logic [PAIR-1:0]      step_issue;
  logic [PAIR-1:0][1:0] step_next;
  logic                 beat_done;

  assign data_valid = i_rst_n && record_valid && beat_valid;
  assign steps = steps_of(record.shape);
  assign two_rams = (record.shape.kind == STORE_D32F);
  beat_place_t place;

  assign place = beat_place(record.shape, beat_r);
  assign lane_high = place.row[1];

  // Words, data and masks of one lane at its current step
  color_addr_t   [PAIR-1:0] color_addr;
  depth_addr_t   [PAIR-1:0] depth_addr;
  stencil_addr_t [PAIR-1:0] stencil_addr;
  ram_word_t     [PAIR-1:0] main_data;
  word_mask_t    [PAIR-1:0] main_mask;
  ram_word_t     [PAIR-1:0] stencil_data;
  word_mask_t    [PAIR-1:0] stencil_mask;

  always_comb begin
    logic [2:0] quad_row;
    logic       row;
    logic [8:0] first_pixel;
    quad_row = 3'(place.row >> 2);
    row = place.row[0];
    first_pixel = 9'(place.column) << ((record.shape.kind == STORE_NARROW) ? 3 : 2);
    for (int lane = 0; lane < PAIR; lane++) begin
      logic       step;
      logic [5:0] quad;
      logic [8:0] offset;
      logic [8:0] stencil_byte;
      step = step_r[lane][0];
      quad = lane_index(record.shape.tile_width_log2, place.column, quad_row);
      offset = word_offset(record.shape, place, step);
      stencil_byte = stencil_offset(record.shape, place);
      color_addr[lane] = record.shape.color_base + color_addr_t'(offset);
      depth_addr[lane] = record.shape.depth_base + depth_addr_t'(offset);
      stencil_addr[lane] = record.shape.stencil_base + stencil_addr_t'(stencil_byte >> 5);

      // Give every sample of a pixel the loaded value
      main_data[lane] = '0;
      main_mask[lane] = '0;
      stencil_data[lane] = '0;
      stencil_mask[lane] = '0;
      for (int pixel = 0; pixel < NARROW_SLOTS; pixel++) begin
        pixel_source_t source;
        logic          in_area;
        source = pixel_source(record.shape.kind, record.shape.samples_log2, row, place.column[0],
                              1'(lane), step, 3'(pixel));
        in_area = ((first_pixel + 9'(pixel)) < 9'(record.shape.width)) && (6'(place.row) < record.shape.rows);
        for (int sample = 0; sample < 4; sample ++) begin
          int unsigned slot;
          int unsigned position;
          slot = 32'(source.first) + sample;
          position = (((32'(quad) << 2) + 2 * 32'(row) + (pixel % 2)) << record.shape.samples_log2) + sample;
          if (source.valid && in_area && (sample < (1 << record.shape.samples_log2))
              && (!record.shape.unresolved || (2'(sample) == record.shape.sample))) begin
            case (record.shape.kind)
              STORE_WIDE: begin
                main_data[lane][64*(slot%WIDE_SLOTS)+:64] = beat.data[64*(pixel%WIDE_SLOTS)+:64];
                main_mask[lane][8*(slot%WIDE_SLOTS)+:8] = '1;
              end
              STORE_D32F: begin
                main_data[lane][32*(slot%NARROW_SLOTS)+:32] = beat.data[64*(pixel%WIDE_SLOTS)+:32];
                main_mask[lane][4*(slot%NARROW_SLOTS)+:4] = '1;
                stencil_data[lane][8*(position%WORD_BYTES)+:8] = beat.data[64*(pixel%WIDE_SLOTS)+32+:8];
                stencil_mask[lane][position%WORD_BYTES] = 1'b1;
              end
              default: begin
                main_data[lane][32*(slot%NARROW_SLOTS)+:32] = beat.data[32*pixel+:32];
                main_mask[lane][4*(slot%NARROW_SLOTS)+:4]   = '1;
              end
            endcase
          end
        end
      end
    end
  end

  // Write registers, one per lane of the pair. A step moves into its lane's register once the
  // word there has been granted. A step outside the render area writes nothing but still counts.
  typedef struct packed {
    logic          lane_high;
    logic          depth;
    color_addr_t   color_addr;
    depth_addr_t   depth_addr;
    ram_word_t     data;
    word_mask_t    mask;
    stencil_addr_t stencil_addr;
    ram_word_t     stencil_data;
    word_mask_t    stencil_mask;
  } write_t;

  logic   [PAIR-1:0] write_main_r;
  logic   [PAIR-1:0] write_stencil_r;
  write_t [PAIR-1:0] write_r;
  logic   [PAIR-1:0] main_granted;
  logic   [PAIR-1:0] stencil_granted;
  logic   [PAIR-1:0] write_busy_nxt;

  always_comb begin
    for (int lane = 0; lane < PAIR; lane++) begin
      logic [1:0] target_lane;
      target_lane = {write_r[lane].lane_high, 1'(lane)};
      main_granted[lane] = write_main_r[lane] && (write_r[lane].depth
          ? i_load_depth_wr_grant[target_lane] : i_load_color_wr_grant[target_lane]);
      stencil_granted[lane] = write_stencil_r[lane] && i_load_stencil_wr_grant[target_lane];
      write_free[lane] = (!write_main_r[lane] || main_granted[lane])
          && (!write_stencil_r[lane] || stencil_granted[lane]);
      step_issue[lane] = data_valid && (step_r[lane] != steps) && write_free[lane];
      step_next[lane] = step_r[lane] + 2'(step_issue[lane]);
      write_busy_nxt[lane] = step_issue[lane]
          ? ((main_mask[lane] != '0) || (two_rams && (stencil_mask[lane] != '0)))
          : ((write_main_r[lane] && !main_granted[lane]) || (write_stencil_r[lane] && !stencil_granted[lane]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_main_r <= '0;
      write_stencil_r <= '0;
    end else begin
      for (int lane = 0; lane < PAIR; lane++) begin
        if (step_issue[lane]) begin
          write_main_r[lane] <= (main_mask[lane] != '0);
          write_stencil_r[lane] <= two_rams && (stencil_mask[lane] != '0);
        end else begin
          if (main_granted[lane]) write_main_r[lane] <= 1'b0;
          if (stencil_granted[lane]) write_stencil_r[lane] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < PAIR; lane++) begin
      if (step_issue[lane]) begin
        write_r[lane] <= '{
            lane_high: lane_high,
            depth: record.shape.depth,
            color_addr: color_addr[lane],
            depth_addr: depth_addr[lane],
            data: main_data[lane],
            mask: main_mask[lane],
            stencil_addr: stencil_addr[lane],
            stencil_data: stencil_data[lane],
            stencil_mask: stencil_mask[lane]
        };
      end
    end
  end

  always_comb begin
    o_load_color_wr_en   = '0;
    o_load_depth_wr_en   = '0;
    o_load_stencil_wr_en = '0;
    for (int lane = 0; lane < PAIR; lane++) begin
      logic [1:0] target_lane;
      target_lane = {write_r[lane].lane_high, 1'(lane)};
      o_load_color_wr_en[target_lane] = write_main_r[lane] && !write_r[lane].depth;
      o_load_depth_wr_en[target_lane] = write_main_r[lane] && write_r[lane].depth;
      o_load_stencil_wr_en[target_lane] = write_stencil_r[lane];
    end
    for (int target_lane = 0; target_lane < LANES; target_lane++) begin
      int unsigned lane;
      lane = target_lane % PAIR;
      o_load_color_wr_addr[target_lane] = write_r[lane].color_addr;
      o_load_color_wr_data[target_lane] = write_r[lane].data;
      o_load_color_wr_mask[target_lane] = write_r[lane].mask;
      o_load_depth_wr_addr[target_lane] = write_r[lane].depth_addr;
      o_load_depth_wr_data[target_lane] = write_r[lane].data;
      o_load_depth_wr_mask[target_lane] = write_r[lane].mask;
      o_load_stencil_wr_addr[target_lane] = write_r[lane].stencil_addr;
      o_load_stencil_wr_data[target_lane] = write_r[lane].stencil_data;
      o_load_stencil_wr_mask[target_lane] = write_r[lane].stencil_mask;
    end
  end

  assign beat_done = data_valid && (step_next[0] == steps) && (step_next[1] == steps);
  assign beat_ready = beat_done;
  assign record_pop = beat_done && (beat_r == record.shape.beats_m1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      step_r <= '0;
    end else if (beat_done) begin
      beat_r <= record_pop ? 3'd0 : beat_r + 3'd1;
      step_r <= '0;
    end else if (data_valid) begin
      step_r <= step_next;
    end
  end

  // Hold a loaded slot's ready until the words of its last beat have left the write registers.
  // Each lane holds at most one word, so the slot waits only for the words there at its last beat.
  logic            ready_wait_r;
  tile_slot_t      ready_wait_slot_r;
  logic [PAIR-1:0] ready_fence_r;
  logic            ready_release;

  assign ready_release = ready_wait_r && ((ready_fence_r & ~write_free) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_wait_r <= 1'b0;
      ready_fence_r <= '0;
    end else if (record_pop && record.last) begin
      ready_wait_r <= 1'b1;
      ready_fence_r <= write_busy_nxt;
    end else begin
      ready_wait_r <= ready_wait_r && !ready_release;
      ready_fence_r <= ready_fence_r & ~write_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (record_pop && record.last) ready_wait_slot_r <= record.slot;
  end

  // Slots become ready after their clear, or after the last words of their last burst
  logic [TILE_SLOT_COUNT-1:0] ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
        if (i_slot_free_valid && (i_slot_free[SLOT_WIDTH-1:0] == SLOT_WIDTH'(slot))) begin
          ready_r[slot] <= 1'b0;
        end else if (clear_r && (surface_r == 3'(SURFACES)) && (job_r.slot[SLOT_WIDTH-1:0] == SLOT_WIDTH'(slot))) begin
          ready_r[slot] <= 1'b1;
        end else if (ready_release && (ready_wait_slot_r[SLOT_WIDTH-1:0] == SLOT_WIDTH'(slot))) begin
          ready_r[slot] <= 1'b1;
        end
      end
    end
  end

  assign o_slot_ready = ready_r;

`ifdef BKN_ASSERT
  a_prep_copy_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prep_valid && o_prep_ready |-> i_rnd_valid[i_prep.copy]);

  a_prep_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prep_valid && o_prep_ready |-> !ready_r[i_prep.slot[SLOT_WIDTH-1:0]]);

  a_request_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) product_valid_r |-> request_push_ready);

  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) generate_burst |-> record_push_ready);

  a_data_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid |-> record_valid);

  a_burst_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_done |-> (beat.last == (beat_r == record.shape.beats_m1)));

  // A slot's last burst ends only after the words of the slot before it have landed
  a_ready_wait_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_pop && record.last |-> !ready_wait_r || ready_release);

  // A word waits in its register until the tile buffer takes it
  for (genvar lane = 0; lane < PAIR; lane++) begin : g_check
    a_write_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_main_r[lane] && !main_granted[lane] |=> write_main_r[lane] && $stable(write_r[lane]));
  end
`endif

endmodule
