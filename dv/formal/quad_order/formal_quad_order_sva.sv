// Quad dispatch and order properties as concurrent assertions

module formal_quad_order_sva
  import bkn_pkg::*;
#(
    parameter int unsigned TAGS = 4,
    parameter int unsigned CREDITS = 4,
    parameter int unsigned TILE_SLOT_COUNT = 4,
    parameter int unsigned AGE_WIDTH = 9,
    parameter int unsigned RETIRE_BOUND = 10,
    parameter int unsigned PARK_BOUND = 272,
    parameter int unsigned COUNT_WIDTH = 3,
    parameter int unsigned HELD_WIDTH = 7,
    localparam int unsigned TAG_BITS = $clog2(TAGS),
    localparam int unsigned SLOT_BITS = $clog2(TILE_SLOT_COUNT)
) (
    input logic i_clk,
    input logic i_rst_n,
    // Unit ports
    input logic [LANES-1:0] i_quad_take,
    input quad_dispatch_t [LANES-1:0] i_quad,
    input logic [LANES-1:0] i_issue_valid,
    input issue_t [LANES-1:0] i_issue,
    input logic [LANES-1:0] i_retire_valid,
    input retire_t [LANES-1:0] i_retire,
    input logic [LANES-1:0] i_beat_valid,
    input retire_beat_t [LANES-1:0] i_beat,
    input logic i_protocol_error,
    input logic [$clog2(CREDITS+1)-1:0] i_credits_free,
    input logic [LANES-1:0][TAGS-1:0] i_tag_free,
    input logic [LANES-1:0][TAGS-1:0] i_tag_staged,
    input logic [LANES-1:0][TAGS-1:0] i_tag_noticed,
    // Accepted quads waiting for dispatch
    input logic [LANES-1:0][COUNT_WIDTH-1:0] i_queue_count,
    input logic [LANES-1:0][SLOT_BITS-1:0] i_head_slot,
    input logic [LANES-1:0][3:0] i_head_mask,
    input ticket_t [LANES-1:0] i_head_seq,
    // Quads in flight
    input logic [LANES-1:0][TAGS-1:0] i_busy,
    input logic [LANES-1:0][TAGS-1:0] i_done,
    input logic [LANES-1:0][TAGS-1:0][1:0] i_targets_m1,
    input logic [LANES-1:0][TAGS-1:0][1:0] i_next,
    input logic [LANES-1:0][TAGS-1:0][1:0] i_beats_out,
    input logic [LANES-1:0][TAGS-1:0][SLOT_BITS-1:0] i_slot,
    input ticket_t [LANES-1:0][TAGS-1:0] i_seq,
    input logic [LANES-1:0][TAGS-1:0][3:0] i_mask,
    input logic [LANES-1:0][TAGS-1:0][2:0] i_held,
    input logic [LANES-1:0][TAGS-1:0][AGE_WIDTH-1:0] i_age,
    input ticket_t [LANES-1:0][TILE_SLOT_COUNT-1:0] i_retired,
    input ticket_t [LANES-1:0][TILE_SLOT_COUNT-1:0] i_passed,
    input logic [LANES-1:0] i_retire_apart,
    input logic [LANES-1:0] i_beat_apart,
    input logic [LANES-1:0] i_take_apart,
    input logic [HELD_WIDTH-1:0] i_credits_held,
    input logic [LANES-1:0][TILE_SLOT_COUNT-1:0][2:0] i_since_retire,
    input logic [HELD_WIDTH-1:0] i_credits_noticed,
    input logic [LANES-1:0][3:0] i_credits_staged,
    input logic [LANES-1:0][TILE_SLOT_COUNT-1:0][TAG_BITS-1:0] i_last_tag,
    input logic i_order_walk,
    input credit_count_t [LANES-1:0] i_credit_return,
    input logic [LANES-1:0][HELD_WIDTH-1:0] i_credits_given
);

  logic [LANES-1:0][TAG_BITS-1:0] quad_tag;
  logic [LANES-1:0][TAG_BITS-1:0] retire_tag;
  logic [LANES-1:0][TAG_BITS-1:0] beat_tag;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      quad_tag[lane]   = TAG_BITS'(i_quad[lane].tag);
      retire_tag[lane] = TAG_BITS'(i_retire[lane].tag);
      beat_tag[lane]   = TAG_BITS'(i_beat[lane].color[0][7:0]);
    end
  end

  // Credits and the return channel
  p_credits_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      HELD_WIDTH'(i_credits_free) + i_credits_held + i_credits_noticed + HELD_WIDTH'(i_credits_staged[0]) +
      HELD_WIDTH'(i_credits_staged[1]) + HELD_WIDTH'(i_credits_staged[2]) + HELD_WIDTH'(i_credits_staged[3]) ==
      HELD_WIDTH'(CREDITS));
  p_no_protocol_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_protocol_error);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Dispatch forwards the accepted quads in order, each with a free tag
    p_dispatch_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quad_take[lane] |-> i_queue_count[lane] != '0);
    p_dispatch_quad :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_quad_take[lane] |-> i_quad[lane].qx == quad_coord_t'(lane % 2) && i_quad[lane].qy == quad_coord_t'(lane / 2) &&
        i_quad[lane].mask == quad_mask_t'(i_head_mask[lane]));
    p_dispatch_tag_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_quad_take[lane] |-> 32'(i_quad[lane].tag) < TAGS && !i_busy[lane][quad_tag[lane]]);

    // The order unit learns each dispatched quad at its handshake
    p_issue_with_quad :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_issue_valid[lane] && i_issue[lane].kind == PAIR_TRIANGLE) == i_quad_take[lane]);
    p_issue_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_quad_take[lane] |-> i_issue[lane].tag == i_quad[lane].tag &&
        i_issue[lane].job.slot == tile_slot_t'(i_head_slot[lane]) && i_issue[lane].qx == i_quad[lane].qx &&
        i_issue[lane].qy == i_quad[lane].qy && i_issue[lane].mask == i_quad[lane].mask &&
        i_issue[lane].targets_m1 == i_quad[lane].targets_m1 && i_issue[lane].interval == i_quad[lane].interval);

    // Issues meet the rules that the order lane proof assumes
    p_issue_after_walk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid[lane] |-> !i_order_walk);
    p_issue_ticket :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_quad_take[lane] |-> i_issue[lane].ticket == i_head_seq[lane]);
    p_issue_interval :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_quad_take[lane] |-> i_issue[lane].interval >= interval_t'(1) && i_issue[lane].interval <= interval_t'(4));
    p_issue_predecessor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_quad_take[lane] && i_issue[lane].parked |->
        TAG_BITS'(i_issue[lane].predecessor) == i_last_tag[lane][i_head_slot[lane]] &&
        (!i_busy[lane][TAG_BITS'(i_issue[lane].predecessor)] ||
         i_slot[lane][TAG_BITS'(i_issue[lane].predecessor)] == i_head_slot[lane]));

    // A quad that takes no credit has no earlier quad pending at its position
    p_unparked_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_quad_take[lane] && !i_issue[lane].parked && !i_issue[lane].independent |->
        i_head_seq[lane] == i_retired[lane][i_head_slot[lane]]);
    p_independent_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_quad_take[lane] && i_issue[lane].independent |-> !i_issue[lane].parked && i_take_apart[lane]);

    // The predecessor of a quad that takes no credit has had its last beat written by blend
    p_unparked_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_quad_take[lane] && !i_issue[lane].parked && !i_issue[lane].independent |->
        32'(i_since_retire[lane][i_head_slot[lane]]) >= 5);

    // Quads retire per position in issue order, once each, after all their beats
    p_retire_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid[lane] |-> i_busy[lane][retire_tag[lane]] && i_done[lane][retire_tag[lane]]);
    p_retire_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid[lane] && !i_retire_apart[lane] |->
        i_seq[lane][retire_tag[lane]] == i_retired[lane][i_slot[lane][retire_tag[lane]]]);
    p_retire_ticket :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid[lane] |-> i_retire[lane].retire_ticket == i_passed[lane][i_slot[lane][retire_tag[lane]]]);
    p_retire_position :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid[lane] |-> i_retire[lane].slot == tile_slot_t'(i_slot[lane][retire_tag[lane]]) &&
        i_retire[lane].qx == quad_coord_t'(lane % 2) && i_retire[lane].qy == quad_coord_t'(lane / 2));
    p_retire_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid[lane] |-> i_retire[lane].credits == i_held[lane][retire_tag[lane]]);
    p_credit_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(i_credit_return[lane]) == 32'(i_credits_given[lane]));

    // Every returned beat retires once, in target order, with the quad's mask
    p_beat_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_beat_valid[lane] |-> i_busy[lane][beat_tag[lane]] && i_beat[lane].color[0][9:8] == i_beat[lane].target &&
        i_beat[lane].target == i_beats_out[lane][beat_tag[lane]] &&
        (i_done[lane][beat_tag[lane]] ? i_beats_out[lane][beat_tag[lane]] <= i_targets_m1[lane][beat_tag[lane]]
                                      : i_beats_out[lane][beat_tag[lane]] < i_next[lane][beat_tag[lane]]));
    p_beat_position :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_beat_valid[lane] |-> i_beat[lane].slot == tile_slot_t'(i_slot[lane][beat_tag[lane]]) &&
        i_beat[lane].qx == quad_coord_t'(lane % 2) && i_beat[lane].qy == quad_coord_t'(lane / 2) &&
        i_beat[lane].mask == quad_mask_t'(i_mask[lane][beat_tag[lane]]));
    p_beat_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_beat_valid[lane] && !i_beat_apart[lane] |->
        i_seq[lane][beat_tag[lane]] == i_retired[lane][i_slot[lane][beat_tag[lane]]]);
    p_retire_with_last_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid[lane] |-> i_beat_valid[lane] && beat_tag[lane] == retire_tag[lane] &&
        i_beat[lane].target == i_targets_m1[lane][retire_tag[lane]]);

    for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
      // Free tags and tags in flight partition the lane's tags
      p_tag_conserved :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_tag_free[lane][tag] != (i_busy[lane][tag] || i_tag_staged[lane][tag] || i_tag_noticed[lane][tag]));

      // A quad whose turn has come and whose beats are back retires within its bound
      p_retire_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_busy[lane][tag] && i_held[lane][tag] == '0 |-> 32'(i_age[lane][tag]) <= RETIRE_BOUND);
      p_parked_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_busy[lane][tag] && i_held[lane][tag] != '0 |-> 32'(i_age[lane][tag]) <= PARK_BOUND);
    end
  end

