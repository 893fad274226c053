// Quad dispatch

module bkn_quad_dispatch
  import bkn_pkg::*;
  import bkn_quad_dispatch_pkg::*;
#(
    parameter int unsigned TAGS = TAGS_PER_LANE,
    parameter int unsigned CREDITS = PARK_CREDITS,
    parameter int unsigned PRIM_SLOT_COUNT = PRIM_SLOTS,
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS,
    parameter int unsigned POSITION_BITS = 3
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  abort_t                           i_abort,
    input  logic           [      LANES-1:0] i_zs_quad_valid,
    output logic           [      LANES-1:0] o_zs_quad_ready,
    input  zs_quad_t       [      LANES-1:0] i_zs_quad,
    input  logic                             i_prim_token_valid,
    output logic                             o_prim_token_ready,
    input  prim_token_t                      i_prim_token,
    output logic           [      LANES-1:0] o_issue_valid,
    output issue_t         [      LANES-1:0] o_issue,
    input  logic           [      LANES-1:0] i_retire_valid,
    input  retire_t        [      LANES-1:0] i_retire,
    input  credit_count_t  [      LANES-1:0] i_credit_return,
    output logic           [      LANES-1:0] o_quad_valid,
    input  logic           [      LANES-1:0] i_quad_ready,
    output quad_dispatch_t [      LANES-1:0] o_quad,
    output logic                             o_prim_valid,
    input  logic                             i_prim_ready,
    output prim_planes_t                     o_prim,
    input  logic           [PASS_COPIES-1:0] i_rnd_valid,
    input  pass_t          [PASS_COPIES-1:0] i_rnd_pass,
    input  logic                             i_state_write_valid,
    input  state_write_t                     i_state_write,
    output logic           [            2:0] o_perf_parked,
    output logic                             o_perf_credit_stall
);

  localparam int unsigned TABLE_DEPTH = TILE_SLOT_COUNT << (2 * POSITION_BITS);
  localparam int unsigned TABLE_ADDR_WIDTH = $clog2(TABLE_DEPTH);
  localparam int unsigned STATE_DEPTH = PASS_COPIES * STATES;
  localparam int unsigned STATE_INDEX_WIDTH = $clog2(STATE_DEPTH);
  localparam int unsigned PRIM_SLOT_BITS = $clog2(PRIM_SLOT_COUNT);
  localparam int unsigned REF_WIDTH = $clog2(LANES * TAGS + 1);
  localparam int unsigned CREDIT_WIDTH = $clog2(CREDITS + 1);
  localparam int unsigned LANE_BITS = $clog2(LANES);

  // Token counts carry one bit above the 8-bit sequence, so a full ring of slots is told from none
  localparam int unsigned COUNT_WIDTH = 9;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  // A tile token may name a token that the rasterizer has issued but dispatch has not taken yet. Up to
  // AHEAD_LIMIT - 1 such tokens are told from old ones, so fewer tokens than that are kept open.
  localparam int unsigned AHEAD_LIMIT = 16;
  localparam int unsigned OPEN_LIMIT = (PRIM_SLOT_COUNT < 256 - AHEAD_LIMIT) ? PRIM_SLOT_COUNT : 256 - AHEAD_LIMIT;

  if ((PRIM_SLOT_COUNT > 256) || ((1 << PRIM_SLOT_BITS) != PRIM_SLOT_COUNT)) begin : g_slot_check
    $error("bkn_quad_dispatch: PRIM_SLOT_COUNT must be a power of two up to 256");
  end

  // Take the abort phases through a register, one clock after the sequencer
  abort_t abort_r;

  bkn_abort_stage u_abort (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cancel(i_abort.cancel),
      .i_clear (i_abort.clear),
      .o_cancel(abort_r.cancel),
      .o_clear (abort_r.clear)
  );

  // An abort's clear returns every table and count to its reset value
  logic rst_n;

  assign rst_n = i_rst_n && !abort_r.clear;

  // Clear the ticket tables after reset
  logic                        init_valid_r;
  logic [TABLE_ADDR_WIDTH-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      init_valid_r <= 1'b1;
      init_addr_r  <= '0;
    end else if (init_valid_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == TABLE_ADDR_WIDTH'(TABLE_DEPTH - 1)) init_valid_r <= 1'b0;
    end
  end

  // Keep blend enables and late flags of each rendering copy's states
  dispatch_flags_t flags_r[STATE_DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_state_write_valid && !i_state_write.bin_copy) begin
      flags_r[STATE_INDEX_WIDTH'({
        i_state_write.copy, i_state_write.index
      })] <=
      '{
          blend_enable: {
            i_state_write.state.blend[3].enable,
            i_state_write.state.blend[2].enable,
            i_state_write.state.blend[1].enable,
            i_state_write.state.blend[0].enable
          },
          writes_depth: i_state_write.state.writes_depth,
          may_discard: i_state_write.state.may_discard
      };
    end
  end

  // Apply each retire notice five clocks late. Blend writes a retired beat six clocks after the
  // notice and a quad leaves at the earliest two clocks after dispatch sees it, so a quad that finds
  // its position free is handed out only after its predecessor's last tile buffer write.
  localparam int unsigned NOTICE_DELAY = 5;

  logic    [NOTICE_DELAY-1:0][LANES-1:0] notice_valid_r;
  retire_t [NOTICE_DELAY-1:0][LANES-1:0] notice_r;
  logic    [       LANES-1:0]            retire_valid;
  retire_t [       LANES-1:0]            retire;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      notice_valid_r <= '0;
    end else begin
      notice_valid_r <= {notice_valid_r[NOTICE_DELAY-2:0], i_retire_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    notice_r <= {notice_r[NOTICE_DELAY-2:0], i_retire};
  end

  assign retire_valid = notice_valid_r[NOTICE_DELAY-1];
  assign retire = notice_r[NOTICE_DELAY-1];

  // Lanes
  logic            [LANES-1:0]                        accept_valid;
  prim_slot_t      [LANES-1:0]                        accept_slot;
  logic            [LANES-1:0][STATE_INDEX_WIDTH-1:0] state_index;
  dispatch_flags_t [LANES-1:0]                        state_flags;
  logic            [LANES-1:0]                        credit_request;
  logic            [LANES-1:0][                  2:0] credit_need;
  logic            [LANES-1:0]                        credit_grant;
  logic                                               unsent_valid;
  logic                                               prim_room;
  prim_token_t                                        prim_taken;
  prim_token_t                                        prim_out;

  // Hold a quad while its planes wait in the side channel buffer, even in the clock of their
  // handshake. This costs a clock at most and keeps i_prim_ready out of the dispatch decision.
  assign unsent_valid = o_prim_valid;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign state_flags[lane] = flags_r[state_index[lane]];

    bkn_quad_dispatch_lane #(
        .TAGS           (TAGS),
        .PRIM_SLOT_COUNT(PRIM_SLOT_COUNT),
        .TILE_SLOT_COUNT(TILE_SLOT_COUNT),
        .POSITION_BITS  (POSITION_BITS)
    ) u_lane (
        .i_clk            (i_clk),
        .i_rst_n          (rst_n),
        .i_cancel         (abort_r.cancel),
        .i_init_valid     (init_valid_r),
        .i_init_addr      (init_addr_r),
        .i_zs_quad_valid  (i_zs_quad_valid[lane]),
        .o_zs_quad_ready  (o_zs_quad_ready[lane]),
        .i_zs_quad        (i_zs_quad[lane]),
        .o_accept_valid   (accept_valid[lane]),
        .o_accept_slot    (accept_slot[lane]),
        .o_state_index    (state_index[lane]),
        .i_state_flags    (state_flags[lane]),
        .i_rnd_pass       (i_rnd_pass),
        .i_unsent_valid   (unsent_valid),
        .i_unsent_sequence(prim_out.prim_sequence),
        .o_quad_valid     (o_quad_valid[lane]),
        .i_quad_ready     (i_quad_ready[lane]),
        .o_quad           (o_quad[lane]),
        .o_issue_valid    (o_issue_valid[lane]),
        .o_issue          (o_issue[lane]),
        .o_credit_request (credit_request[lane]),
        .o_credit_need    (credit_need[lane]),
        .i_credit_grant   (credit_grant[lane]),
        .i_retire_valid   (retire_valid[lane]),
        .i_retire         (retire[lane])
    );
  end

  // Quads in flight per primitive slot, counted from the clock after dispatch takes them. The
  // register keeps the take decision off the count adders, for timing. A slot is reused only once its
  // token's lanes have closed, which a quad of a later token shows no earlier than this count.
  logic       [PRIM_SLOT_COUNT-1:0][REF_WIDTH-1:0] refs_r;
  logic       [          LANES-1:0]                 taken_valid_r;
  prim_slot_t [          LANES-1:0]                 taken_slot_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      taken_valid_r <= '0;
    end else begin
      taken_valid_r <= accept_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    taken_slot_r <= accept_slot;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < PRIM_SLOT_COUNT; slot++) refs_r[slot] <= '0;
    end else begin
      for (int slot = 0; slot < PRIM_SLOT_COUNT; slot++) begin
        logic [2:0] taken;
        logic [2:0] freed;
        taken = '0;
        freed = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (taken_valid_r[lane] && (32'(taken_slot_r[lane]) == slot)) taken = taken + 3'd1;
          if (retire_valid[lane] && (32'(retire[lane].prim_slot) == slot)) freed = freed + 3'd1;
        end
        refs_r[slot] <= refs_r[slot] + REF_WIDTH'(taken) - REF_WIDTH'(freed);
      end
    end
  end

  // A lane has no quad left upstream for any token below its closed count
  count_t             tokens_r;
  count_t [LANES-1:0] closed_r;
  count_t [LANES-1:0] closed_nxt;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic   [7:0] distance;
      count_t       candidate;
      distance = tokens_r[7:0] - i_zs_quad[lane].prim_sequence;
      if (i_zs_quad[lane].kind == PAIR_TRIANGLE) begin
        // Every quad of an older token is ahead of this one
        candidate = tokens_r - count_t'(distance);
      end else if ((distance == 8'd0) || (distance > 8'(256 - AHEAD_LIMIT))) begin
        candidate = tokens_r;
      end else begin
        // A tile token follows every quad of the token it names, and of the ones before
        candidate = tokens_r - count_t'(distance);
      end
      closed_nxt[lane] = closed_r[lane];
      if (i_zs_quad_valid[lane] && ((candidate - closed_r[lane]) <= (tokens_r - closed_r[lane]))) begin
        closed_nxt[lane] = candidate;
      end
    end
  end

  // Take a token once its slot's previous primitive is closed on every lane and has no quad in flight
  logic             slot_free;
  logic             take;
  logic [LANES-1:0] lane_closed;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_closed[lane] = (count_t'(tokens_r - closed_r[lane]) < count_t'(OPEN_LIMIT));
    end
  end

  assign slot_free = (refs_r[tokens_r[PRIM_SLOT_BITS-1:0]] == '0) && (lane_closed == '1);

  // Take and drop tokens while an abort cancels
  assign o_prim_token_ready = rst_n && !init_valid_r
      && (abort_r.cancel || (slot_free && prim_room));
  assign take = i_prim_token_valid && o_prim_token_ready && !abort_r.cancel;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tokens_r <= '0;
      closed_r <= '0;
    end else begin
      tokens_r <= tokens_r + count_t'(take);
      closed_r <= closed_nxt;
    end
  end

  // Side channel behind a skid buffer, so that i_prim_ready reaches only its output register. The
  // buffer holds up to two tokens, the older one at the output.
  always_comb begin
    prim_taken = i_prim_token;
    prim_taken.planes.slot = prim_slot_t'(tokens_r[PRIM_SLOT_BITS-1:0]);
  end

  bkn_skid #(
      .WIDTH($bits(prim_token_t))
  ) u_prim (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(take),
      .o_ready(prim_room),
      .i_data (prim_taken),
      .o_valid(o_prim_valid),
      .i_ready(i_prim_ready),
      .o_data (prim_out)
  );

  assign o_prim = prim_out.planes;

  // Parking credits, granted from the lane of the rotating priority onward
  logic [CREDIT_WIDTH-1:0] credits_r;
  logic [CREDIT_WIDTH-1:0] credits_taken;
  logic [CREDIT_WIDTH-1:0] credits_returned;
  logic [CREDIT_WIDTH-1:0] credits_left;
  logic [ LANE_BITS-1:0] first_lane_r;
  logic                    first_short;

  // A short priority lane holds every grant back, so the credits it waits for collect in the pool
  always_comb begin
    credits_left = credits_r;
    credits_taken = '0;
    credit_grant = '0;
    first_short = 1'b0;
    for (int rank = 0; rank < LANES; rank++) begin
      logic [LANE_BITS-1:0] lane;
      lane = first_lane_r + LANE_BITS'(rank);
      if (credit_request[lane]) begin
        if (!first_short && (CREDIT_WIDTH'(credit_need[lane]) <= credits_left)) begin
          credit_grant[lane] = 1'b1;
          credits_left = credits_left - CREDIT_WIDTH'(credit_need[lane]);
          credits_taken = credits_taken + CREDIT_WIDTH'(credit_need[lane]);
        end else if (rank == 0) begin
          first_short = 1'b1;
        end
      end
    end
  end

  // Count parked quads and credit stalls for the register block
  logic [2:0] perf_parked_r;
  logic       perf_credit_stall_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      perf_parked_r       <= '0;
      perf_credit_stall_r <= 1'b0;
    end else begin
      perf_parked_r       <= 3'($countones(credit_grant));
      perf_credit_stall_r <= |(credit_request & ~credit_grant);
    end
  end

  assign o_perf_parked = perf_parked_r;
  assign o_perf_credit_stall = perf_credit_stall_r;

  // Credits come back with the delayed retire notices, and at once from quads that can no longer park
  always_comb begin
    credits_returned = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (retire_valid[lane]) begin
        credits_returned = credits_returned + CREDIT_WIDTH'(retire[lane].credits);
      end
      credits_returned = credits_returned + CREDIT_WIDTH'(i_credit_return[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      credits_r <= CREDIT_WIDTH'(CREDITS);
      first_lane_r <= '0;
    end else begin
      credits_r <= credits_r - credits_taken + credits_returned;
      if (!first_short) first_lane_r <= first_lane_r + 1'b1;
    end
  end

`ifdef BKN_ASSERT
  // Handshake rules
  a_prim_held :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_prim_valid && !i_prim_ready |=> o_prim_valid && $stable(
      o_prim
  ));
  a_ready_in_reset :
  assert property (@(posedge i_clk) !rst_n |-> !o_prim_token_ready);
  a_valid_after_reset :
  assert property (@(posedge i_clk) !rst_n |=> !o_prim_valid);

  // Tokens arrive numbered in order
  a_token_sequence :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      take |-> i_prim_token.prim_sequence == tokens_r[7:0])
  else
    $error(
        "bkn_quad_dispatch: token %0d taken as number %0d",
        i_prim_token.prim_sequence,
        tokens_r[7:0]
    );

  // A quad's token was taken and its slot has not been given to a later token, outside an abort
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    a_quad_after_token :
    assert property (@(posedge i_clk) disable iff (!rst_n || abort_r.cancel)
        i_zs_quad_valid[lane] && i_zs_quad[lane].kind == PAIR_TRIANGLE
        |-> 8'(tokens_r[7:0] - i_zs_quad[lane].prim_sequence) != 8'd0);
    a_closed_order :
    assert property (@(posedge i_clk) disable iff (!rst_n || abort_r.cancel)
        i_zs_quad_valid[lane] && i_zs_quad[lane].kind == PAIR_TRIANGLE
        |-> (tokens_r - closed_r[lane]) >= count_t'(8'(tokens_r[7:0] - i_zs_quad[lane].prim_sequence)));
    a_copy_live :
    assert property (@(posedge i_clk) disable iff (!rst_n || abort_r.cancel)
        i_zs_quad_valid[lane] && o_zs_quad_ready[lane] |-> i_rnd_valid[i_zs_quad[lane].job.copy]);
  end

  // A retiring quad holds a reference to its primitive slot
  for (genvar lane = 0; lane < LANES; lane++) begin : g_reference
    a_reference_held :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        retire_valid[lane] |-> refs_r[retire[lane].prim_slot[PRIM_SLOT_BITS-1:0]] != '0);
  end

  // Credits stay in the pool, and a request is refused only when the pool is short for it
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!rst_n) credits_r <= CREDIT_WIDTH'(CREDITS));
  a_credit_held :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      credits_returned <= CREDIT_WIDTH'(CREDITS) - credits_r);
  for (genvar lane = 0; lane < LANES; lane++) begin : g_credit
    a_stall_short :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        credit_request[lane] && !credit_grant[lane]
        |-> first_short || (CREDIT_WIDTH'(credit_need[lane]) > credits_left));
  end
  a_first_short :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      first_short |-> CREDIT_WIDTH'(credit_need[first_lane_r]) > credits_r);
`endif

endmodule
