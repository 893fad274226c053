// Quad dispatch and order proof wrapper

`include "formal_defs.svh"

`define FORMAL_DISPATCH_LANE(l) u_dispatch.g_lane[l].u_lane
`define FORMAL_ORDER_LANE(l) u_order.g_lane[l].u_lane

module formal_quad_order
  import bkn_pkg::*;
#(
    parameter int unsigned TAGS = 4,
    parameter int unsigned CREDITS = 4,
    parameter int unsigned PRIM_SLOT_COUNT = 4,
    parameter int unsigned TILE_SLOT_COUNT = 4,
    parameter int unsigned POSITION_BITS = 1,
    localparam int unsigned TAG_BITS = $clog2(TAGS),
    localparam int unsigned SLOT_BITS = $clog2(TILE_SLOT_COUNT)
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    // Depth unit side, per lane
    input logic          [      LANES-1:0]                  i_zs_valid,
    input pair_kind_e    [      LANES-1:0]                  i_zs_kind,
    input logic          [      LANES-1:0][  SLOT_BITS-1:0] i_zs_slot,
    input logic          [      LANES-1:0]                  i_zs_copy,
    input logic          [      LANES-1:0][            3:0] i_zs_mask,
    input logic          [      LANES-1:0][            7:0] i_zs_sequence,
    input logic          [      LANES-1:0]                  i_zs_late,
    // Primitive tokens from the rasterizer
    input logic                                             i_token_valid,
    input logic          [            7:0]                  i_token_sequence,
    // Shader array handshakes
    input logic          [      LANES-1:0]                  i_quad_ready,
    input logic                                             i_prim_ready,
    // Modes of the two rendering copies and the state written to them
    input samples_e      [            1:0]                  i_pass_samples,
    input logic          [            1:0][            1:0] i_pass_targets_m1,
    input color_format_e [            1:0][MAX_TARGETS-1:0] i_pass_format,
    input logic                                             i_state_valid,
    input logic                                             i_state_bin_copy,
    input logic                                             i_state_copy,
    input logic          [MAX_TARGETS-1:0]                  i_state_blend,
    input logic                                             i_state_writes_depth,
    input logic                                             i_state_may_discard,
    // Quad return, per lane
    input logic          [      LANES-1:0]                  i_ret_valid,
    input logic          [      LANES-1:0][   TAG_BITS-1:0] i_ret_tag,
    input logic          [      LANES-1:0][            1:0] i_ret_target,
    input logic          [      LANES-1:0]                  i_ret_last
);

  // Bounds: the specification's retire latency, and the parked bound of the ordering model at CREDITS entries
  localparam int unsigned RETIRE_BOUND = 10;
  localparam int unsigned BLEND_WRITE = 6;
  localparam int unsigned PARK_BOUND = RETURN_FRAME_CLOCKS * CREDITS + 6 + RETIRE_BOUND;
  localparam int unsigned AGE_WIDTH = $clog2(PARK_BOUND + 2);
  localparam int unsigned QUEUE_DEPTH = 5;
  localparam int unsigned COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned LAST_BEAT_END = RETURN_FRAME_CLOCKS - RETURN_RESERVED_CLOCKS;
  localparam int unsigned HELD_WIDTH = $clog2(LANES * TAGS * MAX_TARGETS + CREDITS + 1);
  localparam int unsigned ZS_BITS = SLOT_BITS + 16;
  localparam int unsigned TABLE_DEPTH = TILE_SLOT_COUNT << (2 * POSITION_BITS);
  localparam int unsigned TABLE_ADDR_WIDTH = $clog2(TABLE_DEPTH);

  typedef logic [AGE_WIDTH-1:0] age_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  // Table address of the one quad position that a lane has in a 4x4-pixel tile
  function automatic logic [TABLE_ADDR_WIDTH-1:0] position_addr(logic [SLOT_BITS-1:0] slot);
    return TABLE_ADDR_WIDTH'(slot) << (2 * POSITION_BITS);
  endfunction

  // First clock is in reset
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;
`else
  logic init_r;

  assign init_r = 1'b0;
