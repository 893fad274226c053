// Row burst engine

module bkn_resolve_store_engine
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
  import bkn_resolve_store_pkg::*;
#(
    parameter  int unsigned BEAT_DEPTH   = 16,
    parameter  int unsigned ADDR_DEPTH   = 8,
    parameter  int unsigned FIRST_DEPTH  = 4,
    localparam int unsigned PAIR         = 2,
    localparam int unsigned HALVES       = 2,
    localparam int unsigned READERS      = HALVES * PAIR,
    localparam int unsigned FIRST_BEATS  = FIRST_DEPTH * AXI_MAX_BEATS
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    output logic                        o_free,
    output logic                        o_free_first,
    input  logic                        i_start,
    input  burst_t                      i_burst,
    input  logic                        i_first,
    output logic                        o_busy,
    output tile_slot_t                  o_slot,
    output logic          [ HALVES-1:0] o_pair,
    output logic                        o_second,
    input  tile_slot_t                  i_start_slot,
    output logic          [READERS-1:0] o_color_rd_en,
    input  logic          [READERS-1:0] i_color_rd_grant,
    output color_addr_t   [READERS-1:0] o_color_rd_addr,
    input  ram_word_t     [READERS-1:0] i_color_rd_data,
    output logic          [READERS-1:0] o_depth_rd_en,
    input  logic          [READERS-1:0] i_depth_rd_grant,
    output depth_addr_t   [READERS-1:0] o_depth_rd_addr,
    input  ram_word_t     [READERS-1:0] i_depth_rd_data,
    output logic          [   PAIR-1:0] o_stencil_rd_en,
    input  logic          [   PAIR-1:0] i_stencil_rd_grant,
    output stencil_addr_t [   PAIR-1:0] o_stencil_rd_addr,
    input  ram_word_t     [   PAIR-1:0] i_stencil_rd_data,
    output logic                        o_req_valid,
    input  logic                        i_req_ready,
    output mem_wreq_t                   o_req,
    output logic                        o_beat_valid,
    input  logic                        i_beat_ready,
    output mem_wdata_t                  o_beat
);

  localparam int unsigned CREDIT_WIDTH = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned FIRST_CREDIT_WIDTH = $clog2(FIRST_BEATS + 1);
  localparam int unsigned HALF_CREDIT_WIDTH = $clog2(BEAT_DEPTH / 2 + 1);
  localparam int unsigned HALF_FIRST_CREDIT_WIDTH = $clog2(FIRST_BEATS / 2 + 1);

  /* verilator lint_off UNUSEDSIGNAL */
  // A blocked granule of a 4-byte format has its first four beats on lanes 0 and 1 and its last
  // four on lanes 2 and 3, so the two halves of the engine read them at once
  function automatic logic parallel_of(shape_t shape);
    return shape.blocked && (shape.kind == STORE_NARROW);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Issue side: the burst whose words are being read. Half 0 reads every beat of a burst, or the
  // first four of a parallel one, and half 1 the last four. A beat takes one or two words per
  // lane (steps). Outside a parallel burst, readers 2 and 3 read the second word of a step pair
  // in the same clock, on the second store port of the pair.
  logic       [HALVES-1:0]                busy_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The issue side reads the shape, the address fields go to the address pipeline
  burst_t                                 burst_r;
  /* verilator lint_on UNUSEDSIGNAL */
  tile_slot_t                             slot_r;
  logic                                   first_r;
  logic       [HALVES-1:0][     2:0]      beat_r;
  logic       [HALVES-1:0][     2:0]      last_beat;
  logic       [HALVES-1:0][PAIR-1:0][1:0] word_done_r;
  logic       [  PAIR-1:0]                stencil_done_r;
  logic       [       1:0]                steps;
  logic       [       1:0]                needed;
  logic                                   two_rams;
  logic                                   parallel;
  logic                                   dual;
  logic       [HALVES-1:0][PAIR-1:0]      main_en;
  logic       [HALVES-1:0][PAIR-1:0]      main_step;
  logic       [HALVES-1:0][PAIR-1:0]      main_grant;
  logic       [  PAIR-1:0]                second_en;
  logic       [  PAIR-1:0]                second_grant;
  logic       [  PAIR-1:0]                stencil_en;
  logic       [  PAIR-1:0]                stencil_grant;
  logic       [HALVES-1:0][PAIR-1:0][1:0] word_done;
  logic       [HALVES-1:0][PAIR-1:0]      lane_done;
  logic       [HALVES-1:0]                beat_issued;
  logic       [HALVES-1:0]                finishing;

  assign steps = steps_of(burst_r.shape);
  assign needed = (steps == 2'd2) ? 2'b11 : 2'b01;
  assign two_rams = (burst_r.shape.kind == STORE_D32F);
  assign parallel = parallel_of(burst_r.shape);
  assign dual = !burst_r.shape.depth && (steps == 2'd2) && !parallel;
  assign last_beat[0] = parallel ? 3'd3 : burst_r.shape.beats_m1;
  assign last_beat[1] = 3'd7;

  // Read the lowest missing word on the first port, and the second word beside it
  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      for (int lane = 0; lane < PAIR; lane++) begin
        logic [1:0] pending;
        pending = needed & ~word_done_r[half][lane];
        main_step[half][lane] = !pending[0];
        main_en[half][lane] = busy_r[half] && (pending != '0);
        if (half == 0) begin
          second_en[lane] = busy_r[0] && dual && (pending == 2'b11);
          stencil_en[lane] = busy_r[0] && two_rams && !stencil_done_r[lane];
        end
      end
    end
  end

  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      for (int lane = 0; lane < PAIR; lane++) begin
        logic [1:0] reader;
        reader = {1'(half), 1'(lane)};
        main_grant[half][lane] = main_en[half][lane]
            && (burst_r.shape.depth ? i_depth_rd_grant[reader] : i_color_rd_grant[reader]);
      end
    end
    for (int lane = 0; lane < PAIR; lane++) begin
      second_grant[lane] = second_en[lane] && i_color_rd_grant[PAIR+lane];
      stencil_grant[lane] = stencil_en[lane] && i_stencil_rd_grant[lane];
    end
    for (int half = 0; half < HALVES; half++) begin
      for (int lane = 0; lane < PAIR; lane++) begin
        word_done[half][lane] = word_done_r[half][lane]
            | (main_grant[half][lane] ? (2'b01 << main_step[half][lane]) : 2'b00)
            | (((half == 0) && second_grant[lane]) ? 2'b10 : 2'b00);
        lane_done[half][lane] = ((word_done[half][lane] & needed) == needed)
            && ((half != 0) || !two_rams || stencil_done_r[lane] || stencil_grant[lane]);
      end
      beat_issued[half] = busy_r[half] && (lane_done[half] == '1);
      finishing[half] = beat_issued[half] && (beat_r[half] == last_beat[half]);
    end
  end

  // Room for a whole burst of beats and for its address, in the queues of its kind
  logic [HALVES-1:0][     CREDIT_WIDTH-1:0] credit;
  logic [HALVES-1:0][FIRST_CREDIT_WIDTH-1:0] first_credit;
  logic                                     address_room;
  logic                                     first_address_room;
  logic                                     idle;

  assign idle = i_rst_n && ((busy_r & ~finishing) == '0);
  assign o_free = idle && (credit[0] >= CREDIT_WIDTH'(AXI_MAX_BEATS))
      && (credit[1] >= CREDIT_WIDTH'(AXI_MAX_BEATS / 2)) && address_room;
  assign o_free_first = idle && (first_credit[0] >= FIRST_CREDIT_WIDTH'(AXI_MAX_BEATS))
      && (first_credit[1] >= FIRST_CREDIT_WIDTH'(AXI_MAX_BEATS / 2)) && first_address_room;
  assign o_busy = (busy_r != '0);
  assign o_slot = slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      beat_r <= '0;
      word_done_r <= '0;
      stencil_done_r <= '0;
    end else if (i_start) begin
      busy_r <= {parallel_of(i_burst.shape), 1'b1};
      beat_r[0] <= 3'd0;
      beat_r[1] <= 3'd4;
      word_done_r <= '0;
      stencil_done_r <= '0;
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        if (finishing[half]) begin
          busy_r[half] <= 1'b0;
        end else if (beat_issued[half]) begin
          beat_r[half] <= beat_r[half] + 3'd1;
          word_done_r[half] <= '0;
        end else if (busy_r[half]) begin
          word_done_r[half] <= word_done[half];
        end
      end
      if (beat_issued[0]) stencil_done_r <= '0;
      else if (busy_r[0]) stencil_done_r <= stencil_done_r | stencil_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      burst_r <= i_burst;
      slot_r  <= i_start_slot;
      first_r <= i_first;
    end
  end

  // Words of each half for the current step, at its beat's place in the tile. A beat's rows lie
  // on lanes 0 and 1 or on lanes 2 and 3
  beat_place_t [HALVES-1:0] place;
  shape_t      [HALVES-1:0] place_shape;

  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      place[half] = beat_place(burst_r.shape, beat_r[half]);
      place_shape[half] = burst_r.shape;
      place_shape[half].row = place[half].row;
    end
  end

  assign o_pair[0] = place[0].row[1];
  assign o_pair[1] = parallel ? place[1].row[1] : place[0].row[1];
  assign o_second = dual;

  always_comb begin
    for (int lane = 0; lane < PAIR; lane++) begin
      logic [8:0] offset;
      logic [8:0] second_offset;
      logic [8:0] stencil_byte;
      offset = word_offset(burst_r.shape, place[0], main_step[0][lane]);
      second_offset = parallel ? word_offset(burst_r.shape, place[1], main_step[1][lane])
          : word_offset(burst_r.shape, place[0], 1'b1);
      stencil_byte = stencil_offset(burst_r.shape, place[0]);
      o_color_rd_en[lane] = i_rst_n && main_en[0][lane] && !burst_r.shape.depth;
      o_color_rd_en[PAIR+lane] = i_rst_n && ((main_en[1][lane] && !burst_r.shape.depth)
          || second_en[lane]);
      o_depth_rd_en[lane] = i_rst_n && main_en[0][lane] && burst_r.shape.depth;
      o_depth_rd_en[PAIR+lane] = i_rst_n && main_en[1][lane] && burst_r.shape.depth;
      o_stencil_rd_en[lane] = i_rst_n && stencil_en[lane];
      o_color_rd_addr[lane] = burst_r.shape.color_base + color_addr_t'(offset);
      o_color_rd_addr[PAIR+lane] = burst_r.shape.color_base + color_addr_t'(second_offset);
      o_depth_rd_addr[lane] = burst_r.shape.depth_base + depth_addr_t'(offset);
      o_depth_rd_addr[PAIR+lane] = burst_r.shape.depth_base + depth_addr_t'(second_offset);
      o_stencil_rd_addr[lane] = burst_r.shape.stencil_base + stencil_addr_t'(stencil_byte >> 5);
    end
  end

  // Words read for each half's beat
  capture_t [READERS-1:0] main_info;
  capture_t               stencil_info;

  always_comb begin
    for (int reader = 0; reader < READERS; reader++) begin
      logic half;
      half = parallel && (reader >= PAIR);
      main_info[reader] = '{
          shape: place_shape[half],
          first: first_r,
          half: half,
          final_beat: (beat_r[half] == last_beat[half]),
          beat: place[half].column,
          burst_beat: beat_r[half],
          step: ((reader >= PAIR) && !parallel) ? 2'd1 : 2'(main_step[half][reader%PAIR])
      };
    end
    stencil_info = main_info[0];
    stencil_info.step = 2'd0;
  end


  // Capture, average and assemble the beats
  logic       [HALVES-1:0] beat_complete;
  /* verilator lint_off UNUSEDSIGNAL */
  // A queued beat needs only its queue kind and whether it ends its burst
  capture_t   [HALVES-1:0] current;
  /* verilator lint_on UNUSEDSIGNAL */
  mem_wdata_t [HALVES-1:0] push_data;

  bkn_resolve_store_assembly u_assembly (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_main_capture   ({main_grant[1] | second_grant, main_grant[0]}),
      .i_main_info      (main_info),
      .i_stencil_capture(stencil_grant),
      .i_stencil_info   (stencil_info),
      .i_color_rd_data  (i_color_rd_data),
      .i_depth_rd_data  (i_depth_rd_data),
      .i_stencil_rd_data(i_stencil_rd_data),
      .o_beat_valid     (beat_complete),
      .o_beat_info      (current),
      .o_beat           (push_data)
  );

  // Queue beats by half and kind, and send them in the order in which their requests were
  // taken: a parallel burst sends four beats of half 0, then four of half 1
  logic       [HALVES-1:0] push_ready;
  logic       [HALVES-1:0] pop_ready;
  logic       [HALVES-1:0] head_valid;
  mem_wdata_t [HALVES-1:0] head_data;
  logic                    sent_valid;
  logic                    sent_first;
  logic                    sent_parallel;
  logic       [       2:0] sent_beat_r;
  logic                    sent_half;
  logic                    request_first;
  logic                    request_parallel;
  logic                    request_pop;
  logic                    sent_push_ready;
  logic                    start_parallel;

  assign start_parallel = parallel_of(i_burst.shape);

  for (genvar half = 0; half < HALVES; half++) begin : g_beats
    localparam int unsigned DEPTH = (half == 0) ? BEAT_DEPTH : BEAT_DEPTH / 2;
    localparam int unsigned FIRST = (half == 0) ? FIRST_BEATS : FIRST_BEATS / 2;
    localparam int unsigned WIDTH = (half == 0) ? CREDIT_WIDTH : HALF_CREDIT_WIDTH;
    localparam int unsigned FIRST_WIDTH = (half == 0) ? FIRST_CREDIT_WIDTH : HALF_FIRST_CREDIT_WIDTH;

    logic       [      WIDTH-1:0] half_credit;
    logic       [FIRST_WIDTH-1:0] half_first_credit;
    logic                         take;
    logic       [            3:0] take_beats;

    // A parallel burst takes four places of each half, any other burst all of half 0
    assign take = i_start && ((half == 0) || start_parallel);
    assign take_beats = start_parallel ? 4'd4 : 4'(i_burst.shape.beats_m1) + 4'd1;

    bkn_resolve_store_beats #(
        .BEAT_DEPTH (DEPTH),
        .FIRST_BEATS(FIRST)
    ) u_beats (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_take_valid  (take),
        .i_take_first  (i_first),
        .i_take_beats  (take_beats),
        .o_credit      (half_credit),
        .o_first_credit(half_first_credit),
        .i_push_valid  (beat_complete[half]),
        .i_push_first  (current[half].first),
        .o_push_ready  (push_ready[half]),
        .i_push_data   (push_data[half]),
        .i_pop_first   (sent_first),
        .i_pop_ready   (pop_ready[half]),
        .o_pop_valid   (head_valid[half]),
        .o_pop_data    (head_data[half])
    );

    assign credit[half] = CREDIT_WIDTH'(half_credit);
    assign first_credit[half] = FIRST_CREDIT_WIDTH'(half_first_credit);
    assign pop_ready[half] = sent_valid && (sent_half == 1'(half)) && i_beat_ready;
  end

  bkn_fifo #(
      .WIDTH(2),
      .DEPTH(BEAT_DEPTH + FIRST_BEATS)
  ) u_sent (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(request_pop),
      .o_push_ready(sent_push_ready),
      .i_push_data ({request_parallel, request_first}),
      .o_pop_valid (sent_valid),
      .i_pop_ready (o_beat_valid && i_beat_ready && o_beat.last),
      .o_pop_data  ({sent_parallel, sent_first}),
      /* verilator lint_off PINCONNECTEMPTY */
      // A request is taken only once its beats are queued, so the beat queues bound this one
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign sent_half = sent_parallel && sent_beat_r[2];
  assign o_beat_valid = sent_valid && head_valid[sent_half];
  assign o_beat = head_data[sent_half];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_beat_r <= '0;
    end else if (o_beat_valid && i_beat_ready) begin
      sent_beat_r <= o_beat.last ? 3'd0 : sent_beat_r + 3'd1;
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
  logic                                  product_parallel_r;
  logic                                  request_push;
  logic                                  request_push_ready;
  logic                                  first_push_request_ready;
  mem_wreq_t                             request_push_data;
  logic                                  request_head_valid;
  logic                                  first_head_valid;
  mem_wreq_t                             request_head;
  mem_wreq_t                             first_head;
  logic                                  request_head_parallel;
  logic                                  first_head_parallel;
  logic      [           HALVES-1:0][3:0] completed_r;
  logic      [           HALVES-1:0][3:0] first_completed_r;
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
    product_parallel_r <= parallel_of(address_burst_r.shape);
  end

  assign request_push = product_valid_r;
  always_comb begin
    request_push_data = product_request_r;
    request_push_data.addr = product_offset_r + addr_t'(product_low_r) + (addr_t'(product_high_r) << 12);
  end

  bkn_fifo #(
      .WIDTH($bits(mem_wreq_t) + 1),
      .DEPTH(ADDR_DEPTH)
  ) u_requests (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(request_push && !product_first_r),
      .o_push_ready(request_push_ready),
      .i_push_data ({product_parallel_r, request_push_data}),
      .o_pop_valid (request_head_valid),
      .i_pop_ready (request_pop && !request_first),
      .o_pop_data  ({request_head_parallel, request_head}),
      .o_count     (address_count)
  );

  bkn_fifo #(
      .WIDTH($bits(mem_wreq_t) + 1),
      .DEPTH(FIRST_DEPTH)
  ) u_first_requests (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(request_push && product_first_r),
      .o_push_ready(first_push_request_ready),
      .i_push_data ({product_parallel_r, request_push_data}),
      .o_pop_valid (first_head_valid),
      .i_pop_ready (request_pop && request_first),
      .o_pop_data  ({first_head_parallel, first_head}),
      .o_count     (first_count)
  );

  // Bursts in the address pipeline count against both queues
  assign address_room = (32'(address_count) + 32'(address_in_r) + 32'(product_valid_r)) < ADDR_DEPTH;
  assign first_address_room =
      (32'(first_count) + 32'(address_in_r) + 32'(product_valid_r)) < FIRST_DEPTH;

  // A burst is requested once every beat of it is queued, in both halves for a parallel burst.
  // Each half queues its part of the bursts in order, so a count of finished parts per half and
  // kind tells whether the oldest request is complete. A first burst goes ahead of the others,
  // but a request already shown stays until it is taken.
  logic request_ready;
  logic first_request_ready;
  logic shown_r;
  logic shown_first_r;

  assign request_ready = request_head_valid && (completed_r[0] != '0)
      && (!request_head_parallel || (completed_r[1] != '0));
  assign first_request_ready = first_head_valid && (first_completed_r[0] != '0)
      && (!first_head_parallel || (first_completed_r[1] != '0));
  assign request_first = shown_r ? shown_first_r : first_request_ready;
  assign request_parallel = request_first ? first_head_parallel : request_head_parallel;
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
      for (int half = 0; half < HALVES; half++) begin
        logic finished;
        logic taken;
        finished = beat_complete[half] && current[half].final_beat;
        taken = request_pop && ((half == 0) || request_parallel);
        completed_r[half] <= completed_r[half] + 4'(finished && !current[half].first)
            - 4'(taken && !request_first);
        first_completed_r[half] <= first_completed_r[half] + 4'(finished && current[half].first)
            - 4'(taken && request_first);
      end
      shown_r <= o_req_valid && !i_req_ready;
      shown_first_r <= request_first;
    end
  end

`ifdef BKN_ASSERT
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_first ? o_free_first : o_free));

  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_complete[0] |-> push_ready[0] && (!beat_complete[1] || push_ready[1]));

  a_address_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_push |-> (product_first_r ? first_push_request_ready : request_push_ready));

  a_sent_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_pop |-> sent_push_ready);

  // Beats leave in request order, with the last flag closing each burst
  a_beat_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_valid |-> sent_valid);

  a_last_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && sent_parallel |-> o_beat.last == (sent_beat_r == 3'd7));

  // Half 1 reads only parallel bursts, and the halves of a parallel burst read different pairs
  a_half_parallel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r[1] |-> parallel);

  a_half_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (busy_r == 2'b11) |-> o_pair[0] != o_pair[1]);

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(o_req));

  a_request_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && !i_req_ready |=> o_req_valid);
`endif

endmodule
