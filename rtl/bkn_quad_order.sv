// Quad order

module bkn_quad_order
  import bkn_pkg::*;
#(
    parameter int unsigned TAGS = TAGS_PER_LANE,
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS,
    parameter int unsigned POSITION_BITS = 3,
    parameter int unsigned CREDITS = PARK_CREDITS
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  abort_t                   i_abort,
    output logic                     o_quiet,
    input  logic         [LANES-1:0] i_ret_valid,
    input  quad_return_t [LANES-1:0] i_ret,
    input  logic         [LANES-1:0] i_issue_valid,
    input  issue_t       [LANES-1:0] i_issue,
    output logic         [LANES-1:0] o_retire_valid,
    output retire_t      [LANES-1:0] o_retire,
    output credit_count_t [LANES-1:0] o_credit_return,
    output logic         [LANES-1:0] o_retire_beat_valid,
    output retire_beat_t [LANES-1:0] o_retire_beat,
    output logic                     o_slot_done_valid,
    output tile_slot_t               o_slot_done,
    output logic                     o_protocol_error,
    input  logic                     i_state_write_valid,
    input  state_write_t             i_state_write
);

  localparam int unsigned TABLE_DEPTH = TILE_SLOT_COUNT << (2 * POSITION_BITS);
  localparam int unsigned TABLE_ADDR_WIDTH = $clog2(TABLE_DEPTH);
  localparam int unsigned STATE_DEPTH = PASS_COPIES * STATES;
  localparam int unsigned STATE_INDEX_WIDTH = $clog2(STATE_DEPTH);
  localparam int unsigned FRAME_WIDTH = $clog2(RETURN_FRAME_CLOCKS);
  localparam int unsigned COUNT_WIDTH = $clog2(LANES * TAGS + 1);
  localparam int unsigned SLOT_BITS = $clog2(TILE_SLOT_COUNT);
  localparam int unsigned PARKED_WIDTH = $clog2(CREDITS + 1);

  // Return frames count from the first clock after reset
  logic [FRAME_WIDTH-1:0] frame_r;

  // Reset to position 0, because the unit's reset flop holds the unit in reset up to the edge that
  // starts the block's first clock after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
    end else begin
      frame_r <= frame_r + 1'b1;
    end
  end

  // An abort's clear returns every table and count to its reset value, but not the frame count,
  // because the shader array keeps counting frames from the block's reset
  logic rst_n;

  assign rst_n = i_rst_n && !i_abort.clear;

  // Clear the retire tickets after reset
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

  // Keep the discard flag of each rendering copy's states
  logic [STATE_DEPTH-1:0] may_discard_r;

  always_ff @(posedge i_clk) begin
    if (i_state_write_valid && !i_state_write.bin_copy) begin
      may_discard_r[STATE_INDEX_WIDTH'({
        i_state_write.copy, i_state_write.index
      })] <= i_state_write.state.may_discard;
    end
  end

  // Lanes
  logic [LANES-1:0][STATE_INDEX_WIDTH-1:0] state_index;
  logic [LANES-1:0]                        lane_error;
  logic [LANES-1:0][PARKED_WIDTH-1:0]      lane_parked;
  logic [LANES-1:0]                        lane_quiet;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bkn_quad_order_lane #(
        .TAGS           (TAGS),
        .TILE_SLOT_COUNT(TILE_SLOT_COUNT),
        .POSITION_BITS  (POSITION_BITS),
        .PARK_DEPTH     (CREDITS)
    ) u_lane (
        .i_clk              (i_clk),
        .i_rst_n            (rst_n),
        .i_cancel           (i_abort.cancel),
        .o_quiet            (lane_quiet[lane]),
        .i_init_valid       (init_valid_r),
        .i_init_addr        (init_addr_r),
        .i_frame            (frame_r),
        .i_issue_valid      (i_issue_valid[lane]),
        .i_issue            (i_issue[lane]),
        .o_state_index      (state_index[lane]),
        .i_may_discard      (may_discard_r[state_index[lane]]),
        .i_ret_valid        (i_ret_valid[lane]),
        .i_ret              (i_ret[lane]),
        .o_retire_valid     (o_retire_valid[lane]),
        .o_retire           (o_retire[lane]),
        .o_credit_return    (o_credit_return[lane]),
        .o_retire_beat_valid(o_retire_beat_valid[lane]),
        .o_retire_beat      (o_retire_beat[lane]),
        .o_error            (lane_error[lane]),
        .o_parked           (lane_parked[lane])
    );
  end

  // Quiet once the shader array owes no beat and the table walk is over
  assign o_quiet = (lane_quiet == '1) && !init_valid_r;

  // Report a broken return rule in the clock after its beat, so that STATUS shows the abort from
  // the clock after the trigger. The lane checks come from its first stage's registers.
  assign o_protocol_error = (lane_error != '0);

  // Count quads in flight and tile ends per tile slot
  logic [    COUNT_WIDTH-1:0] quads_r    [TILE_SLOT_COUNT];
  logic [                2:0] ends_r     [TILE_SLOT_COUNT];
  logic [TILE_SLOT_COUNT-1:0] done_r;
  logic [TILE_SLOT_COUNT-1:0] complete;
  logic [TILE_SLOT_COUNT-1:0] done_grant;
  logic [      SLOT_BITS-1:0] done_index;

  always_comb begin
    for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
      complete[slot] = (ends_r[slot] == 3'(LANES)) && (quads_r[slot] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
        quads_r[slot] <= '0;
        ends_r[slot]  <= '0;
      end
    end else begin
      for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
        logic [2:0] issued;
        logic [2:0] retired;
        logic [2:0] ended;
        issued  = '0;
        retired = '0;
        ended   = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (i_issue_valid[lane] && (32'(i_issue[lane].job.slot[SLOT_BITS-1:0]) == slot)) begin
            if (i_issue[lane].kind == PAIR_TRIANGLE) issued = issued + 3'd1;
            if (i_issue[lane].kind == PAIR_TILE_END) ended = ended + 3'd1;
          end
          if (o_retire_valid[lane] && (32'(o_retire[lane].slot[SLOT_BITS-1:0]) == slot)) begin
            retired = retired + 3'd1;
          end
        end
        quads_r[slot] <= quads_r[slot] + COUNT_WIDTH'(issued) - COUNT_WIDTH'(retired);
        ends_r[slot]  <= complete[slot] ? 3'd0 : ends_r[slot] + ended;
      end
    end
  end

  // Announce finished slots one per clock
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      done_r <= '0;
    end else begin
      done_r <= (done_r & ~done_grant) | complete;
    end
  end

  bkn_arb_rr #(
      .N(TILE_SLOT_COUNT)
  ) u_done (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_req        (done_r),
      .i_accept     (o_slot_done_valid),
      .o_grant      (done_grant),
      .o_grant_index(done_index)
  );

  assign o_slot_done_valid = (done_r != '0);
  assign o_slot_done = tile_slot_t'(done_index);

`ifdef BKN_ASSERT
  // Nothing is retired into a slot that is already complete
  for (genvar slot = 0; slot < TILE_SLOT_COUNT; slot++) begin : g_check
    a_ends_range :
    assert property (@(posedge i_clk) disable iff (!rst_n) ends_r[slot] <= 3'(LANES));
    a_no_double_done :
    assert property (@(posedge i_clk) disable iff (!rst_n) complete[slot] |-> !done_r[slot]);
  end

  // Parked beats of a lane never exceed the credits that its quads hold
  logic [LANES-1:0][PARKED_WIDTH:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      held_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [PARKED_WIDTH:0] taken;
        logic [PARKED_WIDTH:0] freed;
        taken = '0;
        freed = '0;
        if (i_issue_valid[lane] && (i_issue[lane].kind == PAIR_TRIANGLE) && i_issue[lane].parked) begin
          taken = (PARKED_WIDTH + 1)'(i_issue[lane].targets_m1) + 1'b1;
        end
        if (o_retire_valid[lane]) freed = (PARKED_WIDTH + 1)'(o_retire[lane].credits);
        freed = freed + (PARKED_WIDTH + 1)'(o_credit_return[lane]);
        held_r[lane] <= held_r[lane] + taken - freed;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_held
    a_parked_held :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        (PARKED_WIDTH + 1)'(lane_parked[lane]) <= held_r[lane]);
  end
  a_pool :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      32'(held_r[0]) + 32'(held_r[1]) + 32'(held_r[2]) + 32'(held_r[3]) <= CREDITS);

  // No return arrives while the tables are cleared
  a_quiet_init :
  assert property (@(posedge i_clk) disable iff (!rst_n) init_valid_r |-> i_issue_valid == '0);
`endif

endmodule
