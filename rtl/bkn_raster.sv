// Rasterizer

module bkn_raster
  import bkn_pkg::*;
  import bkn_raster_pkg::*;
#(
    parameter int unsigned LANE_QUEUE_DEPTH = 8,
    parameter int unsigned TOKEN_DEPTH = 4,
    parameter int unsigned OUTPUT_DEPTH = 6,
    parameter int unsigned HIZ_LATENCY = 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_setup_valid,
    output logic                           o_setup_ready,
    input  setup_t                         i_setup,
    output logic         [      LANES-1:0] o_raster_quad_valid,
    input  logic         [      LANES-1:0] i_raster_quad_ready,
    output raster_quad_t [      LANES-1:0] o_raster_quad,
    output logic                           o_prim_token_valid,
    input  logic                           i_prim_token_ready,
    output prim_token_t                    o_prim_token,
    output logic                           o_hiz_query_valid,
    output hiz_query_t                     o_hiz_query,
    input  hiz_blocks_t                    i_hiz_reject,
    output logic         [      LANES-1:0] o_hiz_deal_valid,
    output hiz_deal_t    [      LANES-1:0] o_hiz_deal,
    input  logic         [PASS_COPIES-1:0] i_rnd_valid,
    input  pass_t        [PASS_COPIES-1:0] i_rnd_pass
);

  // Queues grow by the windows held for the hierarchical-Z answer and its register, so the rate
  // stays the same
  localparam int unsigned QUEUE_DEPTH = LANE_QUEUE_DEPTH + HIZ_LATENCY;
  localparam int unsigned TOKEN_QUEUE_DEPTH = TOKEN_DEPTH + HIZ_LATENCY;
  localparam int unsigned QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned TOKEN_COUNT_WIDTH = $clog2(TOKEN_QUEUE_DEPTH + 1);
  localparam int unsigned HELD_WIDTH = $clog2(HIZ_LATENCY + 2);

  if (HIZ_LATENCY < 1) begin : g_latency_check
    $error("bkn_raster: HIZ_LATENCY must be at least 1");
  end

  if (TOKEN_QUEUE_DEPTH >= TOKEN_AHEAD_LIMIT) begin : g_token_check
    $error("bkn_raster: the token queue must hold fewer than TOKEN_AHEAD_LIMIT tokens");
  end

  // Walk windows while every queue has room for the windows in flight
  logic                            window_valid;
  window_t                         window;
  logic    [       HELD_WIDTH-1:0] held;
  logic                            issue_allow;
  logic    [                  7:0] inflight;
  logic    [            LANES-1:0] lane_room;
  logic                            token_room;
  logic    [QUEUE_COUNT_WIDTH-1:0] queue_count  [LANES];
  logic    [TOKEN_COUNT_WIDTH-1:0] token_count;

  assign inflight = 8'(window_valid) + 8'(held);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_room[lane] = (32'(queue_count[lane]) + 32'(inflight)) < QUEUE_DEPTH;
    end
  end

  assign token_room  = (32'(token_count) + 32'(inflight)) < TOKEN_QUEUE_DEPTH;
  assign issue_allow = (lane_room == '1) && token_room;

  bkn_raster_walk u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_setup_valid (i_setup_valid),
      .o_setup_ready (o_setup_ready),
      .i_setup       (i_setup),
      .i_rnd_pass    (i_rnd_pass),
      .i_issue_allow (issue_allow),
      .o_window_valid(window_valid),
      .o_window      (window)
  );

  // Cover samples and deal quads to the lanes
  logic        [LANES-1:0] lane_push;
  lane_entry_t [LANES-1:0] lane_entry;
  logic                    token_push;
  prim_token_t             token;

  bkn_raster_cover #(
      .HIZ_LATENCY(HIZ_LATENCY)
  ) u_cover (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_window_valid   (window_valid),
      .i_window         (window),
      .o_held           (held),
      .o_hiz_query_valid(o_hiz_query_valid),
      .o_hiz_query      (o_hiz_query),
      .i_hiz_reject     (i_hiz_reject),
      .o_hiz_deal_valid (o_hiz_deal_valid),
      .o_hiz_deal       (o_hiz_deal),
      .o_lane_push      (lane_push),
      .o_lane_entry     (lane_entry),
      .o_token_push     (token_push),
      .o_token          (token)
  );

  // Queue primitive tokens in pair order
  logic       token_push_ready;
  logic [7:0] tokens_sent_r;

  bkn_fifo #(
      .WIDTH($bits(prim_token_t)),
      .DEPTH(TOKEN_QUEUE_DEPTH)
  ) u_token (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(token_push),
      .o_push_ready(token_push_ready),
      .i_push_data (token),
      .o_pop_valid (o_prim_token_valid),
      .i_pop_ready (i_prim_token_ready),
      .o_pop_data  (o_prim_token),
      .o_count     (token_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_sent_r <= '0;
    end else if (o_prim_token_valid && i_prim_token_ready) begin
      tokens_sent_r <= tokens_sent_r + 8'd1;
    end
  end

  // Queue each lane's windows and issue its quads
  logic [LANES-1:0] queue_push_ready;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic        entry_valid;
    logic        entry_pop;
    lane_entry_t entry;

    bkn_fifo #(
        .WIDTH($bits(lane_entry_t)),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(lane_push[lane]),
        .o_push_ready(queue_push_ready[lane]),
        .i_push_data (lane_entry[lane]),
        .o_pop_valid (entry_valid),
        .i_pop_ready (entry_pop),
        .o_pop_data  (entry),
        .o_count     (queue_count[lane])
    );

    bkn_raster_lane #(
        .OUTPUT_DEPTH(OUTPUT_DEPTH)
    ) u_lane (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_entry_valid      (entry_valid),
        .o_entry_pop        (entry_pop),
        .i_entry            (entry),
        .i_tokens_sent      (tokens_sent_r),
        .i_tokens_queued    (8'(token_count)),
        .o_raster_quad_valid(o_raster_quad_valid[lane]),
        .i_raster_quad_ready(i_raster_quad_ready[lane]),
        .o_raster_quad      (o_raster_quad[lane])
    );
  end

`ifdef BKN_ASSERT
  // Queues never overflow
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_push & ~queue_push_ready) == '0);
  a_token_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_push |-> token_push_ready);

  // Handshake rules
  a_token_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prim_token_valid && !i_prim_token_ready
      |=> o_prim_token_valid && $stable(
      o_prim_token
  ));
  a_setup_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_setup_ready);

  // Work names a live pass copy
  a_copy_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_setup_valid && o_setup_ready |-> i_rnd_valid[i_setup.job.copy]);
`endif

endmodule
