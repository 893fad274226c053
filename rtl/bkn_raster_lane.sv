// Rasterizer lane: quad issue and depth interpolation

module bkn_raster_lane
  import bkn_pkg::*;
  import bkn_raster_pkg::*;
#(
    parameter int unsigned OUTPUT_DEPTH = 6
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_entry_valid,
    output logic               o_entry_pop,
    input  lane_entry_t        i_entry,
    input  logic         [7:0] i_tokens_sent,
    input  logic         [7:0] i_tokens_queued,
    output logic               o_raster_quad_valid,
    input  logic               i_raster_quad_ready,
    output raster_quad_t       o_raster_quad
);

  localparam int unsigned SUM_LATENCY = 3;
  localparam int unsigned COUNT_WIDTH = $clog2(OUTPUT_DEPTH + 1);

  typedef struct packed {
    pair_kind_e  kind;
    tile_job_t   job;
    quad_coord_t qx;
    quad_coord_t qy;
    quad_mask_t  mask;
    logic [7:0]  prim_sequence;
    state_id_t   state_id;
    logic        front;
    logic        late;
    samples_e    samples;
    logic        int_mode;
    logic        half;
    logic        last;
  } issue_t;

  // Count quads between issue and the output buffer
  logic [COUNT_WIDTH-1:0] inflight_r;
  logic [COUNT_WIDTH-1:0] output_count;
  logic                   credit;
  logic                   output_push;

  assign credit = (inflight_r + output_count) < COUNT_WIDTH'(OUTPUT_DEPTH);

  // Pick the next quad of the head entry
  logic       [LANE_SLOTS-1:0] done_r;
  logic                        half_r;
  quad_mask_t [LANE_SLOTS-1:0] slot_mask;
  logic       [LANE_SLOTS-1:0] nonempty;
  logic       [LANE_SLOTS-1:0] remaining;
  logic       [           3:0] pick;
  logic                        last_quad;
  logic                        triangle;
  logic                        quarter;
  quad_mask_t                  pick_mask;
  logic                        need_low;
  logic                        need_high;

  always_comb begin
    for (int n = 0; n < LANE_SLOTS; n++) begin
      slot_mask[n] = '0;
      for (int p = 0; p < 4; p++) begin
        case (i_entry.samples)
          SAMPLES_2: begin
            if (n < 8) begin
              slot_mask[n][4*p]   = i_entry.coverage[8*n+2*p];
              slot_mask[n][4*p+1] = i_entry.coverage[8*n+2*p+1];
            end
          end
          SAMPLES_4: begin
            if (n < 4) begin
              slot_mask[n][4*p+:4] = i_entry.coverage[16*n+4*p+:4];
            end
          end
          default: slot_mask[n][4*p] = i_entry.coverage[4*n+p];
        endcase
      end
      nonempty[n] = (slot_mask[n] != '0);
    end
    remaining = nonempty & ~done_r;
    pick = '0;
    for (int n = LANE_SLOTS - 1; n >= 0; n--) begin
      if (remaining[n]) pick = 4'(n);
    end
    last_quad = (remaining & ~(LANE_SLOTS'(1) << pick)) == '0;
  end

  assign triangle  = (i_entry.kind == PAIR_TRIANGLE);
  assign quarter   = (i_entry.samples == SAMPLES_4);
  assign pick_mask = slot_mask[pick];
  assign need_low  = (pick_mask[7:0] != '0);
  assign need_high = (pick_mask[15:8] != '0);

  // Issue a token, a quad, or one half of a 4x quad. A 4x quad passes the
  // eight depth units in two clocks, and a half with no covered sample is
  // skipped.
  logic issue;
  logic issue_half;
  logic issue_first;
  logic issue_last;
  logic quad_done;

  assign issue = i_entry_valid && (half_r || credit);

  always_comb begin
    issue_half  = 1'b0;
    issue_first = 1'b1;
    issue_last  = 1'b1;
    if (triangle && quarter) begin
      if (!half_r && need_low) begin
        issue_last = !need_high;
      end else begin
        issue_half  = 1'b1;
        issue_first = !half_r;
      end
    end
  end

  assign quad_done   = issue_last;
  assign o_entry_pop = issue && (!triangle || (quad_done && last_quad));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
      half_r <= 1'b0;
    end else if (issue) begin
      half_r <= !issue_last;
      if (o_entry_pop) begin
        done_r <= '0;
      end else if (quad_done) begin
        done_r[pick] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else if ((issue && issue_first) != output_push) begin
      inflight_r <= (issue && issue_first) ? inflight_r + 1'b1 : inflight_r - 1'b1;
    end
  end

  // Place the quad and its samples relative to the tile corner
  logic          [            4:0] tile_qx;
  logic          [            4:0] tile_qy;
  issue_t                          issue_data;
  depth_offset_t [DEPTH_UNITS-1:0] offset_x;
  depth_offset_t [DEPTH_UNITS-1:0] offset_y;

  assign tile_qx = i_entry.base_qx + {2'd0, pick[1:0], 1'b0};
  assign tile_qy = i_entry.base_qy + {2'd0, pick[3:2], 1'b0};

  always_comb begin
    issue_data.kind = i_entry.kind;
    issue_data.job = i_entry.job;
    issue_data.qx = (quad_coord_t'(i_entry.job.tile_x)
        << ((i_entry.tile_size == TILE_16X16) ? 3 : 4)) + quad_coord_t'(tile_qx);
    issue_data.qy = (quad_coord_t'(i_entry.job.tile_y)
        << ((i_entry.tile_size == TILE_32X32) ? 4 : 3)) + quad_coord_t'(tile_qy);
    issue_data.mask = triangle ? pick_mask : '0;
    issue_data.prim_sequence = i_entry.prim_sequence;
    issue_data.state_id = i_entry.state_id;
    issue_data.front = i_entry.front;
    issue_data.late = i_entry.late;
    issue_data.samples = i_entry.samples;
    issue_data.int_mode = (i_entry.depth_format == DEPTH_D24S8);
    issue_data.half = issue_half;
    issue_data.last = issue_last;
    for (int u = 0; u < DEPTH_UNITS; u++) begin
      logic [1:0] pixel;
      logic [1:0] sample;
      case (i_entry.samples)
        SAMPLES_2: begin
          pixel  = 2'(u >> 1);
          sample = 2'(u & 1);
        end
        SAMPLES_4: begin
          pixel  = {issue_half, 1'(u >> 2)};
          sample = 2'(u & 3);
        end
        default: begin
          pixel  = 2'(u & 3);
          sample = 2'd0;
        end
      endcase
      offset_x[u] = depth_offset_t'({tile_qx, pixel[0], 8'd128}) +
          depth_offset_t'(sample_offset_x(i_entry.samples, sample));
      offset_y[u] = depth_offset_t'({tile_qy, pixel[1], 8'd128}) +
          depth_offset_t'(sample_offset_y(i_entry.samples, sample));
    end
  end

  // Register the issue
  logic                            issue_valid_r;
  issue_t                          issue_r;
  fp32_t                           depth_c_r;
  fp32_t                           depth_a_r;
  fp32_t                           depth_b_r;
  depth_offset_t [DEPTH_UNITS-1:0] offset_x_r;
  depth_offset_t [DEPTH_UNITS-1:0] offset_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      issue_r <= issue_data;
      depth_c_r <= i_entry.depth_c;
      depth_a_r <= i_entry.depth_a;
      depth_b_r <= i_entry.depth_b;
      offset_x_r <= offset_x;
      offset_y_r <= offset_y;
    end
  end

  // Interpolate depth at up to eight samples per clock
  logic  [DEPTH_UNITS-1:0] sum_valid;
  fp32_t [DEPTH_UNITS-1:0] sum;

  for (genvar u = 0; u < DEPTH_UNITS; u++) begin : g_unit
    bkn_depth_sum #(
        .OFFSET_WIDTH(DEPTH_OFFSET_WIDTH)
    ) u_sum (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (issue_valid_r),
        .i_c       (depth_c_r),
        .i_a       (depth_a_r),
        .i_b       (depth_b_r),
        .i_dx      (offset_x_r[u]),
        .i_dy      (offset_y_r[u]),
        .i_int_mode(issue_r.int_mode),
        .o_valid   (sum_valid[u]),
        .o_result  (sum[u])
    );
  end

  // Carry the quad alongside the sums
  logic   [SUM_LATENCY-1:0] carry_valid_r;
  issue_t                   carry_r       [SUM_LATENCY];
  issue_t                   arrive;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_valid_r <= '0;
    end else begin
      carry_valid_r <= {carry_valid_r[SUM_LATENCY-2:0], issue_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    carry_r[0] <= issue_r;
    for (int n = 1; n < SUM_LATENCY; n++) begin
      carry_r[n] <= carry_r[n-1];
    end
  end

  assign arrive = carry_r[SUM_LATENCY-1];

  // Clamp and place each sample's depth
  logic [QUAD_MASK_WIDTH-1:0][31:0] hold_r;
  logic [QUAD_MASK_WIDTH-1:0][31:0] depth;

  function automatic logic [31:0] clamp(logic int_mode, logic [31:0] value);
    if (int_mode) begin
      if (value[31]) return '0;
      if (value > 32'(D24_MAX)) return 32'(D24_MAX);
      return value;
    end
    if (value[31]) return '0;
    if (value > F32_ONE) return F32_ONE;
    return value;
  endfunction

  always_comb begin
    depth = hold_r;
    for (int u = 0; u < DEPTH_UNITS; u++) begin
      case (arrive.samples)
        SAMPLES_2: depth[4*(u>>1)+(u&1)] = clamp(arrive.int_mode, sum[u]);
        SAMPLES_4: depth[8*int'(arrive.half)+u] = clamp(arrive.int_mode, sum[u]);
        default: begin
          if (u < 4) depth[4*u] = clamp(arrive.int_mode, sum[u]);
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (carry_valid_r[SUM_LATENCY-1]) begin
      hold_r <= depth;
    end
  end

  // Buffer finished quads
  raster_quad_t quad_push;
  raster_quad_t quad_head;
  logic         head_valid;
  logic         push_ready;
  logic         released;

  assign output_push = carry_valid_r[SUM_LATENCY-1] && arrive.last;

  always_comb begin
    quad_push.kind = arrive.kind;
    quad_push.job = arrive.job;
    quad_push.qx = arrive.qx;
    quad_push.qy = arrive.qy;
    quad_push.mask = arrive.mask;
    quad_push.depth = depth;
    quad_push.prim_sequence = arrive.prim_sequence;
    quad_push.state_id = arrive.state_id;
    quad_push.front = arrive.front;
    quad_push.late = arrive.late;
  end

  bkn_fifo #(
      .WIDTH($bits(raster_quad_t)),
      .DEPTH(OUTPUT_DEPTH)
  ) u_output (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(output_push),
      .o_push_ready(push_ready),
      .i_push_data (quad_push),
      .o_pop_valid (head_valid),
      .i_pop_ready (i_raster_quad_ready && released),
      .o_pop_data  (quad_head),
      .o_count     (output_count)
  );

  // Hold a quad back while its primitive token waits in the token queue, so that dispatch never
  // meets a quad before the planes of its primitive. Dispatch keeps up to 240 tokens open, so a
  // lane can trail the token count by far more than half the sequence range.
  logic [7:0] sequence_distance;

  assign sequence_distance = quad_head.prim_sequence - i_tokens_sent;
  assign released = (quad_head.kind != PAIR_TRIANGLE) || (sequence_distance >= i_tokens_queued);
  assign o_raster_quad_valid = head_valid && released;
  assign o_raster_quad = quad_head;

`ifdef BKN_ASSERT
  // Handshake rules
  a_quad_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_raster_quad_valid && !i_raster_quad_ready
      |=> o_raster_quad_valid && $stable(
      o_raster_quad
  ));

  // The output buffer never overflows
  a_output_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) output_push |-> push_ready);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inflight_r + output_count <= COUNT_WIDTH'(OUTPUT_DEPTH));

  // Depth units run in step
  a_sum_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_valid == {DEPTH_UNITS{carry_valid_r[SUM_LATENCY-1]}});

  // Only quads with samples leave
  a_quad_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      output_push && arrive.kind == PAIR_TRIANGLE |-> arrive.mask != '0);

  // A quad waits for a queued token or trails the token count by at most 256 - TOKEN_AHEAD_LIMIT
  a_sequence_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && quad_head.kind == PAIR_TRIANGLE
      |-> sequence_distance < i_tokens_queued || sequence_distance >= 8'(TOKEN_AHEAD_LIMIT))
  else $error("bkn_raster_lane: quad of token %0d, %0d tokens sent and %0d queued",
              quad_head.prim_sequence, i_tokens_sent, i_tokens_queued);

`endif

endmodule