`endif

  `FORMAL_ASSUME(as_init_reset, !init_r || !i_rst_n)

  // Build the unit inputs
  zs_quad_t       [      LANES-1:0] zs_quad;
  logic           [      LANES-1:0] zs_ready;
  prim_token_t                      token;
  logic                             token_ready;
  pass_t          [PASS_COPIES-1:0] rnd_pass;
  state_write_t                     state_write;
  quad_return_t   [      LANES-1:0] ret;
  logic           [      LANES-1:0] issue_valid;
  issue_t         [      LANES-1:0] issue;
  logic           [      LANES-1:0] retire_valid;
  retire_t        [      LANES-1:0] retire;
  logic           [      LANES-1:0] quad_valid;
  quad_dispatch_t [      LANES-1:0] quad;
  logic           [      LANES-1:0] beat_valid;
  retire_beat_t   [      LANES-1:0] beat;
  logic                             prim_valid;
  prim_planes_t                     prim;
  logic                             slot_done_valid;
  tile_slot_t                       slot_done;
  logic                             protocol_error;
  logic                             order_quiet;
  credit_count_t  [      LANES-1:0] credit_return;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      zs_quad[lane]               = '0;
      zs_quad[lane].kind          = i_zs_kind[lane];
      zs_quad[lane].job.copy      = copy_t'(i_zs_copy[lane]);
      zs_quad[lane].job.slot      = tile_slot_t'(i_zs_slot[lane]);
      zs_quad[lane].qx            = quad_coord_t'(lane % 2);
      zs_quad[lane].qy            = quad_coord_t'(lane / 2);
      zs_quad[lane].mask          = quad_mask_t'(i_zs_mask[lane]);
      zs_quad[lane].prim_sequence = i_zs_sequence[lane];
      zs_quad[lane].late          = i_zs_late[lane];
    end
    token = '0;
    token.prim_sequence = i_token_sequence;
    rnd_pass = '0;
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      rnd_pass[copy].desc.samples    = i_pass_samples[copy];
      rnd_pass[copy].desc.targets_m1 = i_pass_targets_m1[copy];
      for (int target = 0; target < MAX_TARGETS; target++) begin
        rnd_pass[copy].desc.target[target].format = i_pass_format[copy][target];
      end
    end
    state_write = '0;
    state_write.bin_copy = i_state_bin_copy;
    state_write.copy = copy_t'(i_state_copy);
    state_write.state.writes_depth = i_state_writes_depth;
    state_write.state.may_discard = i_state_may_discard;
    for (int target = 0; target < MAX_TARGETS; target++) begin
      state_write.state.blend[target].enable = i_state_blend[target];
    end
    // Mark each beat's colour with its tag and target, so that retired beats can be told apart
    for (int lane = 0; lane < LANES; lane++) begin
      ret[lane]               = '0;
      ret[lane].tag           = tag_t'(i_ret_tag[lane]);
      ret[lane].target        = i_ret_target[lane];
      ret[lane].last          = i_ret_last[lane];
      ret[lane].color[0][7:0] = 8'(i_ret_tag[lane]);
      ret[lane].color[0][9:8] = i_ret_target[lane];
    end
  end

  bkn_quad_dispatch #(
      .TAGS           (TAGS),
      .CREDITS        (CREDITS),
      .PRIM_SLOT_COUNT(PRIM_SLOT_COUNT),
      .TILE_SLOT_COUNT(TILE_SLOT_COUNT),
      .POSITION_BITS  (POSITION_BITS)
  ) u_dispatch (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_abort            ('0),
      .i_zs_quad_valid    (i_zs_valid),
      .o_zs_quad_ready    (zs_ready),
      .i_zs_quad          (zs_quad),
      .i_prim_token_valid (i_token_valid),
      .o_prim_token_ready (token_ready),
      .i_prim_token       (token),
      .o_issue_valid      (issue_valid),
      .o_issue            (issue),
      .i_retire_valid     (retire_valid),
      .i_retire           (retire),
      .i_credit_return    (credit_return),
      .o_quad_valid       (quad_valid),
      .i_quad_ready       (i_quad_ready),
      .o_quad             (quad),
      .o_prim_valid       (prim_valid),
      .i_prim_ready       (i_prim_ready),
      .o_prim             (prim),
      .i_rnd_valid        ('1),
      .i_rnd_pass         (rnd_pass),
      .i_state_write_valid(i_state_valid),
      .i_state_write      (state_write)
  );

  bkn_quad_order #(
      .TAGS           (TAGS),
      .TILE_SLOT_COUNT(TILE_SLOT_COUNT),
      .POSITION_BITS  (POSITION_BITS),
      .CREDITS        (CREDITS)
  ) u_order (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_abort            ('0),
      .o_quiet            (order_quiet),
      .i_ret_valid        (i_ret_valid),
      .i_ret              (ret),
      .i_issue_valid      (issue_valid),
      .i_issue            (issue),
      .o_retire_valid     (retire_valid),
      .o_retire           (retire),
      .o_credit_return    (credit_return),
      .o_retire_beat_valid(beat_valid),
      .o_retire_beat      (beat),
      .o_slot_done_valid  (slot_done_valid),
      .o_slot_done        (slot_done),
      .o_protocol_error   (protocol_error),
      .i_state_write_valid(i_state_valid),
      .i_state_write      (state_write)
  );

  // -------------------------------------------------------------------------
  // Rasterizer side: tokens in order, quads of taken tokens in order per lane

  logic [8:0] tokens_r;
  logic [LANES-1:0][8:0] floor_r;
  logic token_take;
  logic [LANES-1:0] zs_take;
  logic [LANES-1:0][7:0] distance;
  logic held_token_r;
  logic [7:0] held_sequence_r;
  logic [LANES-1:0] held_zs_r;
  logic [LANES-1:0][ZS_BITS-1:0] held_zs_data_r;
  logic [LANES-1:0][ZS_BITS-1:0] zs_data;

  assign token_take = i_token_valid && token_ready;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      zs_take[lane] = i_zs_valid[lane] && zs_ready[lane];
      distance[lane] = tokens_r[7:0] - i_zs_sequence[lane];
      zs_data[lane] = {
        i_zs_kind[lane],
        i_zs_slot[lane],
        i_zs_copy[lane],
        i_zs_mask[lane],
        i_zs_sequence[lane],
        i_zs_late[lane]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_r     <= '0;
      floor_r      <= '0;
      held_token_r <= 1'b0;
      held_zs_r    <= '0;
    end else begin
      tokens_r     <= tokens_r + 9'(token_take);
      held_token_r <= i_token_valid && !token_ready;
      for (int lane = 0; lane < LANES; lane++) begin
        held_zs_r[lane] <= i_zs_valid[lane] && !zs_ready[lane];
        if (zs_take[lane]) floor_r[lane] <= tokens_r - 9'(distance[lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    held_sequence_r <= i_token_sequence;
    held_zs_data_r  <= zs_data;
  end

  `FORMAL_ASSUME(as_token_sequence, !i_token_valid || i_token_sequence == tokens_r[7:0])
  `FORMAL_ASSUME(as_token_hold,
                 !held_token_r || (i_token_valid && i_token_sequence == held_sequence_r))
  `FORMAL_ASSUME(as_samples,
                 i_pass_samples[0] != samples_e'(2'd3) && i_pass_samples[1] != samples_e'(2'd3))

  for (genvar lane = 0; lane < LANES; lane++) begin : g_raster
    `FORMAL_ASSUME(as_zs_hold,
                   !held_zs_r[lane] || (i_zs_valid[lane] && zs_data[lane] == held_zs_data_r[lane]))
    `FORMAL_ASSUME(as_zs_mask,
                   !i_zs_valid[lane] || i_zs_kind[lane] != PAIR_TRIANGLE || i_zs_mask[lane] != '0)
    // A quad names a taken token, and a tile token or lane marker the next token or a taken one, never
    // older than the token of the lane's last item. A token named ahead of the next one is handled
    // like the next one, so it needs no case of its own.
    `FORMAL_ASSUME(as_zs_token,
                   !i_zs_valid[lane] || (9'(distance[lane]) <= tokens_r - floor_r[lane] &&
        (i_zs_kind[lane] != PAIR_TRIANGLE || distance[lane] != 8'd0)))
  end

`ifdef FORMAL_ONE_LANE
  // Keep lanes 1 to 3 idle in the cover task, because its cover points are all on lane 0 and the
  // solver reaches them far sooner without the other lanes' traffic
  for (genvar lane = 1; lane < LANES; lane++) begin : g_one_lane
    `FORMAL_ASSUME(as_one_lane, !i_zs_valid[lane] && !i_ret_valid[lane])
  end
`endif

  // -------------------------------------------------------------------------
  // Quads accepted per lane, in order, with their number at their position

  typedef struct packed {
    logic [SLOT_BITS-1:0] slot;
    logic [3:0]           mask;
    ticket_t              seq;
  } accepted_t;

  accepted_t [LANES-1:0][QUEUE_DEPTH-1:0] queue_r;
  count_t [LANES-1:0] queue_count_r;
  ticket_t [LANES-1:0][TILE_SLOT_COUNT-1:0] issued_r;
  ticket_t [LANES-1:0][TILE_SLOT_COUNT-1:0] retired_r;
  ticket_t [LANES-1:0][TILE_SLOT_COUNT-1:0] passed;
  logic [LANES-1:0][TILE_SLOT_COUNT-1:0][TAG_BITS-1:0] last_tag_r;
  logic [LANES-1:0] quad_take;
  logic [LANES-1:0] zs_triangle;
  accepted_t [LANES-1:0] queue_head;

  // Oldest waiting quad of each lane
  logic [LANES-1:0][SLOT_BITS-1:0] head_slot;
  logic [LANES-1:0][3:0] head_mask;
  ticket_t [LANES-1:0] head_seq;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      head_slot[lane] = queue_r[lane][0].slot;
      head_mask[lane] = queue_r[lane][0].mask;
      head_seq[lane]  = queue_r[lane][0].seq;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      quad_take[lane]   = quad_valid[lane] && i_quad_ready[lane];
      zs_triangle[lane] = zs_take[lane] && i_zs_kind[lane] == PAIR_TRIANGLE;
      queue_head[lane]  = queue_r[lane][0];
    end
  end

  // Quads in the shader array and the order unit, per lane and tag
  logic [LANES-1:0][TAGS-1:0] busy_r;
  logic [LANES-1:0][TAGS-1:0] done_r;
  logic [LANES-1:0][TAGS-1:0][1:0] targets_m1_r;
  interval_t [LANES-1:0][TAGS-1:0] interval_r;
  logic [LANES-1:0][TAGS-1:0][1:0] next_r;
  logic [LANES-1:0][TAGS-1:0][1:0] beats_out_r;
  logic [LANES-1:0][TAGS-1:0][SLOT_BITS-1:0] slot_r;
  ticket_t [LANES-1:0][TAGS-1:0] seq_r;
  logic [LANES-1:0][TAGS-1:0][3:0] mask_r;
  logic [LANES-1:0][TAGS-1:0][2:0] held_r;
  logic [LANES-1:0][TAGS-1:0] independent_r;
  age_t [LANES-1:0][TAGS-1:0] age_r;
  logic [LANES-1:0][TILE_SLOT_COUNT-1:0][2:0] since_retire_r;
  logic [LANES-1:0][TAGS-1:0] head_ready;

  logic [LANES-1:0][TAG_BITS-1:0] quad_tag;
  logic [LANES-1:0][TAG_BITS-1:0] retire_tag;
  logic [LANES-1:0][TAG_BITS-1:0] beat_tag;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      quad_tag[lane]   = TAG_BITS'(quad[lane].tag);
      retire_tag[lane] = TAG_BITS'(retire[lane].tag);
      beat_tag[lane]   = TAG_BITS'(beat[lane].color[0][7:0]);
      for (int tag = 0; tag < TAGS; tag++) begin
        head_ready[lane][tag] = busy_r[lane][tag] && done_r[lane][tag] &&
            (seq_r[lane][tag] == retired_r[lane][slot_r[lane][tag]] || independent_r[lane][tag]);
      end
    end
  end

  // Retire ticket of each position: the ticket of its oldest quad not retired, in flight or waiting
  // in dispatch, and the same once this clock's retire has passed
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
        ticket_t oldest;
        ticket_t oldest_after;
        oldest = '0;
        oldest_after = '0;
        for (int tag = 0; tag < TAGS; tag++) begin
          if (busy_r[lane][tag] && 32'(slot_r[lane][tag]) == slot) begin
            ticket_t age;
            age = issued_r[lane][slot] - seq_r[lane][tag];
            if (age > oldest) oldest = age;
            if (age > oldest_after && !(retire_valid[lane] && 32'(retire_tag[lane]) == tag)) oldest_after = age;
          end
        end
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          if (entry < 32'(queue_count_r[lane]) && 32'(queue_r[lane][entry].slot) == slot) begin
            ticket_t age;
            age = issued_r[lane][slot] - queue_r[lane][entry].seq;
            if (age > oldest) oldest = age;
            if (age > oldest_after) oldest_after = age;
          end
        end
        retired_r[lane][slot] = issued_r[lane][slot] - oldest;
        passed[lane][slot] = issued_r[lane][slot] - oldest_after;
      end
    end
  end

  // A retire or beat ahead of the retire ticket is allowed to an independent quad whose samples miss
  // every earlier quad's still in flight at its position
  logic [LANES-1:0] retire_apart;
  logic [LANES-1:0] beat_apart;
  logic [LANES-1:0] take_apart;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      retire_apart[lane] = independent_r[lane][retire_tag[lane]];
      beat_apart[lane] = independent_r[lane][beat_tag[lane]];
      take_apart[lane] = 1'b1;
      for (int tag = 0; tag < TAGS; tag++) begin
        if (busy_r[lane][tag] && slot_r[lane][tag] == slot_r[lane][retire_tag[lane]] &&
            ticket_t'(seq_r[lane][tag] - retired_r[lane][slot_r[lane][tag]]) <
            ticket_t'(seq_r[lane][retire_tag[lane]] - retired_r[lane][slot_r[lane][tag]]) &&
            (mask_r[lane][tag] & mask_r[lane][retire_tag[lane]]) != '0)
          retire_apart[lane] = 1'b0;
        if (busy_r[lane][tag] && slot_r[lane][tag] == slot_r[lane][beat_tag[lane]] &&
            ticket_t'(seq_r[lane][tag] - retired_r[lane][slot_r[lane][tag]]) <
            ticket_t'(seq_r[lane][beat_tag[lane]] - retired_r[lane][slot_r[lane][tag]]) &&
            (mask_r[lane][tag] & mask_r[lane][beat_tag[lane]]) != '0)
          beat_apart[lane] = 1'b0;
        if (busy_r[lane][tag] && slot_r[lane][tag] == queue_head[lane].slot &&
            (mask_r[lane][tag] & queue_head[lane].mask) != '0)
          take_apart[lane] = 1'b0;
      end
      if (ticket_t'(queue_head[lane].seq - retired_r[lane][queue_head[lane].slot]) > ticket_t'(ORDER_WINDOW))
        take_apart[lane] = 1'b0;
    end
  end

  // A quad with credits gives them back two clocks after the later of its predecessor's retire
  // notice and its own dispatch, when none of its beats has returned by the clock after that
  logic [LANES-1:0][TAGS-1:0] give_event;
  logic [LANES-1:0][TAGS-1:0] give_first_r;
  logic [LANES-1:0][TAGS-1:0] give_second_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        logic returning;
        logic behind_retire;
        logic taken_free;
        returning = i_ret_valid[lane] && 32'(i_ret_tag[lane]) == tag;
        behind_retire = retire_valid[lane] && busy_r[lane][tag] && held_r[lane][tag] != '0 &&
            next_r[lane][tag] == '0 && !done_r[lane][tag] && slot_r[lane][tag] == slot_r[lane][retire_tag[lane]] &&
            seq_r[lane][tag] != retired_r[lane][slot_r[lane][tag]] &&
            seq_r[lane][tag] == passed[lane][slot_r[lane][tag]];
        taken_free = quad_take[lane] && 32'(quad_tag[lane]) == tag && issue[lane].parked &&
            queue_head[lane].seq == passed[lane][queue_head[lane].slot];
        give_event[lane][tag] = (behind_retire || taken_free) && !returning;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      give_first_r  <= '0;
      give_second_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int tag = 0; tag < TAGS; tag++) begin
          give_first_r[lane][tag]  <= give_event[lane][tag];
          give_second_r[lane][tag] <= give_first_r[lane][tag] && !(i_ret_valid[lane] && 32'(i_ret_tag[lane]) == tag);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
      issued_r      <= '0;
      last_tag_r    <= '0;
      busy_r        <= '0;
      done_r        <= '0;
      age_r         <= '0;
      since_retire_r <= '1;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        // Clocks since the last retire notice at each position, up to 7
        for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
          if (retire_valid[lane] && 32'(slot_r[lane][retire_tag[lane]]) == slot) since_retire_r[lane][slot] <= '0;
          else if (since_retire_r[lane][slot] != '1) since_retire_r[lane][slot] <= since_retire_r[lane][slot] + 1'b1;
        end

        // Keep accepted quads until they leave for the shader array
        if (quad_take[lane]) begin
          for (int entry = 0; entry < QUEUE_DEPTH - 1; entry++)
          queue_r[lane][entry] <= queue_r[lane][entry+1];
        end
        if (zs_triangle[lane]) begin
          queue_r[lane][queue_count_r[lane]-count_t'(quad_take[lane])] <= '{
              slot: i_zs_slot[lane],
              mask: i_zs_mask[lane],
              seq: issued_r[lane][i_zs_slot[lane]]
          };
          issued_r[lane][i_zs_slot[lane]] <= issued_r[lane][i_zs_slot[lane]] + 1'b1;
        end
        queue_count_r[lane] <= queue_count_r[lane] + count_t'(zs_triangle[lane]) - count_t'(quad_take[lane]);

        // Age quads that hold their position's turn with every beat returned
        for (int tag = 0; tag < TAGS; tag++) begin
          if (!head_ready[lane][tag] || (retire_valid[lane] && retire_tag[lane] == tag))
            age_r[lane][tag] <= '0;
          else if (age_r[lane][tag] != '1) age_r[lane][tag] <= age_r[lane][tag] + 1'b1;
        end

        // Credits given back early
        for (int tag = 0; tag < TAGS; tag++) begin
          if (give_second_r[lane][tag]) held_r[lane][tag] <= '0;
        end

        // Returned beats
        if (i_ret_valid[lane]) begin
          next_r[lane][i_ret_tag[lane]] <= next_r[lane][i_ret_tag[lane]] + 1'b1;
          if (i_ret_last[lane]) done_r[lane][i_ret_tag[lane]] <= 1'b1;
        end

        // Retired beats and quads
        if (beat_valid[lane])
          beats_out_r[lane][beat_tag[lane]] <= beats_out_r[lane][beat_tag[lane]] + 1'b1;
        if (retire_valid[lane]) busy_r[lane][retire_tag[lane]] <= 1'b0;

        // Dispatched quads
        if (quad_take[lane]) begin
          busy_r[lane][quad_tag[lane]] <= 1'b1;
          done_r[lane][quad_tag[lane]] <= 1'b0;
          targets_m1_r[lane][quad_tag[lane]] <= quad[lane].targets_m1;
          interval_r[lane][quad_tag[lane]] <= quad[lane].interval;
          next_r[lane][quad_tag[lane]] <= '0;
          beats_out_r[lane][quad_tag[lane]] <= '0;
          slot_r[lane][quad_tag[lane]] <= queue_head[lane].slot;
          seq_r[lane][quad_tag[lane]] <= queue_head[lane].seq;
          mask_r[lane][quad_tag[lane]] <= queue_head[lane].mask;
          if (!issue[lane].independent) last_tag_r[lane][queue_head[lane].slot] <= quad_tag[lane];
          held_r[lane][quad_tag[lane]]       <= issue[lane].parked ? 3'(quad[lane].targets_m1) + 3'd1 : 3'd0;
          independent_r[lane][quad_tag[lane]] <= issue[lane].independent;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Shader array side: return rules

  logic [5:0] frame_r;
  logic [LANES-1:0][2:0] since_r;
  interval_t [LANES-1:0] last_interval_r;
  interval_t [LANES-1:0] prior_interval_r;

  // Frame position 0 is the clock after the last edge that sees reset. In the block the unit's reset
  // comes from a flop, so that clock is the block's first clock after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r          <= '0;
      since_r          <= '1;
      last_interval_r  <= {LANES{interval_t'(1)}};
      prior_interval_r <= {LANES{interval_t'(1)}};
    end else begin
      frame_r <= frame_r + 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_ret_valid[lane]) begin
          since_r[lane]          <= 3'd1;
          last_interval_r[lane]  <= interval_r[lane][i_ret_tag[lane]];
          prior_interval_r[lane] <= last_interval_r[lane];
        end else if (since_r[lane] != '1) begin
          since_r[lane] <= since_r[lane] + 3'd1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_shader
    `FORMAL_ASSUME(as_ret_reset, !i_ret_valid[lane] || i_rst_n)
    `FORMAL_ASSUME(
        as_ret_tag,
        !i_ret_valid[lane] || (busy_r[lane][i_ret_tag[lane]] && !done_r[lane][i_ret_tag[lane]]))
    `FORMAL_ASSUME(as_ret_target,
                   !i_ret_valid[lane] ||
        (i_ret_target[lane] == next_r[lane][i_ret_tag[lane]] &&
         i_ret_last[lane] == (next_r[lane][i_ret_tag[lane]] == targets_m1_r[lane][i_ret_tag[lane]])))
    // The previous beat's interval has passed
    `FORMAL_ASSUME(as_ret_interval,
                   !i_ret_valid[lane] || 32'(since_r[lane]) >= 32'(last_interval_r[lane]))
    // No beat runs into the reserved clocks of its frame
    `FORMAL_ASSUME(as_ret_frame,
                   !i_ret_valid[lane] ||
        7'(frame_r) + 7'(interval_r[lane][i_ret_tag[lane]]) <= 7'(LAST_BEAT_END))
  end

  // -------------------------------------------------------------------------
  // Properties

  // Credits held by quads in flight
  logic [HELD_WIDTH-1:0] credits_held;

  always_comb begin
    credits_held = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (busy_r[lane][tag]) credits_held = credits_held + HELD_WIDTH'(held_r[lane][tag]);
      end
    end
  end

  // Retire notices on their way to dispatch, which applies them five clocks late and frees their
  // tags and credits then
  localparam int unsigned NOTICE_DELAY = 5;

  logic    [NOTICE_DELAY-1:0][LANES-1:0] notice_valid_r;
  retire_t [NOTICE_DELAY-1:0][LANES-1:0] notice_r;
  logic    [  HELD_WIDTH-1:0]            credits_noticed;
  logic    [       LANES-1:0][ TAGS-1:0] tag_noticed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_valid_r <= '0;
    end else begin
      notice_valid_r <= {notice_valid_r[NOTICE_DELAY-2:0], retire_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    notice_r <= {notice_r[NOTICE_DELAY-2:0], retire};
  end

  always_comb begin
    credits_noticed = '0;
    tag_noticed = '0;
    for (int stage = 0; stage < NOTICE_DELAY; stage++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (notice_valid_r[stage][lane]) begin
          credits_noticed = credits_noticed + HELD_WIDTH'(notice_r[stage][lane].credits);
          tag_noticed[lane][TAG_BITS'(notice_r[stage][lane].tag)] = 1'b1;
        end
      end
    end
  end

  // Free tags of dispatch, and the tag that waits in its output register
  logic [LANES-1:0][TAGS-1:0] tag_free;
  logic [LANES-1:0][TAGS-1:0] tag_staged;

  // Credits granted to a quad that waits in dispatch's output register
  logic [LANES-1:0][3:0] credits_staged;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_tags
    issue_t out_issue;
    issue_t skid_issue;
    logic   out_valid;
    logic   skid_valid;

    assign tag_free[lane] = `FORMAL_DISPATCH_LANE(lane).tag_free_r;
    assign out_valid = `FORMAL_DISPATCH_LANE(lane).u_out.out_valid_r && (out_issue.kind == PAIR_TRIANGLE);
    assign skid_valid = `FORMAL_DISPATCH_LANE(lane).u_out.skid_valid_r && (skid_issue.kind == PAIR_TRIANGLE);
    assign out_issue = `FORMAL_DISPATCH_LANE(lane).u_out.out_data_r;
    assign skid_issue = `FORMAL_DISPATCH_LANE(lane).u_out.skid_data_r;
    assign credits_staged[lane] = ((out_valid && out_issue.parked) ? 3'(out_issue.targets_m1) + 3'd1 : 3'd0) +
        ((skid_valid && skid_issue.parked) ? 3'(skid_issue.targets_m1) + 3'd1 : 3'd0);
    for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
      assign tag_staged[lane][tag] = (out_valid && 32'(out_issue.tag) == tag) ||
          (skid_valid && 32'(skid_issue.tag) == tag);
    end
  end

  // Credits given back early in this clock by the rule
  logic [LANES-1:0][HELD_WIDTH-1:0] credits_given;

  always_comb begin
    credits_given = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (give_second_r[lane][tag]) credits_given[lane] = credits_given[lane] + HELD_WIDTH'(held_r[lane][tag]);
      end
    end
  end

  logic [$clog2(CREDITS+1)-1:0] credits_free;
  logic order_walk;

  assign order_walk = u_order.init_valid_r;

  assign credits_free = u_dispatch.credits_r;

  `FORMAL_ASSERT(a_credits_conserved,
                 !i_rst_n || HELD_WIDTH'(credits_free) + credits_held + credits_noticed +
                 HELD_WIDTH'(credits_staged[0]) + HELD_WIDTH'(credits_staged[1]) + HELD_WIDTH'(credits_staged[2]) +
                 HELD_WIDTH'(credits_staged[3]) == HELD_WIDTH'(CREDITS))
  `FORMAL_ASSERT(a_no_protocol_error, !i_rst_n || !protocol_error)

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    // Dispatch forwards the accepted quads in order, each with a free tag
    `FORMAL_ASSERT(a_dispatch_expected, !i_rst_n || !quad_take[lane] || queue_count_r[lane] != '0)
    `FORMAL_ASSERT(a_dispatch_quad,
                   !i_rst_n || !quad_take[lane] ||
        (quad[lane].qx == quad_coord_t'(lane % 2) && quad[lane].qy == quad_coord_t'(lane / 2) &&
         quad[lane].mask == quad_mask_t'(queue_head[lane].mask)))
    `FORMAL_ASSERT(a_dispatch_tag_free,
                   !i_rst_n || !quad_take[lane] ||
        (32'(quad[lane].tag) < TAGS && !busy_r[lane][quad_tag[lane]]))
    `FORMAL_ASSERT(a_queue_room,
                   !i_rst_n || !zs_triangle[lane] || 32'(queue_count_r[lane]) < QUEUE_DEPTH)

    // The order unit learns each dispatched quad at its handshake
    `FORMAL_ASSERT(
        a_issue_with_quad,
        !i_rst_n || (issue_valid[lane] && issue[lane].kind == PAIR_TRIANGLE) == quad_take[lane])
    `FORMAL_ASSERT(a_issue_fields,
                   !i_rst_n || !quad_take[lane] ||
        (issue[lane].tag == quad[lane].tag && issue[lane].job.slot == tile_slot_t'(queue_head[lane].slot) &&
         issue[lane].qx == quad[lane].qx && issue[lane].qy == quad[lane].qy && issue[lane].mask == quad[lane].mask &&
         issue[lane].targets_m1 == quad[lane].targets_m1 && issue[lane].interval == quad[lane].interval))

    // Issues meet the rules that the order lane proof assumes: none during the ticket walk, the
    // position's next ticket, an interval of one to four clocks, and for a quad with credits the tag
    // of the last ordered (free or dependent) quad issued at its position as predecessor, not handed to
    // a quad elsewhere
    `FORMAL_ASSERT(a_issue_after_walk, !i_rst_n || !issue_valid[lane] || !order_walk)
    `FORMAL_ASSERT(a_issue_ticket, !i_rst_n || !quad_take[lane] || issue[lane].ticket == queue_head[lane].seq)
    `FORMAL_ASSERT(a_issue_interval,
                   !i_rst_n || !quad_take[lane] ||
        (issue[lane].interval >= interval_t'(1) && issue[lane].interval <= interval_t'(4)))
    `FORMAL_ASSERT(a_issue_predecessor,
                   !i_rst_n || !quad_take[lane] || !issue[lane].parked ||
        (TAG_BITS'(issue[lane].predecessor) == last_tag_r[lane][queue_head[lane].slot] &&
         (!busy_r[lane][TAG_BITS'(issue[lane].predecessor)] ||
          slot_r[lane][TAG_BITS'(issue[lane].predecessor)] == queue_head[lane].slot)))

    // A quad that takes no credit has no earlier quad pending at its position, or is independent:
    // inside the retire window, and apart from the samples of every quad in flight there
    `FORMAL_ASSERT(a_unparked_first,
                   !i_rst_n || !quad_take[lane] || issue[lane].parked || issue[lane].independent ||
        queue_head[lane].seq == retired_r[lane][queue_head[lane].slot])
    `FORMAL_ASSERT(a_independent_apart,
                   !i_rst_n || !quad_take[lane] || !issue[lane].independent || (!issue[lane].parked && take_apart[lane]))

    // The predecessor of a quad that takes no credit has had its last beat written by blend, which
    // happens BLEND_WRITE clocks after its retire notice. The count starts in the clock after the notice.
    `FORMAL_ASSERT(a_unparked_written,
                   !i_rst_n || !quad_take[lane] || issue[lane].parked || issue[lane].independent ||
        32'(since_retire_r[lane][queue_head[lane].slot]) >= BLEND_WRITE)

    // Quads retire per position in issue order, once each, after all their beats
    `FORMAL_ASSERT(a_retire_in_flight,
                   !i_rst_n || !retire_valid[lane] ||
        (busy_r[lane][retire_tag[lane]] && done_r[lane][retire_tag[lane]]))
    `FORMAL_ASSERT(a_retire_order,
                   !i_rst_n || !retire_valid[lane] || retire_apart[lane] ||
        seq_r[lane][retire_tag[lane]] == retired_r[lane][slot_r[lane][retire_tag[lane]]])
    `FORMAL_ASSERT(a_retire_ticket,
                   !i_rst_n || !retire_valid[lane] || retire[lane].retire_ticket == passed[lane][slot_r[lane][retire_tag[lane]]])
    `FORMAL_ASSERT(a_retire_position,
                   !i_rst_n || !retire_valid[lane] ||
        (retire[lane].slot == tile_slot_t'(slot_r[lane][retire_tag[lane]]) &&
         retire[lane].qx == quad_coord_t'(lane % 2) && retire[lane].qy == quad_coord_t'(lane / 2)))
    `FORMAL_ASSERT(
        a_retire_credits,
        !i_rst_n || !retire_valid[lane] || retire[lane].credits == held_r[lane][retire_tag[lane]])
    `FORMAL_ASSERT(a_credit_return, !i_rst_n || 32'(credit_return[lane]) == 32'(credits_given[lane]))

    // Every returned beat retires once, in target order, with the quad's mask
    `FORMAL_ASSERT(a_beat_in_order,
                   !i_rst_n || !beat_valid[lane] ||
        (busy_r[lane][beat_tag[lane]] && beat[lane].color[0][9:8] == beat[lane].target &&
         beat[lane].target == beats_out_r[lane][beat_tag[lane]] &&
         (done_r[lane][beat_tag[lane]] ? beats_out_r[lane][beat_tag[lane]] <= targets_m1_r[lane][beat_tag[lane]]
                                       : beats_out_r[lane][beat_tag[lane]] < next_r[lane][beat_tag[lane]])))
    `FORMAL_ASSERT(a_beat_position,
                   !i_rst_n || !beat_valid[lane] ||
        (beat[lane].slot == tile_slot_t'(slot_r[lane][beat_tag[lane]]) &&
         beat[lane].qx == quad_coord_t'(lane % 2) && beat[lane].qy == quad_coord_t'(lane / 2) &&
         beat[lane].mask == quad_mask_t'(mask_r[lane][beat_tag[lane]])))
    `FORMAL_ASSERT(a_beat_turn,
                   !i_rst_n || !beat_valid[lane] || beat_apart[lane] ||
        seq_r[lane][beat_tag[lane]] == retired_r[lane][slot_r[lane][beat_tag[lane]]])
    `FORMAL_ASSERT(a_retire_with_last_beat,
                   !i_rst_n || !retire_valid[lane] ||
        (beat_valid[lane] && beat_tag[lane] == retire_tag[lane] &&
         beat[lane].target == targets_m1_r[lane][retire_tag[lane]]))

    for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
      // Free tags and tags in flight partition the lane's tags
      `FORMAL_ASSERT(
          a_tag_conserved,
          !i_rst_n || tag_free[lane][tag] != (busy_r[lane][tag] || tag_staged[lane][tag] || tag_noticed[lane][tag]))

      // A quad whose turn has come and whose beats are back retires within its bound
      `FORMAL_ASSERT(a_retire_bound,
                     !i_rst_n ||
          32'(age_r[lane][tag]) <= ((held_r[lane][tag] == '0) ? RETIRE_BOUND : PARK_BOUND))
    end
  end

  // Reachability of the cases that need dispatch, on lane 0. The lane proof's cover task reaches the
  // parked cases.
  logic beat_before_r;

  always_ff @(posedge i_clk) beat_before_r <= i_rst_n && i_ret_valid[0];

  // Each cover task takes one group, which the solver reaches far sooner than all four together.
  // Lane 0's returns are held back in the all-tags task, so that its tags stay in flight.
`ifdef FORMAL_COVER_TAGS
  `FORMAL_ASSUME(as_cover_no_return, !i_ret_valid[0])
  `FORMAL_COVER(c_all_tags, i_rst_n && busy_r[0] == '1)
`elsif FORMAL_COVER_BEATS
  `FORMAL_COVER(c_back_to_back, i_rst_n && i_ret_valid[0] && beat_before_r)
`else
  `FORMAL_COVER(
      c_wait_behind,
      i_rst_n && zs_triangle[0] && issued_r[0][i_zs_slot[0]] != retired_r[0][i_zs_slot[0]])
  `FORMAL_COVER(c_independent, i_rst_n && quad_take[0] && issue[0].independent)
`ifndef FORMAL
  `FORMAL_COVER(c_all_tags, i_rst_n && busy_r[0] == '1)
  `FORMAL_COVER(c_back_to_back, i_rst_n && i_ret_valid[0] && beat_before_r)
`endif
`endif

endmodule

`undef FORMAL_DISPATCH_LANE
`undef FORMAL_ORDER_LANE

`undef FORMAL_ASSERT
`undef FORMAL_ASSUME
`undef FORMAL_COVER