endmodule

bind formal_quad_order formal_quad_order_sva #(
    .TAGS           (TAGS),
    .CREDITS        (CREDITS),
    .TILE_SLOT_COUNT(TILE_SLOT_COUNT),
    .AGE_WIDTH      (AGE_WIDTH),
    .RETIRE_BOUND   (RETIRE_BOUND),
    .PARK_BOUND     (PARK_BOUND),
    .COUNT_WIDTH    (COUNT_WIDTH),
    .HELD_WIDTH     (HELD_WIDTH)
) u_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_quad_take     (quad_take),
    .i_quad          (quad),
    .i_issue_valid   (issue_valid),
    .i_issue         (issue),
    .i_retire_valid  (retire_valid),
    .i_retire        (retire),
    .i_beat_valid    (beat_valid),
    .i_beat          (beat),
    .i_protocol_error(protocol_error),
    .i_credits_free  (credits_free),
    .i_tag_free      (tag_free),
    .i_tag_staged    (tag_staged),
    .i_tag_noticed   (tag_noticed),
    .i_queue_count   (queue_count_r),
    .i_head_slot     (head_slot),
    .i_head_mask     (head_mask),
    .i_head_seq      (head_seq),
    .i_busy          (busy_r),
    .i_done          (done_r),
    .i_targets_m1    (targets_m1_r),
    .i_next          (next_r),
    .i_beats_out     (beats_out_r),
    .i_slot          (slot_r),
    .i_seq           (seq_r),
    .i_mask          (mask_r),
    .i_held          (held_r),
    .i_age           (age_r),
    .i_retired       (retired_r),
    .i_passed        (passed),
    .i_retire_apart  (retire_apart),
    .i_beat_apart    (beat_apart),
    .i_take_apart    (take_apart),
    .i_credits_held  (credits_held),
    .i_since_retire  (since_retire_r),
    .i_credits_noticed(credits_noticed),
    .i_credits_staged(credits_staged),
    .i_last_tag      (last_tag_r),
    .i_order_walk    (order_walk),
    .i_credit_return (credit_return),
    .i_credits_given (credits_given)
);
