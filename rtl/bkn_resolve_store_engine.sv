// Row burst engine of one lane pair

module bkn_resolve_store_engine
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
  import bkn_resolve_store_pkg::*;
#(
    parameter  int unsigned BEAT_DEPTH   = 16,
    parameter  int unsigned ADDR_DEPTH   = 8,
    parameter  int unsigned FIRST_DEPTH  = 4,
    localparam int unsigned PAIR         = 2,
    localparam int unsigned CREDIT_WIDTH = $clog2(BEAT_DEPTH + 1),
    localparam int unsigned FIRST_BEATS  = FIRST_DEPTH * STORE_BURST_BEATS
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    output logic                     o_free,
    output logic                     o_free_first,
    input  logic                     i_start,
    input  burst_t                   i_burst,
    input  logic                     i_first,
    output logic                     o_busy,
    output tile_slot_t               o_slot,
    output logic                     o_pair,
    input  tile_slot_t               i_start_slot,
    output logic          [PAIR-1:0] o_color_rd_en,
    input  logic          [PAIR-1:0] i_color_rd_grant,
    output color_addr_t   [PAIR-1:0] o_color_rd_addr,
    input  ram_word_t     [PAIR-1:0] i_color_rd_data,
    output logic          [PAIR-1:0] o_depth_rd_en,
    input  logic          [PAIR-1:0] i_depth_rd_grant,
    output depth_addr_t   [PAIR-1:0] o_depth_rd_addr,
    input  ram_word_t     [PAIR-1:0] i_depth_rd_data,
    output logic          [PAIR-1:0] o_stencil_rd_en,
    input  logic          [PAIR-1:0] i_stencil_rd_grant,
    output stencil_addr_t [PAIR-1:0] o_stencil_rd_addr,
    input  ram_word_t     [PAIR-1:0] i_stencil_rd_data,
    output logic                     o_req_valid,
    input  logic                     i_req_ready,
    output mem_wreq_t                o_req,
    output logic                     o_beat_valid,
    input  logic                     i_beat_ready,
    output mem_wdata_t               o_beat
);

  typedef struct packed {
    shape_t     shape;
    logic       first;
    logic [2:0] beat;
    logic [2:0] burst_beat;
    logic [1:0] step;
  } capture_t;

  // Issue side: the burst whose words are being read
  logic                       busy_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The issue side reads the shape, the address fields go to the address pipeline
  burst_t                     burst_r;
  /* verilator lint_on UNUSEDSIGNAL */
  tile_slot_t                 slot_r;
  logic                       first_r;
  logic       [     2:0]      beat_r;
  logic       [PAIR-1:0][1:0] step_r;
  logic       [PAIR-1:0]      main_done_r;
  logic       [PAIR-1:0]      stencil_done_r;
  logic       [     1:0]      steps;
  logic                       two_rams;
  logic       [PAIR-1:0]      main_grant;
  logic       [PAIR-1:0]      step_done;
  logic       [PAIR-1:0][1:0] step_next;
  logic                       beat_issued;
  logic                       finishing;

  assign steps = steps_of(burst_r.shape);
  assign two_rams = (burst_r.shape.kind == STORE_D32F);

  always_comb begin
    for (int lane = 0; lane < PAIR; lane++) begin
      main_grant[lane] = burst_r.shape.depth ? i_depth_rd_grant[lane] : i_color_rd_grant[lane];
      step_done[lane] = (main_done_r[lane] || main_grant[lane])
          && (!two_rams || stencil_done_r[lane] || i_stencil_rd_grant[lane]);
      step_next[lane] = step_r[lane] + 2'(step_done[lane] && (step_r[lane] != steps));
    end
  end

  assign beat_issued = busy_r && (step_next[0] == steps) && (step_next[1] == steps);
  assign finishing   = beat_issued && (beat_r == burst_r.shape.beats_m1);

  // Room for a whole burst of beats and for its address, in the queue of its kind
  localparam int unsigned FIRST_CREDIT_WIDTH = $clog2(FIRST_BEATS + 1);

  logic [      CREDIT_WIDTH-1:0] credit_r;
  logic [FIRST_CREDIT_WIDTH-1:0] first_credit_r;
  logic                          address_room;
  logic                          first_address_room;
  logic                          beat_pop;
  logic                          first_beat_pop;
  logic                          idle;

  assign idle = i_rst_n && (!busy_r || finishing);
  assign o_free = idle && (credit_r >= CREDIT_WIDTH'(AXI_MAX_BEATS)) && address_room;
  assign o_free_first = idle && (first_credit_r >= FIRST_CREDIT_WIDTH'(AXI_MAX_BEATS))
      && first_address_room;
  assign o_busy = busy_r;
  assign o_slot = slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      beat_r <= '0;
      step_r <= '0;
      main_done_r <= '0;
      stencil_done_r <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      beat_r <= '0;
      step_r <= '0;
      main_done_r <= '0;
      stencil_done_r <= '0;
    end else if (finishing) begin
      busy_r <= 1'b0;
    end else if (beat_issued) begin
      beat_r <= beat_r + 3'd1;
      step_r <= '0;
      main_done_r <= '0;
      stencil_done_r <= '0;
    end else if (busy_r) begin
      step_r <= step_next;
      for (int lane = 0; lane < PAIR; lane++) begin
        main_done_r[lane] <= !step_done[lane] && (main_done_r[lane] || main_grant[lane]);
        stencil_done_r[lane] <= !step_done[lane] && (stencil_done_r[lane] || i_stencil_rd_grant[lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      burst_r <= i_burst;
      slot_r  <= i_start_slot;
      first_r <= i_first;
    end
  end

  // Word of each lane for the current step, at the beat's place in the tile. The beat's rows
  // lie on lanes 0 and 1 or on lanes 2 and 3
  beat_place_t place;
  shape_t      place_shape;
  logic [2:0]  quad_row;
  logic        pixel_row;
  logic [2:0]  column_beat;

  assign place = beat_place(burst_r.shape, beat_r);
  assign column_beat = place.column;
  assign quad_row = 3'(place.row >> 2);
  assign pixel_row = place.row[0];
  assign o_pair = place.row[1];

  always_comb begin
    place_shape = burst_r.shape;
    place_shape.row = place.row;
  end

  always_comb begin
    for (int lane = 0; lane < PAIR; lane++) begin
      logic [2:0] column;
      logic [5:0] quad;
      logic [8:0] offset;
      logic [8:0] stencil_byte;
      logic       step;
      step = step_r[lane][0];
      case (burst_r.shape.kind)
        STORE_NARROW:
        column = (burst_r.shape.samples_log2 == 2'd0) ? {column_beat[1:0], 1'b0}
            : {column_beat[1:0], step};
        default: column = column_beat;
      endcase
      quad = lane_index(burst_r.shape.tile_width_log2, column, quad_row);
      case ({
        burst_r.shape.kind == STORE_WIDE, burst_r.shape.samples_log2
      })
        3'b0_00: offset = 9'(quad >> 1);
        3'b0_01: offset = 9'(quad);
        3'b0_10: offset = {2'b00, quad, pixel_row};
        3'b1_00: offset = 9'(quad);
        3'b1_01: offset = {2'b00, quad, pixel_row};
        default: offset = {1'b0, quad, pixel_row, step};
      endcase
      stencil_byte = 9'(({3'd0, quad} << (2 + burst_r.shape.samples_log2))
          + (9'({pixel_row, 1'b0}) << burst_r.shape.samples_log2));
      o_color_rd_en[lane] = i_rst_n && busy_r && !burst_r.shape.depth && (step_r[lane] != steps)
          && !main_done_r[lane];
      o_depth_rd_en[lane] = i_rst_n && busy_r && burst_r.shape.depth && (step_r[lane] != steps)
          && !main_done_r[lane];
      o_stencil_rd_en[lane] = i_rst_n && busy_r && two_rams && (step_r[lane] != steps) && !stencil_done_r[lane];
      o_color_rd_addr[lane] = burst_r.shape.color_base + color_addr_t'(offset);
      o_depth_rd_addr[lane] = burst_r.shape.depth_base + depth_addr_t'(offset);
      o_stencil_rd_addr[lane] = burst_r.shape.stencil_base + stencil_addr_t'(stencil_byte >> 5);
    end
  end

  // Capture side: read data arrives one clock after its grant
  logic     [PAIR-1:0] main_capture_r;
  logic     [PAIR-1:0] stencil_capture_r;
  capture_t [PAIR-1:0] main_info_r;
  capture_t [PAIR-1:0] stencil_info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_capture_r <= '0;
      stencil_capture_r <= '0;
    end else begin
      for (int lane = 0; lane < PAIR; lane++) begin
        main_capture_r[lane] <= busy_r && (burst_r.shape.depth ? o_depth_rd_en[lane] : o_color_rd_en[lane])
            && main_grant[lane];
        stencil_capture_r[lane] <= o_stencil_rd_en[lane] && i_stencil_rd_grant[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < PAIR; lane++) begin
      main_info_r[lane] <= '{
          shape: place_shape,
          first: first_r,
          beat: column_beat,
          burst_beat: beat_r,
          step: step_r[lane]
      };
      stencil_info_r[lane] <= '{
          shape: place_shape,
          first: first_r,
          beat: column_beat,
          burst_beat: beat_r,
          step: step_r[lane]
      };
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
  ram_word_t [PAIR-1:0] averaged;

  for (genvar lane = 0; lane < PAIR; lane++) begin : g_average
    logic          depth;
    logic [1:0]    samples_log2;
    color_format_e format;

    assign depth = main_info_r[lane].shape.depth;
    assign samples_log2 = main_info_r[lane].shape.samples_log2;
    assign format = main_info_r[lane].shape.format;

    bkn_resolve_store_average u_average (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (main_capture_r[lane]),
        .i_resolve(!depth && !main_info_r[lane].shape.unresolved && (samples_log2 != 2'd0)
                   && !is_unorm(format)),
        .i_wide   (is_wide(format)),
        .i_four   (samples_log2 == 2'd2),
        .i_word   (depth ? i_depth_rd_data[lane] : i_color_rd_data[lane]),
        .o_word   (averaged[lane])
    );
  end

  logic      [RESOLVE_LATENCY-1:0][PAIR-1:0] main_capture_d;
  logic      [RESOLVE_LATENCY-1:0][PAIR-1:0] stencil_capture_d;
  capture_t  [RESOLVE_LATENCY-1:0][PAIR-1:0] main_info_d;
  capture_t  [RESOLVE_LATENCY-1:0][PAIR-1:0] stencil_info_d;
  ram_word_t [RESOLVE_LATENCY-1:0][PAIR-1:0] stencil_data_d;
  logic      [           PAIR-1:0]           main_capture_late;
  logic      [           PAIR-1:0]           stencil_capture_late;
  capture_t  [           PAIR-1:0]           main_info_late;
  capture_t  [           PAIR-1:0]           stencil_info_late;
  ram_word_t [           PAIR-1:0]           stencil_data_late;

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

  // Bytes each capture adds to the beat
  ram_word_t  [2*PAIR-1:0] part_data;
  word_mask_t [2*PAIR-1:0] part_mask;

  always_comb begin
    part_data = '0;
    part_mask = '0;
    for (int lane = 0; lane < PAIR; lane++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // The queue kind of a capture is read from the whole beat
      capture_t    info;
      /* verilator lint_on UNUSEDSIGNAL */
      ram_word_t   word;
      int unsigned offset;
      info = main_info_late[lane];
      word = averaged[lane];
      offset = info.shape.unresolved ? 32'(info.shape.sample) : 0;
      for (int pixel = 0; pixel < NARROW_SLOTS; pixel++) begin
        pixel_source_t source;
        source = pixel_source(
          info.shape.kind,
          info.shape.samples_log2,
          info.shape.row[0],
          info.beat[0],
          1'(lane),
          info.step[0],
          3'(pixel)
        );
        if (main_capture_late[lane] && source.valid) begin
          case (info.shape.kind)
            STORE_NARROW: begin
              part_data[lane][32*pixel+:32] = resolve_narrow(
                word,
                32'(source.first) + offset,
                info.shape.unresolved ? 2'd0 : info.shape.samples_log2,
                info.shape.format,
                info.shape.depth
              );
              part_mask[lane][4*pixel+:4] = '1;
            end
            STORE_WIDE: begin
              part_data[lane][64*(pixel%WIDE_SLOTS)+:64] =
                  word[64*((32'(source.first)+offset)%WIDE_SLOTS)+:64];
              part_mask[lane][8*(pixel%WIDE_SLOTS)+:8] = '1;
            end
            default: begin
              // Sample 0 of the depth word goes to the low half of the 8-byte pixel. The mask
              // stops there, because the stencil byte may have been captured in an earlier clock.
              part_data[lane][64*(pixel%WIDE_SLOTS)+:32] = word[32*(32'(source.first)+offset)+:32];
              part_mask[lane][8*(pixel%WIDE_SLOTS)+:4]   = '1;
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
      for (int column = 0; column < 2; column++) begin
        int unsigned pixel;
        int unsigned quad;
        int unsigned position;
        pixel = 2 * lane + column;
        quad = int'(lane_index(info.shape.tile_width_log2, info.beat, 3'(info.shape.row >> 2)));
        position = (((quad << 2) + 2 * int'(info.shape.row[0]) + column) << info.shape.samples_log2)
            + (info.shape.unresolved ? int'(info.shape.sample) : 0);
        if (stencil_capture_late[lane]) begin
          part_data[PAIR+lane][64*pixel+32+:8] = stencil_data_late[lane][8*(position%32)+:8];
          part_mask[PAIR+lane][8*pixel+4] = 1'b1;
        end
      end
    end
  end

  // Assemble beats, then queue them with their strobes
  ram_word_t        assembly_r;
  logic       [3:0] captured_r;
  ram_word_t        merged;
  logic       [3:0] captured;
  logic       [3:0] expected;
  /* verilator lint_off UNUSEDSIGNAL */
  // The beat and its shape decide strobes and the last flag
  capture_t         current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             beat_complete;
  logic             push_ready;
  logic             first_push_ready;
  mem_wdata_t       push_data;

  always_comb begin
    merged = assembly_r;
    captured = captured_r;
    current = main_capture_late[0] ? main_info_late[0] : (main_capture_late[1] ? main_info_late[1]
        : (stencil_capture_late[0] ? stencil_info_late[0] : stencil_info_late[1]));
    for (int part = 0; part < 2 * PAIR; part++) begin
      for (int index = 0; index < WORD_BYTES; index++) begin
        if (part_mask[part][index]) merged[8*index+:8] = part_data[part][8*index+:8];
      end
    end
    captured = captured + 4'(main_capture_late[0]) + 4'(main_capture_late[1]) + 4'(stencil_capture_late[0])
        + 4'(stencil_capture_late[1]);
    expected = (current.shape.kind == STORE_D32F) ? 4'd4 : {1'b0, steps_of(current.shape), 1'b0};
  end

  assign beat_complete = (main_capture_late != '0 || stencil_capture_late != '0) && (captured == expected);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      captured_r <= '0;
      assembly_r <= '0;
    end else if (beat_complete) begin
      captured_r <= '0;
      assembly_r <= '0;
    end else begin
      captured_r <= captured;
      assembly_r <= merged;
    end
  end

  // Strobe only the pixels inside the render area
  always_comb begin
    logic [3:0] pixel_log2;
    logic [8:0] first_pixel;
    push_data.data = merged;
    push_data.last = (current.burst_beat == current.shape.beats_m1);
    pixel_log2 = (current.shape.kind == STORE_NARROW) ? 4'd3 : 4'd2;
    first_pixel = 9'(current.beat) << pixel_log2;
    for (int index = 0; index < WORD_BYTES; index++) begin
      logic [8:0] pixel;
      pixel = first_pixel + 9'((current.shape.kind == STORE_NARROW) ? index / 4 : index / 8);
      push_data.strb[index] = (pixel < 9'(current.shape.width))
          && (6'(current.shape.row) < current.shape.rows);
    end
  end

  // Queue beats by kind, and send them in the order in which their requests were taken
  logic       beat_valid;
  logic       first_beat_valid;
  mem_wdata_t beat_head;
  mem_wdata_t first_beat_head;
  logic       sent_valid;
  logic       sent_first;
  logic       request_first;
  logic       request_pop;
  logic       sent_push_ready;

  bkn_fifo #(
      .WIDTH($bits(mem_wdata_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(beat_complete && !current.first),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (beat_valid),
      .i_pop_ready (beat_pop),
      .o_pop_data  (beat_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Credits taken at burst start bound the queue
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bkn_fifo #(
      .WIDTH($bits(mem_wdata_t)),
      .DEPTH(FIRST_BEATS)
  ) u_first_beats (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(beat_complete && current.first),
      .o_push_ready(first_push_ready),
      .i_push_data (push_data),
      .o_pop_valid (first_beat_valid),
      .i_pop_ready (first_beat_pop),
      .o_pop_data  (first_beat_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Credits taken at burst start bound the queue
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bkn_fifo #(
      .WIDTH(1),
      .DEPTH(BEAT_DEPTH + FIRST_BEATS)
  ) u_sent (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(request_pop),
      .o_push_ready(sent_push_ready),
      .i_push_data (request_first),
      .o_pop_valid (sent_valid),
      .i_pop_ready (o_beat_valid && i_beat_ready && o_beat.last),
      .o_pop_data  (sent_first),
      /* verilator lint_off PINCONNECTEMPTY */
      // A request is taken only once its beats are queued, so the beat queues bound this one
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_beat_valid = sent_valid && (sent_first ? first_beat_valid : beat_valid);
  assign o_beat = sent_first ? first_beat_head : beat_head;
  assign beat_pop = sent_valid && !sent_first && beat_valid && i_beat_ready;
  assign first_beat_pop = sent_valid && sent_first && first_beat_valid && i_beat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_WIDTH'(BEAT_DEPTH);
      first_credit_r <= FIRST_CREDIT_WIDTH'(FIRST_BEATS);
    end else begin
      credit_r <= credit_r + CREDIT_WIDTH'(beat_pop)
          - ((i_start && !i_first) ? CREDIT_WIDTH'(i_burst.shape.beats_m1) + CREDIT_WIDTH'(1) : '0);
      first_credit_r <= first_credit_r + FIRST_CREDIT_WIDTH'(first_beat_pop)
          - ((i_start && i_first) ? FIRST_CREDIT_WIDTH'(i_burst.shape.beats_m1) + FIRST_CREDIT_WIDTH'(1) : '0);
    end
  end

  // Row address: base + row * pitch, with the pitch multiply split over two stages
  logic                                  address_in_r;
  burst_t                                address_burst_r;
  logic                                  product_valid_r;
  logic      [                     35:0] product_low_r;
  logic      [                     35:0] product_high_r;
  addr_t                                 product_offset_r;
  mem_wreq_t                             product_request_r;
  logic                                  address_first_r;
  logic                                  product_first_r;
  logic                                  request_push;
  logic                                  request_push_ready;
  logic                                  first_push_request_ready;
  mem_wreq_t                             request_push_data;
  logic                                  request_head_valid;
  logic                                  first_head_valid;
  mem_wreq_t                             request_head;
  mem_wreq_t                             first_head;
  logic      [                      3:0] completed_r;
  logic      [                      3:0] first_completed_r;
  logic      [ $clog2(ADDR_DEPTH+1)-1:0] address_count;
  logic      [$clog2(FIRST_DEPTH+1)-1:0] first_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      address_in_r <= 1'b0;
      product_valid_r <= 1'b0;
    end else begin
      address_in_r <= i_start;
      product_valid_r <= address_in_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      address_burst_r <= i_burst;
      address_first_r <= i_first;
    end
    product_low_r <= 36'(address_burst_r.row_abs) * 36'(address_burst_r.pitch[11:0]);
    product_high_r <= 36'(address_burst_r.row_abs) * 36'(address_burst_r.pitch[23:12]);
    product_offset_r <= address_burst_r.offset
        + (address_burst_r.shape.blocked ? '0 : (addr_t'(address_burst_r.shape.first_beat) << 5));
    product_request_r.beats_m1 <= address_burst_r.shape.beats_m1;
    product_request_r.urgent <= address_first_r;
    product_request_r.tag <= 8'({address_burst_r.shape.unresolved, address_burst_r.copy});
    product_request_r.addr <= '0;
    product_first_r <= address_first_r;
  end

  assign request_push = product_valid_r;
  always_comb begin
    request_push_data = product_request_r;
    request_push_data.addr = product_offset_r + addr_t'(product_low_r) + (addr_t'(product_high_r) << 12);
  end

  bkn_fifo #(
      .WIDTH($bits(mem_wreq_t)),
      .DEPTH(ADDR_DEPTH)
  ) u_requests (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(request_push && !product_first_r),
      .o_push_ready(request_push_ready),
      .i_push_data (request_push_data),
      .o_pop_valid (request_head_valid),
      .i_pop_ready (request_pop && !request_first),
      .o_pop_data  (request_head),
      .o_count     (address_count)
  );

  bkn_fifo #(
      .WIDTH($bits(mem_wreq_t)),
      .DEPTH(FIRST_DEPTH)
  ) u_first_requests (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(request_push && product_first_r),
      .o_push_ready(first_push_request_ready),
      .i_push_data (request_push_data),
      .o_pop_valid (first_head_valid),
      .i_pop_ready (request_pop && request_first),
      .o_pop_data  (first_head),
      .o_count     (first_count)
  );

  // Bursts in the address pipeline count against both queues
  assign address_room = (32'(address_count) + 32'(address_in_r) + 32'(product_valid_r)) < ADDR_DEPTH;
  assign first_address_room =
      (32'(first_count) + 32'(address_in_r) + 32'(product_valid_r)) < FIRST_DEPTH;

  // A burst is requested once every beat of it is queued. A first burst goes ahead of the others,
  // but a request already shown stays until it is taken.
  logic request_ready;
  logic first_request_ready;
  logic shown_r;
  logic shown_first_r;

  assign request_ready = request_head_valid && (completed_r != '0);
  assign first_request_ready = first_head_valid && (first_completed_r != '0);
  assign request_first = shown_r ? shown_first_r : first_request_ready;
  assign o_req_valid = request_first ? first_request_ready : request_ready;
  assign o_req = request_first ? first_head : request_head;
  assign request_pop = o_req_valid && i_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      completed_r <= '0;
      first_completed_r <= '0;
      shown_r <= 1'b0;
      shown_first_r <= 1'b0;
    end else begin
      completed_r <= completed_r + 4'(beat_complete && push_data.last && !current.first)
          - 4'(request_pop && !request_first);
      first_completed_r <= first_completed_r + 4'(beat_complete && push_data.last && current.first)
          - 4'(request_pop && request_first);
      shown_r <= o_req_valid && !i_req_ready;
      shown_first_r <= request_first;
    end
  end

`ifdef BKN_ASSERT
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_first ? o_free_first : o_free));

  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_complete |-> (current.first ? first_push_ready : push_ready));

  a_address_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_push |-> (product_first_r ? first_push_request_ready : request_push_ready));

  a_sent_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_pop |-> sent_push_ready);

  // Beats leave in request order, with the last flag closing each burst
  a_beat_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_valid |-> sent_valid);

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(o_req));

  a_request_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && !i_req_ready |=> o_req_valid);
`endif

endmodule
