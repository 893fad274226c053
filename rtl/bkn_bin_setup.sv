// Binning setup

module bkn_bin_setup
  import bkn_pkg::*;
#(
    parameter int unsigned IN_DEPTH  = 4,
    parameter int unsigned OUT_DEPTH = 8
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Triangle stream
    input  logic                               i_tri_tvalid,
    output logic                               o_tri_tready,
    input  logic         [TRI_TDATA_WIDTH-1:0] i_tri_tdata,
    input  logic         [TRI_TUSER_WIDTH-1:0] i_tri_tuser,
    input  logic                               i_tri_tlast,
    // Binning pass
    input  logic                               i_bin_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The copy index is not needed here because state writes carry bin_copy
    input  copy_t                              i_bin_copy,
    // Only the binning fields of the pass are read
    input  pass_t                              i_bin_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               i_bin_drop,
    output logic                               o_bin_pass_end,
    // Abort
    input  abort_t                             i_abort,
    // State table broadcast
    input  logic                               i_state_write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the cull fields of each record are kept
    input  state_write_t                       i_state_write,
    /* verilator lint_on UNUSEDSIGNAL */
    // Domain slots of the list writer
    input  slot_count_t                        i_slots_idle,
    input  logic                               i_strip_opened,
    // Triangles and tokens to tile overlap
    output logic                               o_bin_tri_valid,
    input  logic                               i_bin_tri_ready,
    output bin_tri_t                           o_bin_tri,
    // Performance pulses
    output logic                               o_perf_triangle,
    output logic                               o_perf_culled
);

  localparam int unsigned PIXEL_WIDTH = COORD_WIDTH - COORD_FRAC_BITS;
  localparam int unsigned DIFF_WIDTH = COORD_WIDTH + 1;
  localparam int unsigned AREA_WIDTH = 52;
  localparam int unsigned STRIP_WIDTH = 15;
  localparam int unsigned CENTERS = 7;
  localparam int unsigned BOX_WIDTH = PIXEL_COORD_WIDTH - 1;
  localparam int unsigned COUNT_WIDTH = 2 * (TILE_COORD_WIDTH + 1);
  localparam int unsigned CREDIT_WIDTH = $clog2(OUT_DEPTH + 1);
  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;

  typedef logic signed [PIXEL_WIDTH-1:0] pixel_t;
  typedef logic signed [DIFF_WIDTH-1:0] diff_t;
  typedef logic [STRIP_WIDTH-1:0] strip_row_t;

  typedef struct packed {
    logic                       last;
    tri_user_t                  user;
    logic [TRI_TDATA_WIDTH-1:0] data;
  } beat_t;

  typedef struct packed {
    logic [1:0] cull;
    logic       front_negative;
  } cull_state_t;

  // Fields carried by every stage
  typedef struct packed {
    bin_kind_e   kind;
    vertex_t     v0;
    vertex_t     v1;
    vertex_t     v2;
    prim_id_t    prim_id;
    state_id_t   state_id;
    cull_state_t cull;
  } carry_t;

  typedef struct packed {
    carry_t carry;
    pixel_t clip_y0;
    pixel_t clip_y1;
    logic   clip_empty;
  } stage1_t;

  typedef struct packed {
    carry_t carry;
    pixel_t clip_y0;
    pixel_t clip_y1;
    logic   clip_empty;
    coord_t min_x;
    coord_t max_x;
    coord_t min_y;
    coord_t max_y;
  } stage2_t;

  typedef struct packed {
    carry_t               carry;
    logic                 miss;
    logic [BOX_WIDTH-1:0] box_x0;
    logic [BOX_WIDTH-1:0] box_x1;
    logic [BOX_WIDTH-1:0] box_y0;
    logic [BOX_WIDTH-1:0] box_y1;
    logic [CENTERS-1:0]   hit_x;
    logic [CENTERS-1:0]   hit_y;
  } stage3_t;

  typedef struct packed {
    carry_t                    carry;
    logic                      miss;
    logic                      sampled;
    tile_coord_t               tile_x0;
    tile_coord_t               tile_x1;
    tile_coord_t               tile_y0;
    tile_coord_t               tile_y1;
    logic [TILE_COORD_WIDTH:0] tiles_wide;
    logic [TILE_COORD_WIDTH:0] tiles_high;
  } stage4_t;

  typedef struct packed {
    carry_t                 carry;
    logic                   miss;
    logic                   sampled;
    tile_coord_t            tile_x0;
    tile_coord_t            tile_x1;
    tile_coord_t            tile_y0;
    tile_coord_t            tile_y1;
    logic [COUNT_WIDTH-1:0] tile_count;
  } stage5_t;

  typedef enum logic [1:0] {
    PASS_IDLE = 2'd0,
    PASS_RUN  = 2'd1,
    PASS_DROP = 2'd2,
    PASS_DONE = 2'd3
  } pass_state_e;

  // Clamp a depth to [+0, 1.0]
  function automatic fp32_t clamp_depth(fp32_t z);
    if (z[30:23] == 8'hFF && z[22:0] != '0) return '0;
    if (z[31]) return '0;
    if (z[30:0] > FP32_ONE[30:0]) return FP32_ONE;
    return z;
  endfunction

  function automatic coord_t min3(coord_t a, coord_t b, coord_t c);
    coord_t ab;
    ab = (a < b) ? a : b;
    return (ab < c) ? ab : c;
  endfunction

  function automatic coord_t max3(coord_t a, coord_t b, coord_t c);
    coord_t ab;
    ab = (a > b) ? a : b;
    return (ab > c) ? ab : c;
  endfunction

  // Find sample columns or rows inside [lo, hi], per centre offset
  function automatic logic [CENTERS-1:0] center_hits(coord_t lo, coord_t hi);
    logic [PIXEL_WIDTH:0] span;
    logic [7:0] lo_frac, hi_frac, center;
    logic [CENTERS-1:0] hits;
    span = (PIXEL_WIDTH + 1)'(pixel_t'(hi[COORD_WIDTH-1:COORD_FRAC_BITS])) -
        (PIXEL_WIDTH + 1)'(pixel_t'(lo[COORD_WIDTH-1:COORD_FRAC_BITS]));
    lo_frac = lo[COORD_FRAC_BITS-1:0];
    hi_frac = hi[COORD_FRAC_BITS-1:0];
    for (int k = 0; k < CENTERS; k++) begin
      center = 8'(32 * (k + 1));
      if (span > 1) hits[k] = 1'b1;
      else if (span == 1) hits[k] = (center >= lo_frac) || (center <= hi_frac);
      else hits[k] = (center >= lo_frac) && (center <= hi_frac);
    end
    return hits;
  endfunction

  function automatic pixel_t pixel_min(pixel_t a, pixel_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic pixel_t pixel_max(pixel_t a, pixel_t b);
    return (a > b) ? a : b;
  endfunction

  // Divide a pixel by the tile size
  function automatic tile_coord_t to_tile(logic [BOX_WIDTH-1:0] pixel, logic shift_five);
    return shift_five ? tile_coord_t'(pixel >> 5) : tile_coord_t'(pixel >> 4);
  endfunction

  logic pipe_rst_n;
  abort_t abort_r;

  // Take the abort phases one clock late. Used straight from the port, cancel and clear reached
  // the pass end and output valid in the same clock, which leaves no time for the unit behind.
  bkn_abort_stage u_abort (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cancel(i_abort.cancel),
      .i_clear (i_abort.clear),
      .o_cancel(abort_r.cancel),
      .o_clear (abort_r.clear)
  );

  // Clear the stages and the output on an abort. The input buffer and the pass state stay,
  // because a cancelled pass goes on dropping its beats up to its TLAST.
  assign pipe_rst_n = i_rst_n && !abort_r.clear;

  // Buffer the stream
  beat_t in_beat, head;
  logic in_push_ready, head_valid, head_pop;
  logic stream_open_r, stream_push, last_push;
  // The input buffer is filled against its ready, so its count is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(IN_DEPTH+1)-1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic strip_reserved_r;

  assign in_beat = {i_tri_tlast, i_tri_tuser, i_tri_tdata};

  // Take beats only for the started pass, up to its TLAST, and in strip binning only for a
  // strip that holds a list writer slot, so the buffer never holds a beat that cannot bin yet.
  // The buffer holds its ready low in reset.
  assign o_tri_tready = stream_open_r && in_push_ready && strip_reserved_r;
  assign stream_push = i_tri_tvalid && o_tri_tready;
  assign last_push = stream_push && i_tri_tlast;

  // Offer a beat to the buffer only when it is taken, because the buffer's hold checks would fail
  // on a beat that the source drops in the clock before the first reset edge, while this unit still
  // runs. The stream's hold rule is checked at the end of the module instead.
  bkn_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(stream_push),
      .o_push_ready(in_push_ready),
      .i_push_data (in_beat),
      .o_pop_valid (head_valid),
      .i_pop_ready (head_pop),
      .o_pop_data  (head),
      .o_count     (in_count)
  );

  // Keep the binning cull fields
  cull_state_t cull_table_r[STATES];

  always_ff @(posedge i_clk) begin
    if (i_state_write_valid && i_state_write.bin_copy) begin
      cull_table_r[i_state_write.index] <= {
        i_state_write.state.cull, i_state_write.state.front_negative
      };
    end
  end

  // Sequence passes and strips
  pass_state_e pass_state_r, pass_state_nxt;
  logic strip_mode_r, tile_wide_r, tile_tall_r;
  samples_e samples_r;
  logic [15:0] large_threshold_r;
  logic [6:0] state_count_r;
  pixel_t clip_x0_r, clip_x1_r, clip_y0_r, clip_y1_r;
  strip_row_t strip_height_r, strip_top_r, strip_last_r, height_r;
  strip_row_t pass_strip_height;
  logic pipe_empty, pass_start, strips_remain;

  // Start a pass only once the previous one has left the pipeline, because the
  // stages read the fields latched here
  assign pass_start = (pass_state_r == PASS_IDLE) && (i_bin_valid || i_bin_drop) && pipe_empty;
  assign strips_remain = (strip_top_r < height_r) && (strip_height_r != '0);
  assign pass_strip_height = (i_bin_pass.desc.tile_size == TILE_32X32) ?
      STRIP_WIDTH'({i_bin_pass.desc.strip_rows, 5'd0}) :
      STRIP_WIDTH'({i_bin_pass.desc.strip_rows, 4'd0});

  // Open the stream at the pass start and close it at the TLAST push
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stream_open_r <= 1'b0;
    else if (pass_start) stream_open_r <= 1'b1;
    else if (last_push) stream_open_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (pass_start) begin
      strip_mode_r <= i_bin_pass.desc.strip_mode;
      tile_wide_r <= i_bin_pass.desc.tile_size != TILE_16X16;
      tile_tall_r <= i_bin_pass.desc.tile_size == TILE_32X32;
      samples_r <= i_bin_pass.desc.samples;
      large_threshold_r <= i_bin_pass.desc.large_threshold;
      state_count_r <= i_bin_pass.desc.state_count;
      clip_x0_r <= PIXEL_WIDTH'(i_bin_pass.desc.scissor_x0);
      clip_y0_r <= PIXEL_WIDTH'(i_bin_pass.desc.scissor_y0);
      clip_x1_r <= pixel_min(
          PIXEL_WIDTH'(i_bin_pass.desc.width), PIXEL_WIDTH'(i_bin_pass.desc.scissor_x1)
      ) - 1'b1;
      clip_y1_r <= pixel_min(
          PIXEL_WIDTH'(i_bin_pass.desc.height), PIXEL_WIDTH'(i_bin_pass.desc.scissor_y1)
      ) - 1'b1;
      height_r <= STRIP_WIDTH'(i_bin_pass.desc.height);
      strip_height_r <= pass_strip_height;
    end
  end

  // Take a strip's beats only while the list writer slots of the strip and of the strip after it
  // are reserved. The list writer closes a strip only together with the open of the next one, so
  // without the second slot a strip's end token waits there for a slot that only rendering frees.
  // Slots are used in ring order, so a strip has an idle slot when the idle count exceeds the
  // opens still owed: strips reserved and strips that a TLAST ended empty. The strip after next is
  // reserved in the clock of the end_of_strip handshake when it can be, so a free slot costs no
  // clock at a strip change.
  localparam int unsigned OWED_WIDTH = TILE_COORD_WIDTH + 1;

  logic [OWED_WIDTH-1:0] opens_owed_r, strips_left_r, owed_start, owed_last;
  logic strip_running, strip_advance, slot_room, reserve;

  assign strip_running = pass_state_r == PASS_RUN && strip_mode_r && !abort_r.cancel;
  assign strip_advance = stream_push && strip_running && in_beat.user.end_of_strip &&
      !i_tri_tlast && strips_left_r != '0;
  assign slot_room = OWED_WIDTH'(i_slots_idle) + OWED_WIDTH'(i_strip_opened) > opens_owed_r;
  assign reserve = strip_running && slot_room &&
      (strip_advance ? strips_left_r > OWED_WIDTH'(1) : !strip_reserved_r);

  // Reserve strips 0 and 1 at a pass start, which finds every slot idle
  assign owed_start = (pass_start && i_bin_pass.desc.strip_mode && !i_bin_drop) ?
      ((i_bin_pass.derived.strips > OWED_WIDTH'(1)) ? OWED_WIDTH'(2) : OWED_WIDTH'(1)) : '0;

  // Count the strips that a TLAST ends empty, beyond the reserved next one
  assign owed_last = (stream_push && i_tri_tlast && strip_running && strips_left_r != '0) ?
      strips_left_r - 1'b1 : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strip_reserved_r <= 1'b1;
    end else if (pass_start || abort_r.cancel) begin
      strip_reserved_r <= 1'b1;
    end else if (strip_advance) begin
      strip_reserved_r <= reserve || strips_left_r == OWED_WIDTH'(1);
    end else if (reserve) begin
      strip_reserved_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pass_start) strips_left_r <= i_bin_pass.derived.strips - 1'b1;
    else if (strip_advance) strips_left_r <= strips_left_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!pipe_rst_n) begin
      opens_owed_r <= '0;
    end else begin
      opens_owed_r <= opens_owed_r + owed_start + OWED_WIDTH'(reserve) + owed_last -
          OWED_WIDTH'(i_strip_opened);
    end
  end

  // Emit one triangle or token per clock from the head beat
  logic [CREDIT_WIDTH-1:0] credit_r;
  logic credit_ok, tri_sent_r, tri_wanted, strip_end_wanted;
  logic emit, strip_step, pass_end, dropping;
  bin_kind_e emit_kind;
  logic out_pop, cull_release;

  assign credit_ok = credit_r < CREDIT_WIDTH'(OUT_DEPTH);
  assign tri_wanted = !head.user.marker && !tri_sent_r;
  assign strip_end_wanted = strip_mode_r && (head.user.end_of_strip || head.last) && strips_remain;

  // Drop a running pass's beats from the clock after cancel rises
  assign dropping = (pass_state_r == PASS_DROP) || ((pass_state_r == PASS_RUN) && abort_r.cancel);

  always_comb begin
    emit = 1'b0;
    emit_kind = BIN_TRIANGLE;
    head_pop = 1'b0;
    strip_step = 1'b0;
    pass_end = 1'b0;
    if (dropping) begin
      head_pop = head_valid;
      pass_end = head_valid && head.last;
    end else if (pass_state_r == PASS_RUN && head_valid) begin
      if (tri_wanted) begin
        emit = credit_ok;
        head_pop = credit_ok && !strip_end_wanted && !head.last;
      end else if (strip_end_wanted) begin
        emit = credit_ok;
        emit_kind = BIN_END_STRIP;
        strip_step = credit_ok;
        head_pop = credit_ok && !head.last;
      end else if (head.last) begin
        emit = credit_ok;
        emit_kind = BIN_END_PASS;
        head_pop = credit_ok;
        pass_end = credit_ok;
      end else begin
        // Drop an idle marker
        head_pop = 1'b1;
      end
    end
  end

  // Report the pass end in its own clock, so the command queue frees the binning slot early
  assign o_bin_pass_end = pass_end;

  always_comb begin
    pass_state_nxt = pass_state_r;
    case (pass_state_r)
      PASS_IDLE: if (pass_start) pass_state_nxt = i_bin_drop ? PASS_DROP : PASS_RUN;
      PASS_RUN, PASS_DROP: begin
        if (pass_end) pass_state_nxt = PASS_DONE;
        else if (dropping) pass_state_nxt = PASS_DROP;
      end
      // Wait for the pass state to drop between passes
      default: if (!i_bin_valid && !i_bin_drop) pass_state_nxt = PASS_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_state_r   <= PASS_IDLE;
      tri_sent_r     <= 1'b0;
      strip_top_r    <= '0;
      strip_last_r   <= '0;
      credit_r       <= '0;
    end else if (abort_r.clear) begin
      pass_state_r   <= pass_state_nxt;
      tri_sent_r     <= 1'b0;
      credit_r       <= '0;
    end else begin
      pass_state_r <= pass_state_nxt;
      if (head_pop) tri_sent_r <= 1'b0;
      else if (emit && emit_kind == BIN_TRIANGLE) tri_sent_r <= 1'b1;
      if (pass_start) begin
        strip_top_r  <= '0;
        strip_last_r <= pass_strip_height - 1'b1;
      end else if (strip_step) begin
        strip_top_r  <= strip_top_r + strip_height_r;
        strip_last_r <= strip_last_r + strip_height_r;
      end
      credit_r <= credit_r + CREDIT_WIDTH'(emit) - CREDIT_WIDTH'(out_pop) - CREDIT_WIDTH'(cull_release);
    end
  end

  // Stage 1: look up the state and strip rows
  stage1_t stage1_nxt, stage1_r;
  logic stage1_valid_r;
  state_id_t state_index;
  pixel_t strip_y0, strip_y1;
  vertex_t head_v0, head_v1, head_v2;

  // Use state 0 past the table
  assign state_index = (7'(head.user.state_id) < state_count_r) ? head.user.state_id : '0;
  assign strip_y0 = (strip_top_r > STRIP_WIDTH'(clip_y0_r)) ? PIXEL_WIDTH'(strip_top_r) : clip_y0_r;
  assign strip_y1 = (STRIP_WIDTH'(clip_y1_r) > strip_last_r) ? PIXEL_WIDTH'(strip_last_r) : clip_y1_r;
  assign head_v0 = head.data[0+:$bits(vertex_t)];
  assign head_v1 = head.data[$bits(vertex_t)+:$bits(vertex_t)];
  assign head_v2 = head.data[2*$bits(vertex_t)+:$bits(vertex_t)];

  always_comb begin
    stage1_nxt = '0;
    stage1_nxt.carry.kind = emit_kind;
    if (emit_kind == BIN_TRIANGLE) begin
      stage1_nxt.carry.v0       = head_v0;
      stage1_nxt.carry.v1       = head_v1;
      stage1_nxt.carry.v2       = head_v2;
      stage1_nxt.carry.prim_id  = head.user.prim_id;
      stage1_nxt.carry.state_id = state_index;
      stage1_nxt.carry.cull     = cull_table_r[state_index];
    end
    if (strip_mode_r) begin
      stage1_nxt.clip_y0 = strip_y0;
      stage1_nxt.clip_y1 = strip_y1;
    end else begin
      stage1_nxt.clip_y0 = clip_y0_r;
      stage1_nxt.clip_y1 = clip_y1_r;
    end
    stage1_nxt.clip_empty = (clip_x0_r > clip_x1_r) || (clip_y0_r > clip_y1_r) ||
        (stage1_nxt.clip_y0 > stage1_nxt.clip_y1) ||
        (strip_mode_r && !strips_remain);
  end

  always_ff @(posedge i_clk) begin
    if (emit) stage1_r <= stage1_nxt;
  end

  // Stage 2: clamp depth, find the vertex box
  stage2_t stage2_nxt, stage2_r;
  logic stage2_valid_r;
  diff_t dx1_r, dy1_r, dx2_r, dy2_r;

  always_comb begin
    stage2_nxt.carry      = stage1_r.carry;
    stage2_nxt.carry.v0.z = clamp_depth(stage1_r.carry.v0.z);
    stage2_nxt.carry.v1.z = clamp_depth(stage1_r.carry.v1.z);
    stage2_nxt.carry.v2.z = clamp_depth(stage1_r.carry.v2.z);
    stage2_nxt.clip_y0    = stage1_r.clip_y0;
    stage2_nxt.clip_y1    = stage1_r.clip_y1;
    stage2_nxt.clip_empty = stage1_r.clip_empty;
    stage2_nxt.min_x      = min3(stage1_r.carry.v0.x, stage1_r.carry.v1.x, stage1_r.carry.v2.x);
    stage2_nxt.max_x      = max3(stage1_r.carry.v0.x, stage1_r.carry.v1.x, stage1_r.carry.v2.x);
    stage2_nxt.min_y      = min3(stage1_r.carry.v0.y, stage1_r.carry.v1.y, stage1_r.carry.v2.y);
    stage2_nxt.max_y      = max3(stage1_r.carry.v0.y, stage1_r.carry.v1.y, stage1_r.carry.v2.y);
  end

  always_ff @(posedge i_clk) begin
    stage2_r <= stage2_nxt;
    dx1_r    <= DIFF_WIDTH'(stage1_r.carry.v1.x) - DIFF_WIDTH'(stage1_r.carry.v0.x);
    dy1_r    <= DIFF_WIDTH'(stage1_r.carry.v1.y) - DIFF_WIDTH'(stage1_r.carry.v0.y);
    dx2_r    <= DIFF_WIDTH'(stage1_r.carry.v2.x) - DIFF_WIDTH'(stage1_r.carry.v0.x);
    dy2_r    <= DIFF_WIDTH'(stage1_r.carry.v2.y) - DIFF_WIDTH'(stage1_r.carry.v0.y);
  end

  // Compute the double area over stages 3 to 5
  logic signed [AREA_WIDTH-1:0] area;

  bkn_bin_cross #(
      .IN_WIDTH (DIFF_WIDTH),
      .OUT_WIDTH(AREA_WIDTH)
  ) u_area (
      .i_clk   (i_clk),
      .i_a     (dx1_r),
      .i_b     (dy2_r),
      .i_c     (dx2_r),
      .i_d     (dy1_r),
      .o_result(area)
  );

  // Stage 3: clip the pixel box, find sample columns and rows
  stage3_t stage3_nxt, stage3_r;
  logic stage3_valid_r;
  pixel_t pixel_x0, pixel_x1, pixel_y0, pixel_y1;

  assign pixel_x0 = stage2_r.min_x[COORD_WIDTH-1:COORD_FRAC_BITS];
  assign pixel_x1 = stage2_r.max_x[COORD_WIDTH-1:COORD_FRAC_BITS];
  assign pixel_y0 = stage2_r.min_y[COORD_WIDTH-1:COORD_FRAC_BITS];
  assign pixel_y1 = stage2_r.max_y[COORD_WIDTH-1:COORD_FRAC_BITS];

  always_comb begin
    stage3_nxt.carry = stage2_r.carry;
    stage3_nxt.miss = stage2_r.clip_empty || (pixel_x1 < clip_x0_r) || (pixel_x0 > clip_x1_r) ||
        (pixel_y1 < stage2_r.clip_y0) || (pixel_y0 > stage2_r.clip_y1);
    stage3_nxt.box_x0 = BOX_WIDTH'(pixel_max(pixel_x0, clip_x0_r));
    stage3_nxt.box_x1 = BOX_WIDTH'(pixel_min(pixel_x1, clip_x1_r));
    stage3_nxt.box_y0 = BOX_WIDTH'(pixel_max(pixel_y0, stage2_r.clip_y0));
    stage3_nxt.box_y1 = BOX_WIDTH'(pixel_min(pixel_y1, stage2_r.clip_y1));
    stage3_nxt.hit_x = center_hits(stage2_r.min_x, stage2_r.max_x);
    stage3_nxt.hit_y = center_hits(stage2_r.min_y, stage2_r.max_y);
  end

  always_ff @(posedge i_clk) begin
    stage3_r <= stage3_nxt;
  end

  // Stage 4: find the tile box and the sample cull
  stage4_t stage4_nxt, stage4_r;
  logic stage4_valid_r;

  // Entry k of hit_x and hit_y is the centre offset 32 * (k + 1) in the pixel
  always_comb begin
    stage4_nxt.carry = stage3_r.carry;
    stage4_nxt.miss = stage3_r.miss;
    stage4_nxt.tile_x0 = to_tile(stage3_r.box_x0, tile_wide_r);
    stage4_nxt.tile_x1 = to_tile(stage3_r.box_x1, tile_wide_r);
    stage4_nxt.tile_y0 = to_tile(stage3_r.box_y0, tile_tall_r);
    stage4_nxt.tile_y1 = to_tile(stage3_r.box_y1, tile_tall_r);
    stage4_nxt.tiles_wide = (TILE_COORD_WIDTH + 1)'(stage4_nxt.tile_x1) -
        (TILE_COORD_WIDTH + 1)'(stage4_nxt.tile_x0) + 1'b1;
    stage4_nxt.tiles_high = (TILE_COORD_WIDTH + 1)'(stage4_nxt.tile_y1) -
        (TILE_COORD_WIDTH + 1)'(stage4_nxt.tile_y0) + 1'b1;
    case (samples_r)
      SAMPLES_2:
      stage4_nxt.sampled = (stage3_r.hit_x[5] && stage3_r.hit_y[5]) ||
          (stage3_r.hit_x[1] && stage3_r.hit_y[1]);
      SAMPLES_4:
      stage4_nxt.sampled = (stage3_r.hit_x[2] && stage3_r.hit_y[0]) ||
          (stage3_r.hit_x[6] && stage3_r.hit_y[2]) || (stage3_r.hit_x[0] && stage3_r.hit_y[4]) ||
          (stage3_r.hit_x[4] && stage3_r.hit_y[6]);
      default: stage4_nxt.sampled = stage3_r.hit_x[3] && stage3_r.hit_y[3];
    endcase
  end

  always_ff @(posedge i_clk) begin
    stage4_r <= stage4_nxt;
  end

  // Stage 5: count the tiles
  stage5_t stage5_nxt, stage5_r;
  logic stage5_valid_r;

  always_comb begin
    stage5_nxt.carry      = stage4_r.carry;
    stage5_nxt.miss       = stage4_r.miss;
    stage5_nxt.sampled    = stage4_r.sampled;
    stage5_nxt.tile_x0    = stage4_r.tile_x0;
    stage5_nxt.tile_x1    = stage4_r.tile_x1;
    stage5_nxt.tile_y0    = stage4_r.tile_y0;
    stage5_nxt.tile_y1    = stage4_r.tile_y1;
    stage5_nxt.tile_count = COUNT_WIDTH'(stage4_r.tiles_wide) * COUNT_WIDTH'(stage4_r.tiles_high);
  end

  always_ff @(posedge i_clk) begin
    stage5_r <= stage5_nxt;
  end

  // Stage 6: decide facing and culls, swap the orientation
  bin_tri_t stage6_nxt, stage6_r;
  logic stage6_valid_r, keep_nxt, keep_r;
  logic area_zero, area_negative, front, face_culled;

  assign area_zero = area == '0;
  assign area_negative = area[AREA_WIDTH-1];
  assign front = area_negative == stage5_r.carry.cull.front_negative;
  assign face_culled = (stage5_r.carry.cull.cull == 2'(CULL_FRONT) && front) ||
      (stage5_r.carry.cull.cull == 2'(CULL_BACK) && !front);

  always_comb begin
    stage6_nxt = '0;
    stage6_nxt.kind = stage5_r.carry.kind;
    keep_nxt = 1'b1;
    if (stage5_r.carry.kind == BIN_TRIANGLE) begin
      keep_nxt = !area_zero && !face_culled && !stage5_r.miss && stage5_r.sampled;
      stage6_nxt.large_prim = (large_threshold_r != '0) &&
          (stage5_r.tile_count > COUNT_WIDTH'(large_threshold_r));
      stage6_nxt.tile_x0 = stage5_r.tile_x0;
      stage6_nxt.tile_y0 = stage5_r.tile_y0;
      stage6_nxt.tile_x1 = stage5_r.tile_x1;
      stage6_nxt.tile_y1 = stage5_r.tile_y1;
      stage6_nxt.area = area_negative ? 51'(-area) : 51'(area);
      stage6_nxt.prim_id = stage5_r.carry.prim_id;
      stage6_nxt.record.front = front;
      stage6_nxt.record.state_id = stage5_r.carry.state_id;
      stage6_nxt.record.v0 = stage5_r.carry.v0;
      stage6_nxt.record.v1 = area_negative ? stage5_r.carry.v2 : stage5_r.carry.v1;
      stage6_nxt.record.v2 = area_negative ? stage5_r.carry.v1 : stage5_r.carry.v2;
    end
  end

  always_ff @(posedge i_clk) begin
    stage6_r <= stage6_nxt;
    keep_r   <= keep_nxt;
  end

  // Advance the stage valid bits
  always_ff @(posedge i_clk) begin
    if (!pipe_rst_n) begin
      stage1_valid_r  <= 1'b0;
      stage2_valid_r  <= 1'b0;
      stage3_valid_r  <= 1'b0;
      stage4_valid_r  <= 1'b0;
      stage5_valid_r  <= 1'b0;
      stage6_valid_r  <= 1'b0;
    end else begin
      stage1_valid_r <= emit;
      stage2_valid_r <= stage1_valid_r;
      stage3_valid_r <= stage2_valid_r;
      stage4_valid_r <= stage3_valid_r;
      stage5_valid_r <= stage4_valid_r;
      stage6_valid_r <= stage5_valid_r;
    end
  end

  // Count each triangle beat once, when its triangle goes out or when it is dropped unsent. The
  // pulse is kept out of the abort clear, because a drop can remove a beat in the clear clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_perf_triangle <= 1'b0;
    end else begin
      o_perf_triangle <= (emit && emit_kind == BIN_TRIANGLE) ||
          (dropping && head_valid && !head.user.marker && !tri_sent_r);
    end
  end

  assign pipe_empty = !stage1_valid_r && !stage2_valid_r && !stage3_valid_r && !stage4_valid_r &&
      !stage5_valid_r && !stage6_valid_r;

  // Buffer the output. Items enter the pipeline only against credits, so every
  // item has a place and the stages never stall.
  logic out_push, out_push_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;

  assign cull_release = stage6_valid_r && !keep_r;
  assign out_push = stage6_valid_r && keep_r;
  assign out_pop = o_bin_tri_valid && i_bin_tri_ready;
  assign o_perf_culled = cull_release;

  bkn_fifo #(
      .WIDTH($bits(bin_tri_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (pipe_rst_n),
      .i_push_valid(out_push),
      .o_push_ready(out_push_ready),
      .i_push_data (stage6_r),
      .o_pop_valid (o_bin_tri_valid),
      .i_pop_ready (i_bin_tri_ready),
      .o_pop_data  (o_bin_tri),
      .o_count     (out_count)
  );

`ifdef BKN_ASSERT
  // Check that a stalled beat is held, unless the block's reset is low at the stall edge or the next
  // one. The unit sees such an edge as its own reset one edge later, so the check waits for that.
  logic  stream_stall_r;
  beat_t stream_beat_r;
  logic  stream_broken_r;

  always_ff @(posedge i_clk) begin
    stream_stall_r  <= i_tri_tvalid && !o_tri_tready;
    stream_beat_r   <= in_beat;
    stream_broken_r <= i_rst_n && stream_stall_r && !(i_tri_tvalid && in_beat == stream_beat_r);
  end

  a_stream_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stream_broken_r);

  // Check that beats are taken only for a started pass, up to one TLAST
  logic pass_last_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_start) pass_last_taken_r <= 1'b0;
    else if (last_push) pass_last_taken_r <= 1'b1;
  end

  a_stream_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stream_push |-> (pass_state_r == PASS_RUN || pass_state_r == PASS_DROP) && !pass_last_taken_r);
  a_stream_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stream_open_r == ((pass_state_r == PASS_RUN || pass_state_r == PASS_DROP) && !pass_last_taken_r));
  a_start_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_start |-> !head_valid);
  a_end_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_end |-> pass_last_taken_r);

  // Check the strip reservations against the list writer's slots
  a_open_owed :
  assert property (@(posedge i_clk) disable iff (!pipe_rst_n) i_strip_opened |-> opens_owed_r != '0);
  a_owed_start :
  assert property (@(posedge i_clk) disable iff (!pipe_rst_n) owed_start != '0 |-> opens_owed_r == '0);
  a_strip_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !strip_reserved_r && !abort_r.cancel |-> strip_running && $past(!slot_room));

  // Check the output handshake
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!pipe_rst_n)
    o_bin_tri_valid && !i_bin_tri_ready |=> o_bin_tri_valid && $stable(
      o_bin_tri
  ));

  // Check the credits
  a_credit_count :
  assert property (@(posedge i_clk) disable iff (!pipe_rst_n)
    32'(credit_r) == 32'(stage1_valid_r) + 32'(stage2_valid_r) + 32'(stage3_valid_r) +
      32'(stage4_valid_r) + 32'(stage5_valid_r) + 32'(stage6_valid_r) + 32'(out_count));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_push_ready);

  // Check that the pass state holds while a pass is open
  a_pass_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_state_r != PASS_IDLE && i_bin_valid && $past(
      i_bin_valid
  ) |-> $stable(
      i_bin_pass
  ));
  a_strip_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_state_r == PASS_RUN && strip_mode_r |-> strip_height_r != '0);

  // Check binned triangles
  a_tile_box :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bin_tri_valid && o_bin_tri.kind == BIN_TRIANGLE |->
      o_bin_tri.tile_x0 <= o_bin_tri.tile_x1 && o_bin_tri.tile_y0 <= o_bin_tri.tile_y1 &&
      o_bin_tri.area != '0);
  a_token_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bin_tri_valid |-> o_bin_tri.kind != 2'd3);
`endif

endmodule
