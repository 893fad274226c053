// Command queue

module bkn_cmdq
  import bkn_pkg::*;
  import bkn_cmdq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ring registers
    input  logic         i_enable,
    input  abort_t       i_abort,
    input  addr_t        i_ring_base,
    input  logic  [15:0] i_ring_size,
    input  logic  [15:0] i_ring_tail,
    output logic  [15:0] o_ring_head,
    output logic  [ 1:0] o_abort_cancelled,
    output logic         o_fetch_quiet,

    // Events and status to the register block
    output status_events_t        o_events,
    output logic           [ 4:0] o_status,
    output logic           [31:0] o_last_pass_id,

    // Read client cmd
    output logic       o_cmd_rd_req_valid,
    input  logic       i_cmd_rd_req_ready,
    output mem_req_t   o_cmd_rd_req,
    input  logic       i_cmd_rd_data_valid,
    output logic       o_cmd_rd_data_ready,
    input  mem_rdata_t i_cmd_rd_data,

    // Pass state
    output logic                           o_bin_valid,
    output copy_t                          o_bin_copy,
    output pass_t                          o_bin_pass,
    output logic                           o_bin_drop,
    output logic         [PASS_COPIES-1:0] o_rnd_valid,
    output pass_t        [PASS_COPIES-1:0] o_rnd_pass,
    output logic                           o_state_write_valid,
    output state_write_t                   o_state_write,

    // Pass progress
    input logic  i_bin_pass_end,
    input logic  i_bin_done,
    input logic  i_pass_stored_valid,
    input copy_t i_pass_stored
);

  localparam int unsigned STATUS_BUSY_BIT = 0;
  localparam int unsigned STATUS_BINNING_BIT = 1;
  localparam int unsigned STATUS_RENDERING_BIT = 2;
  localparam int unsigned STATUS_FETCHING_BIT = 4;
  localparam int unsigned DESC_BEATS = DESC_BYTES / (AXI_DATA_WIDTH / 8);
  localparam int unsigned STATE_BEATS = STATE_RECORD_BYTES / (AXI_DATA_WIDTH / 8);

  typedef enum logic [3:0] {
    FETCH_IDLE,
    FETCH_DESC_REQ,
    FETCH_DESC_DATA,
    FETCH_CHECK,
    FETCH_DROP_WAIT,
    FETCH_BIN_WAIT,
    FETCH_STATES,
    FETCH_FILL,
    FETCH_CANCEL
  } fetch_e;

  typedef enum logic [2:0] {
    CHECK_DECODE,
    CHECK_SIZE,
    CHECK_DIVIDE,
    CHECK_AREA,
    CHECK_NEED,
    CHECK_DONE
  } check_e;

  // Sequencer state
  fetch_e fetch_r;
  check_e check_r;
  logic [15:0] head_r;
  copy_t copy_r;
  logic [2:0] desc_beat_r;
  logic [PASS_COPIES-1:0] rnd_valid_r;
  pass_t [PASS_COPIES-1:0] rnd_pass_r;

  // Binning slot
  logic bin_valid_r;
  logic bin_drop_r;
  copy_t bin_copy_r;
  logic bin_end_seen_r;
  logic bin_done_seen_r;
  logic bin_free;

  // Events
  logic pass_done_r;
  logic desc_error_r;
  word_t last_pass_id_r;

  // Abort bookkeeping
  logic [1:0] cancelled_r;
  logic [1:0] abort_cancelled_r;
  logic [5:0] cmd_pending_r;
  logic state_stop_r;

  logic [15:0] head_next;
  logic busy;
  logic fetch_start;
  copy_t free_copy;
  logic copy_free;

  assign head_next = (head_r + 16'd1 >= i_ring_size) ? 16'd0 : head_r + 16'd1;
  assign busy = (fetch_r != FETCH_IDLE) || bin_valid_r || bin_drop_r || (|rnd_valid_r);
  assign bin_free = !bin_valid_r && !bin_drop_r;

  // Pick the lower free rendering copy
  always_comb begin
    copy_free = 1'b0;
    free_copy = '0;
    for (int i = PASS_COPIES - 1; i >= 0; i--) begin
      if (!rnd_valid_r[i] && !(bin_valid_r && (bin_copy_r == copy_t'(i)))) begin
        copy_free = 1'b1;
        free_copy = copy_t'(i);
      end
    end
  end

  assign fetch_start = (fetch_r == FETCH_IDLE) && i_enable && (head_r != i_ring_tail) && copy_free
      && !i_abort.cancel && !i_abort.clear;

  // Descriptor under check
  desc_t desc;
  assign desc = rnd_pass_r[copy_r].desc;

  // Check intermediates
  logic [2:0] width_log2_r;
  logic [2:0] height_log2_r;
  logic [3:0] footprint_log2_r;
  logic [TILE_COORD_WIDTH:0] tiles_x_r;
  logic [TILE_COORD_WIDTH:0] tiles_y_r;
  logic [5:0] color_bytes_r;
  logic [3:0] ds_bytes_r;
  logic reject_r;
  logic [TILE_INDEX_WIDTH:0] tiles_r;
  logic [15:0] row_tiles_r;
  logic [16:0] color_footprint_r;
  logic [14:0] ds_footprint_r;
  logic [2:0] slots_log2_r;
  logic [2:0] zs_slots_log2_r;
  logic [8:0] divide_num_r;
  logic [7:0] divide_rem_r;
  logic [7:0] divide_quot_r;
  logic [3:0] divide_step_r;
  logic [TILE_COORD_WIDTH:0] strips_r;
  logic [15:0] last_row_tiles_r;
  logic [33:0] stride_product_r;
  logic [33:0] header_need_r;
  logic [33:0] scratch_need_r;
  logic [18:0] strip_stride_r;
  logic [17:0] scratch_stride_r;

  // Decode step
  logic [2:0] width_log2;
  logic [2:0] height_log2;
  logic [3:0] footprint_log2;
  logic [TILE_COORD_WIDTH:0] tiles_x;
  logic [TILE_COORD_WIDTH:0] tiles_y;
  logic [5:0] color_bytes;
  logic [3:0] ds_bytes;
  logic illegal;

  always_comb begin
    logic [PIXEL_COORD_WIDTH:0] clip_x1;
    logic [PIXEL_COORD_WIDTH:0] clip_y1;
    logic [15:0] row_bytes;
    logic [12:0] blocked_width;
    width_log2 = (desc.tile_size == TILE_16X16) ? 3'd4 : 3'd5;
    height_log2 = (desc.tile_size == TILE_32X32) ? 3'd5 : 3'd4;
    footprint_log2 = 4'(width_log2) + 4'(height_log2) + 4'(desc.samples);
    tiles_x = (TILE_COORD_WIDTH + 1)'((desc.width + ((13'd1 << width_log2) - 13'd1)) >> width_log2);
    tiles_y = (TILE_COORD_WIDTH + 1)'((desc.height + ((13'd1 << height_log2) - 13'd1)) >> height_log2);
    case (desc.depth_format)
      DEPTH_D24S8: ds_bytes = 4'd4;
      DEPTH_D32F_S8: ds_bytes = 4'd8;
      default: ds_bytes = 4'd0;
    endcase

    // Encodings and sizes
    illegal = (desc.tile_size == 2'd3) || (desc.samples == 2'd3) || (desc.depth_format == 2'd3)
        || (desc.tile_order == 2'd3) || (desc.strip_mode && (desc.strip_rows == '0));

    // Scissor after clipping to the render area
    clip_x1 = (desc.scissor_x1 < desc.width) ? desc.scissor_x1 : desc.width;
    clip_y1 = (desc.scissor_y1 < desc.height) ? desc.scissor_y1 : desc.height;
    illegal = illegal || (desc.scissor_x0 >= clip_x1) || (desc.scissor_y0 >= clip_y1);

    // Alignment of the addresses and pitches, and the pool size
    blocked_width = (desc.width + 13'd15) & ~13'd15;
    illegal = illegal || (desc.state_base[5:0] != '0) || (desc.pool_base[8:0] != '0)
        || (desc.header_base[7:0] != '0) || (desc.scratch_base[7:0] != '0)
        || (desc.pool_bytes[8:0] != '0) || (desc.pool_bytes < 32'd8192);
    if (ds_bytes != '0) begin
      row_bytes = 16'((desc.depth_layout == LAYOUT_BLOCKED) ? blocked_width : desc.width)
          << ((ds_bytes == 4'd8) ? 3 : 2);
      illegal = illegal || (desc.depth_base[7:0] != '0) || (desc.depth_pitch[7:0] != '0)
          || (desc.depth_pitch < 24'(row_bytes));
    end

    // Colour targets in use
    color_bytes = '0;
    for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
      if (2'(t) <= desc.targets_m1) begin
        color_bytes = color_bytes + 6'(format_bytes(desc.target[t].format));
        row_bytes = 16'((desc.target[t].layout == LAYOUT_BLOCKED) ? blocked_width : desc.width)
            << ((desc.target[t].format == FORMAT_RGBA16F) ? 3 : 2);
        illegal = illegal || (desc.target[t].base[7:0] != '0) || (desc.target[t].pitch[7:0] != '0)
            || (desc.target[t].pitch < 24'(row_bytes));
      end
    end
  end

  // Sizes of the pass
  // verilator lint_off UNUSEDSIGNAL
  // The grid is at most 128 x 128 tiles, so the top bit of the product is always 0.
  logic [15:0] tiles_product;
  // verilator lint_on UNUSEDSIGNAL
  logic [17:0] color_footprint;
  logic [15:0] ds_footprint;
  logic [ 2:0] color_slots_log2;
  logic [ 2:0] ds_slots_log2;

  always_comb begin
    tiles_product = tiles_x_r * tiles_y_r;
    color_footprint = 18'(color_bytes_r) << footprint_log2_r;
    ds_footprint = 16'(ds_bytes_r) << footprint_log2_r;
    if (color_footprint <= 18'd4096) color_slots_log2 = 3'd4;
    else if (color_footprint <= 18'd8192) color_slots_log2 = 3'd3;
    else if (color_footprint <= 18'd16384) color_slots_log2 = 3'd2;
    else if (color_footprint <= 18'd32768) color_slots_log2 = 3'd1;
    else color_slots_log2 = 3'd0;
    if (ds_footprint <= 16'd1024) ds_slots_log2 = 3'd4;
    else if (ds_footprint <= 16'd2048) ds_slots_log2 = 3'd3;
    else if (ds_footprint <= 16'd4096) ds_slots_log2 = 3'd2;
    else if (ds_footprint <= 16'd8192) ds_slots_log2 = 3'd1;
    else ds_slots_log2 = 3'd0;
  end

  // Strip count by restoring division, one quotient bit per clock
  logic [8:0] divide_shifted;
  logic [8:0] divide_rows;
  logic divide_fits;

  assign divide_shifted = {divide_rem_r, divide_num_r[divide_step_r]};

  // The quotient of (tiles_y + strip_rows - 1) / strip_rows counts the strips, and its remainder
  // plus one the tile rows of the last strip.
  assign divide_rows = {1'b0, desc.strip_rows};
  assign divide_fits = (divide_shifted >= divide_rows);

  // Memory needs of the header and scratch areas
  logic [TILE_COORD_WIDTH:0] strips;
  logic [18:0] strip_stride;
  logic [5:0] tile_bytes;
  logic [21:0] scratch_units;

  always_comb begin
    strips = desc.strip_mode ? divide_quot_r : (TILE_COORD_WIDTH + 1)'(1);
    strip_stride = ((19'd32 + (19'(row_tiles_r) << 3) + 19'd255) >> 8) << 8;
    tile_bytes = color_bytes_r + 6'(ds_bytes_r);
    scratch_units = 22'(tiles_r) * 22'(tile_bytes);
  end

  // Requests of the state table
  addr_t state_addr_r;
  logic [7:0] state_req_left_r;
  logic [7:0] state_beat_r;
  logic [7:0] state_beats;
  logic [3:0] state_room;
  logic [3:0] state_req_beats;
  axi_data_t record_low_r;
  state_t state0_r;
  logic pending_r;
  state_t pending_state_r;
  state_id_t pending_index_r;
  logic [6:0] fill_index_r;
  logic fill_rendering_r;

  assign state_beats = 8'(desc.state_count) * 8'(STATE_BEATS);
  assign state_room = 4'd8 - 4'(state_addr_r[7:5]);
  assign state_req_beats = (state_req_left_r < 8'(state_room)) ? state_req_left_r[3:0] : state_room;

  // Form the descriptor address a clock ahead. A fetch leaves the idle state one clock after the
  // head moves, and the ring base is written only while the queue is off.
  addr_t desc_addr_r;

  always_ff @(posedge i_clk) begin
    desc_addr_r <= i_ring_base + addr_t'({head_r, 8'd0});
  end

  always_comb begin
    o_cmd_rd_req_valid = 1'b0;
    o_cmd_rd_req.addr = desc_addr_r;
    o_cmd_rd_req.beats_m1 = 3'(DESC_BEATS - 1);
    if (fetch_r == FETCH_DESC_REQ) begin
      o_cmd_rd_req_valid = 1'b1;
    end else if (fetch_r == FETCH_STATES) begin
      o_cmd_rd_req_valid = (state_req_left_r != '0) && !state_stop_r;
      o_cmd_rd_req.addr = state_addr_r;
      o_cmd_rd_req.beats_m1 = 3'(state_req_beats - 4'd1);
    end
  end

  assign o_cmd_rd_data_ready = (fetch_r == FETCH_DESC_DATA) || (fetch_r == FETCH_STATES)
      || (fetch_r == FETCH_CANCEL);

  logic data_beat;
  logic req_taken;
  assign data_beat = i_cmd_rd_data_valid && o_cmd_rd_data_ready;
  assign req_taken = o_cmd_rd_req_valid && i_cmd_rd_req_ready;

  // State writes, for the binning copy and then for the rendering copy
  logic state_write_valid_r;
  state_write_t state_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r <= FETCH_IDLE;
      check_r <= CHECK_DECODE;
      head_r <= '0;
      copy_r <= '0;
      desc_beat_r <= '0;
      rnd_valid_r <= '0;
      bin_valid_r <= 1'b0;
      bin_drop_r <= 1'b0;
      bin_copy_r <= '0;
      bin_end_seen_r <= 1'b0;
      bin_done_seen_r <= 1'b0;
      pass_done_r <= 1'b0;
      desc_error_r <= 1'b0;
      last_pass_id_r <= '0;
      cancelled_r <= '0;
      abort_cancelled_r <= '0;
      cmd_pending_r <= '0;
      state_stop_r <= 1'b0;
      state_req_left_r <= '0;
      state_beat_r <= '0;
      pending_r <= 1'b0;
      state_write_valid_r <= 1'b0;
      fill_index_r <= '0;
      fill_rendering_r <= 1'b0;
    end else begin
      pass_done_r <= 1'b0;
      desc_error_r <= 1'b0;
      abort_cancelled_r <= '0;
      state_write_valid_r <= 1'b0;

      // Track descriptor and state beats still to come
      cmd_pending_r <= cmd_pending_r + (req_taken ? 6'(o_cmd_rd_req.beats_m1) + 6'd1 : 6'd0)
          - (data_beat ? 6'd1 : 6'd0);

      // Free a rendering copy when its pass is stored; a cancelled pass is not done
      if (i_pass_stored_valid && rnd_valid_r[i_pass_stored] && !i_abort.cancel && !i_abort.clear) begin
        rnd_valid_r[i_pass_stored] <= 1'b0;
        pass_done_r <= 1'b1;
        last_pass_id_r <= rnd_pass_r[i_pass_stored].desc.pass_id;
      end

      // Free the binning slot at the end of its stream and writes
      if (bin_valid_r || bin_drop_r) begin
        if (i_bin_pass_end) bin_end_seen_r <= 1'b1;
        if (i_bin_done) bin_done_seen_r <= 1'b1;
        if (bin_drop_r && (bin_end_seen_r || i_bin_pass_end)) begin
          bin_drop_r <= 1'b0;
        end
        if (bin_valid_r && (bin_end_seen_r || i_bin_pass_end) && (bin_done_seen_r || i_bin_done)) begin
          bin_valid_r <= 1'b0;
        end
      end

      case (fetch_r)
        FETCH_IDLE: begin
          if (fetch_start) begin
            copy_r  <= free_copy;
            fetch_r <= FETCH_DESC_REQ;
          end
        end

        FETCH_DESC_REQ: begin
          desc_beat_r <= '0;
          if (req_taken) fetch_r <= FETCH_DESC_DATA;
        end

        FETCH_DESC_DATA: begin
          if (data_beat && i_abort.cancel) begin
            desc_beat_r <= desc_beat_r + 3'd1;
            if (desc_beat_r == 3'(DESC_BEATS - 1)) fetch_r <= FETCH_CANCEL;
          end else if (data_beat) begin
            // Descriptor fields land in the copy being fetched
            rnd_pass_r[copy_r].desc <= parse_desc_beat(desc, desc_beat_r, i_cmd_rd_data.data);
            desc_beat_r <= desc_beat_r + 3'd1;
            if (desc_beat_r == 3'(DESC_BEATS - 1)) begin
              fetch_r <= FETCH_CHECK;
              check_r <= CHECK_DECODE;
            end
          end
        end

        FETCH_CHECK: begin
          if (i_abort.cancel) fetch_r <= FETCH_CANCEL;
          else case (check_r)
            CHECK_DECODE: begin
              width_log2_r <= width_log2;
              height_log2_r <= height_log2;
              footprint_log2_r <= footprint_log2;
              tiles_x_r <= tiles_x;
              tiles_y_r <= tiles_y;
              color_bytes_r <= color_bytes;
              ds_bytes_r <= ds_bytes;
              reject_r <= illegal;
              check_r <= CHECK_SIZE;
            end
            CHECK_SIZE: begin
              tiles_r <= tiles_product[TILE_INDEX_WIDTH:0];
              row_tiles_r <= tiles_x_r * desc.strip_rows;
              color_footprint_r <= color_footprint[16:0];
              ds_footprint_r <= ds_footprint[14:0];
              slots_log2_r <= color_slots_log2;
              zs_slots_log2_r <= ds_slots_log2;
              reject_r <= reject_r || (color_footprint > 18'(COLOR_BANK_BYTES))
                  || (ds_footprint > 16'(DS_BANK_BYTES));
              divide_num_r <= 9'(tiles_y_r) + 9'(desc.strip_rows) - 9'd1;
              divide_rem_r <= '0;
              divide_quot_r <= '0;
              divide_step_r <= 4'd8;
              check_r <= CHECK_DIVIDE;
            end
            CHECK_DIVIDE: begin
              divide_rem_r <= divide_fits ? 8'(divide_shifted - divide_rows) : divide_shifted[7:0];
              divide_quot_r <= {divide_quot_r[6:0], divide_fits};
              divide_step_r <= divide_step_r - 4'd1;
              strip_stride_r <= strip_stride;
              if (divide_step_r == '0) check_r <= CHECK_AREA;
            end
            CHECK_AREA: begin
              strips_r <= strips;
              last_row_tiles_r <= tiles_x_r * (16'(divide_rem_r) + 16'd1);
              stride_product_r <= 34'(strips - 8'd1) * 34'(strip_stride_r);
              scratch_need_r <= 34'(scratch_units) << footprint_log2_r;
              scratch_stride_r <= 18'(tile_bytes) << footprint_log2_r;
              check_r <= CHECK_NEED;
            end
            CHECK_NEED: begin
              header_need_r <= desc.strip_mode ?
                  stride_product_r + 34'd32 + (34'(last_row_tiles_r) << 3) : 34'd32 + (34'(tiles_r) << 3);
              check_r <= CHECK_DONE;
            end
            default: begin
              rnd_pass_r[copy_r].derived.tile_width <= 6'd1 << width_log2_r;
              rnd_pass_r[copy_r].derived.tile_height <= 6'd1 << height_log2_r;
              rnd_pass_r[copy_r].derived.tile_width_log2 <= width_log2_r;
              rnd_pass_r[copy_r].derived.tile_height_log2 <= height_log2_r;
              rnd_pass_r[copy_r].derived.tiles_x <= tiles_x_r;
              rnd_pass_r[copy_r].derived.tiles_y <= tiles_y_r;
              rnd_pass_r[copy_r].derived.tiles <= tiles_r;
              rnd_pass_r[copy_r].derived.strips <= strips_r;
              rnd_pass_r[copy_r].derived.color_footprint <= color_footprint_r;
              rnd_pass_r[copy_r].derived.ds_footprint <= ds_footprint_r;
              rnd_pass_r[copy_r].derived.slots_per_bank <= 5'd1 << slots_log2_r;
              rnd_pass_r[copy_r].derived.zs_slots_per_bank <= 5'd1 << zs_slots_log2_r;
              rnd_pass_r[copy_r].derived.tile_slot_stride <= 17'(COLOR_BANK_BYTES) >> slots_log2_r;
              rnd_pass_r[copy_r].derived.strip_header_stride <= desc.strip_mode ? 32'(strip_stride_r) : '0;
              rnd_pass_r[copy_r].derived.scratch_tile_stride <= 32'(scratch_stride_r);
              if (reject_r || (34'(desc.header_bytes) < header_need_r)
                  || (34'(desc.scratch_bytes) < scratch_need_r)) begin
                // Consume a rejected descriptor now and drop its stream once the slot is free
                desc_error_r <= 1'b1;
                head_r <= head_next;
                fetch_r <= FETCH_DROP_WAIT;
              end else begin
                fetch_r <= FETCH_BIN_WAIT;
              end
            end
          endcase
        end

        FETCH_DROP_WAIT: begin
          if (bin_free) begin
            bin_drop_r <= 1'b1;
            bin_end_seen_r <= 1'b0;
            bin_done_seen_r <= 1'b0;
            fetch_r <= FETCH_IDLE;
          end
        end

        FETCH_BIN_WAIT: begin
          if (i_abort.cancel) begin
            fetch_r <= FETCH_CANCEL;
          end else if (bin_free) begin
            state_addr_r <= desc.state_base;
            state_req_left_r <= state_beats;
            state_beat_r <= '0;
            fetch_r <= FETCH_STATES;
          end
        end

        FETCH_STATES: begin
          // Stop requesting state beats on cancel, but never withdraw a request already shown
          if (i_abort.cancel && (!o_cmd_rd_req_valid || req_taken)) begin
            state_stop_r <= 1'b1;
          end
          if (state_stop_r && (cmd_pending_r == '0)) begin
            state_stop_r <= 1'b0;
            fetch_r <= FETCH_CANCEL;
          end
          if (req_taken) begin
            state_addr_r <= state_addr_r + addr_t'({state_req_beats, 5'd0});
            state_req_left_r <= state_req_left_r - 8'(state_req_beats);
          end
          if (data_beat) begin
            state_beat_r <= state_beat_r + 8'd1;
          end
          if (data_beat && !state_beat_r[0]) begin
            record_low_r <= i_cmd_rd_data.data;
          end
          if (data_beat && state_beat_r[0]) begin
            state_t parsed;
            parsed = parse_state({i_cmd_rd_data.data, record_low_r});
            state_write_valid_r <= 1'b1;
            state_write_r.bin_copy <= 1'b1;
            state_write_r.copy <= copy_r;
            state_write_r.index <= state_id_t'(state_beat_r >> 1);
            state_write_r.state <= parsed;
            pending_r <= 1'b1;
            pending_state_r <= parsed;
            pending_index_r <= state_id_t'(state_beat_r >> 1);
            if (state_beat_r == 8'd1) state0_r <= parsed;
          end else if (pending_r) begin
            state_write_valid_r <= 1'b1;
            state_write_r.bin_copy <= 1'b0;
            state_write_r.copy <= copy_r;
            state_write_r.index <= pending_index_r;
            state_write_r.state <= pending_state_r;
            pending_r <= 1'b0;
            if ((state_beat_r == state_beats) && !state_stop_r) begin
              fill_index_r <= desc.state_count;
              fill_rendering_r <= 1'b0;
              fetch_r <= FETCH_FILL;
            end
          end
        end

        // Consume a cancelled descriptor once its reads are in, then drop its stream
        FETCH_CANCEL: begin
          if ((cmd_pending_r == '0) && !data_beat) begin
            head_r <= head_next;
            cancelled_r <= cancelled_r + 2'd1;
            fetch_r <= FETCH_DROP_WAIT;
          end
        end

        FETCH_FILL: begin
          // Give unused state IDs the record of state 0
          if (i_abort.cancel) begin
            fetch_r <= FETCH_CANCEL;
          end else if (fill_index_r == 7'(STATES)) begin
            bin_valid_r <= 1'b1;
            bin_copy_r <= copy_r;
            bin_end_seen_r <= 1'b0;
            bin_done_seen_r <= 1'b0;
            rnd_valid_r[copy_r] <= 1'b1;
            head_r <= head_next;
            fetch_r <= FETCH_IDLE;
          end else begin
            state_write_valid_r <= 1'b1;
            state_write_r.bin_copy <= !fill_rendering_r;
            state_write_r.copy <= copy_r;
            state_write_r.index <= state_id_t'(fill_index_r);
            state_write_r.state <= state0_r;
            fill_rendering_r <= !fill_rendering_r;
            if (fill_rendering_r) fill_index_r <= fill_index_r + 7'd1;
          end
        end

        default: fetch_r <= FETCH_IDLE;
      endcase

      // Count and free every started pass on clear. Bin setup has dropped the binning pass's
      // beats since cancel rose, and goes on to its TLAST if that is not in yet.
      if (i_abort.clear) begin
        bin_valid_r <= 1'b0;
        if (bin_valid_r && !bin_end_seen_r && !i_bin_pass_end) begin
          bin_drop_r <= 1'b1;
          bin_end_seen_r <= 1'b0;
        end
        abort_cancelled_r <= cancelled_r + 2'(rnd_valid_r[0]) + 2'(rnd_valid_r[1]);
        cancelled_r <= '0;
        rnd_valid_r <= '0;
      end
    end
  end

  // Outputs
  assign o_ring_head = head_r;
  assign o_abort_cancelled = abort_cancelled_r;
  assign o_fetch_quiet = (fetch_r == FETCH_IDLE) || (fetch_r == FETCH_DROP_WAIT);
  assign o_last_pass_id = last_pass_id_r;
  assign o_bin_valid = bin_valid_r;
  assign o_bin_copy = bin_copy_r;
  assign o_bin_pass = rnd_pass_r[bin_copy_r];
  assign o_bin_drop = bin_drop_r;
  assign o_rnd_valid = rnd_valid_r;
  assign o_rnd_pass = rnd_pass_r;
  assign o_state_write_valid = state_write_valid_r;
  assign o_state_write = state_write_r;

  always_comb begin
    o_events = '0;
    o_events.pass_done = pass_done_r;
    o_events.desc_error = desc_error_r;
    // ABORTING is left to the abort sequencer's flop
    o_status = '0;
    o_status[STATUS_BUSY_BIT] = busy;
    o_status[STATUS_BINNING_BIT] = bin_valid_r || bin_drop_r;
    o_status[STATUS_RENDERING_BIT] = |rnd_valid_r;
    o_status[STATUS_FETCHING_BIT] = (fetch_r != FETCH_IDLE);
  end

  // verilator lint_off UNUSEDSIGNAL
  // Read errors are reported by the memory port; the data of a failed read is used as it is.
  logic unused_error;
  assign unused_error = ^{i_cmd_rd_data.error, i_cmd_rd_data.last};
  // verilator lint_on UNUSEDSIGNAL

`ifdef BKN_ASSERT
  // Requests hold until taken and stay inside one granule
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_rd_req_valid && !i_cmd_rd_req_ready |=> o_cmd_rd_req_valid && $stable(
      o_cmd_rd_req
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_rd_req_valid |-> ({1'b0, o_cmd_rd_req.addr[7:5]} + {1'b0, o_cmd_rd_req.beats_m1} <= 4'd7));

  // Data comes only for requests of the current phase
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_rd_data_valid |-> o_cmd_rd_data_ready);

  // A binning pass always owns a rendering copy
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bin_valid |-> o_rnd_valid[o_bin_copy]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_bin_valid && o_bin_drop));

  // The copy being fetched is never one in use
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fetch_r != FETCH_IDLE) |-> !rnd_valid_r[copy_r]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_stored_valid |-> o_rnd_valid[i_pass_stored]);
`endif

endmodule
