// Quad order lane proof wrapper

`include "formal_defs.svh"

module formal_order_lane
  import bkn_pkg::*;
  import bkn_quad_order_pkg::*;
#(
    parameter int unsigned TAGS = 4,
    parameter int unsigned CREDITS = 4,
    parameter int unsigned TILE_SLOT_COUNT = 4,
    parameter int unsigned POSITION_BITS = 1,
    localparam int unsigned TAG_BITS = $clog2(TAGS),
    localparam int unsigned SLOT_BITS = $clog2(TILE_SLOT_COUNT)
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    // Issue from dispatch
    input logic                      i_issue_valid,
    input logic      [ TAG_BITS-1:0] i_issue_tag,
    input logic      [SLOT_BITS-1:0] i_issue_slot,
    input logic      [          3:0] i_issue_mask,
    input logic                      i_issue_parked,
    input logic                      i_issue_independent,
    input logic                      i_issue_linked,
    input logic      [          1:0] i_issue_targets_m1,
    input interval_t                 i_issue_interval,
    // Quad return
    input logic                      i_ret_valid,
    input logic      [ TAG_BITS-1:0] i_ret_tag,
    input logic      [          1:0] i_ret_target,
    input logic                      i_ret_last
);

  // Bounds: the specification's retire latency, and the parked bound of the ordering model at CREDITS entries
  localparam int unsigned RETIRE_BOUND = 10;
  localparam int unsigned BLEND_WRITE = 5;
  localparam int unsigned PARK_BOUND = RETURN_FRAME_CLOCKS * CREDITS + 6 + RETIRE_BOUND;
  localparam int unsigned AGE_WIDTH = $clog2(PARK_BOUND + 2);
  localparam int unsigned LAST_BEAT_END = RETURN_FRAME_CLOCKS - RETURN_RESERVED_CLOCKS;
  localparam int unsigned FRAME_WIDTH = $clog2(RETURN_FRAME_CLOCKS);
  localparam int unsigned TABLE_DEPTH = TILE_SLOT_COUNT << (2 * POSITION_BITS);
  localparam int unsigned TABLE_ADDR_WIDTH = $clog2(TABLE_DEPTH);
  localparam int unsigned HELD_WIDTH = $clog2(TAGS * MAX_TARGETS + 1);

  typedef logic [AGE_WIDTH-1:0] age_t;
  typedef logic [TAG_BITS-1:0] tag_index_t;

  // First clock is in reset
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;
`else
  logic init_r;

  assign init_r = 1'b0;
`endif

  `FORMAL_ASSUME(as_init_reset, !init_r || !i_rst_n)

  // Frame count and ticket table walk of the order unit's top level
  logic [     FRAME_WIDTH-1:0] frame_r;
  logic                        walk_valid_r;
  logic [TABLE_ADDR_WIDTH-1:0] walk_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r      <= '1;
      walk_valid_r <= 1'b1;
      walk_addr_r  <= '0;
    end else begin
      frame_r <= frame_r + 1'b1;
      if (walk_valid_r) begin
        walk_addr_r <= walk_addr_r + 1'b1;
        if (walk_addr_r == TABLE_ADDR_WIDTH'(TABLE_DEPTH - 1)) walk_valid_r <= 1'b0;
      end
    end
  end

  // Build the lane inputs
  logic         [ TILE_SLOT_COUNT-1:0][TAG_BITS-1:0] last_tag_r;
  ticket_t      [ TILE_SLOT_COUNT-1:0]               last_seq_r;
  logic         [ TILE_SLOT_COUNT-1:0][         3:0] union_r;
  ticket_t      [ TILE_SLOT_COUNT-1:0]               issued_r;
  issue_t                                            issue;
  quad_return_t                                      ret;
  logic                                              retire_valid;
  retire_t                                           retire;
  credit_count_t                                     credit_return;
  logic                                              beat_valid;
  retire_beat_t                                      beat;
  logic                                              lane_error;
  logic                                              lane_quiet;
  logic         [$clog2(CREDITS+1)-1:0]              lane_parked;
  logic         [$clog2(PASS_COPIES * STATES)-1:0]   state_index;

  always_comb begin
    issue             = '0;
    issue.kind        = PAIR_TRIANGLE;
    issue.tag         = tag_t'(i_issue_tag);
    issue.job.slot    = tile_slot_t'(i_issue_slot);
    issue.mask        = quad_mask_t'(i_issue_mask);
    issue.ticket      = issued_r[i_issue_slot];
    issue.parked      = i_issue_parked;
    issue.independent = i_issue_independent;
    issue.linked      = i_issue_linked;
    issue.predecessor = tag_t'(last_tag_r[i_issue_slot]);
    issue.targets_m1  = i_issue_targets_m1;
    issue.interval    = i_issue_interval;
    // Mark each beat's colour with its tag and target, so that retired beats can be told apart
    ret               = '0;
    ret.tag           = tag_t'(i_ret_tag);
    ret.target        = i_ret_target;
    ret.last          = i_ret_last;
    ret.color[0][7:0] = 8'(i_ret_tag);
    ret.color[0][9:8] = i_ret_target;
  end

  bkn_quad_order_lane #(
      .TAGS           (TAGS),
      .TILE_SLOT_COUNT(TILE_SLOT_COUNT),
      .POSITION_BITS  (POSITION_BITS),
      .PARK_DEPTH     (CREDITS)
  ) u_lane (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cancel           (1'b0),
      .o_quiet            (lane_quiet),
      .i_init_valid       (walk_valid_r),
      .i_init_addr        (walk_addr_r),
      .i_frame            (frame_r),
      .i_issue_valid      (i_issue_valid),
      .i_issue            (issue),
      .o_state_index      (state_index),
      .i_may_discard      (1'b0),
      .i_ret_valid        (i_ret_valid),
      .i_ret              (ret),
      .o_retire_valid     (retire_valid),
      .o_retire           (retire),
      .o_credit_return    (credit_return),
      .o_retire_beat_valid(beat_valid),
      .o_retire_beat      (beat),
      .o_error            (lane_error),
      .o_parked           (lane_parked)
  );

  // -------------------------------------------------------------------------
  // Quads in the shader array and the lane, per tag

  logic      [TAGS-1:0]                busy_r;
  logic      [TAGS-1:0]                done_r;
  logic      [TAGS-1:0][          1:0] targets_m1_r;
  interval_t [TAGS-1:0]                interval_r;
  logic      [TAGS-1:0][          1:0] next_r;
  logic      [TAGS-1:0][          1:0] beats_out_r;
  logic      [TAGS-1:0][SLOT_BITS-1:0] slot_r;
  ticket_t   [TAGS-1:0]                seq_r;
  logic      [TAGS-1:0][          3:0] mask_r;
  logic      [TAGS-1:0][          2:0] held_r;
  logic      [TAGS-1:0]                parked_r;
  logic      [TAGS-1:0][ TAG_BITS-1:0] pred_r;
  age_t      [TAGS-1:0]                age_r;
  logic      [TAGS-1:0]                head_ready;

  logic      [TAGS-1:0]                independent_r;

  // Per position: the retire ticket (the oldest quad in flight, or the issue ticket), the same once
  // this clock's retire has passed, and clocks since the last retire, up to 7
  ticket_t [TILE_SLOT_COUNT-1:0]      retired_r;
  ticket_t [TILE_SLOT_COUNT-1:0]      passed;
  logic    [TILE_SLOT_COUNT-1:0][2:0] since_retire_r;

  tag_index_t retire_tag;
  tag_index_t beat_tag;

  assign retire_tag = tag_index_t'(retire.tag);
  assign beat_tag   = tag_index_t'(beat.color[0][7:0]);

`ifdef FORMAL_INDEPENDENT
  always_comb begin
    for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
      ticket_t oldest;
      ticket_t oldest_after;
      oldest = '0;
      oldest_after = '0;
      for (int tag = 0; tag < TAGS; tag++) begin
        if (busy_r[tag] && 32'(slot_r[tag]) == slot) begin
          if (issued_r[slot] - seq_r[tag] > oldest) oldest = issued_r[slot] - seq_r[tag];
          if (issued_r[slot] - seq_r[tag] > oldest_after && !(retire_valid && retire_tag == tag))
            oldest_after = issued_r[slot] - seq_r[tag];
        end
      end
      retired_r[slot] = issued_r[slot] - oldest;
      passed[slot] = issued_r[slot] - oldest_after;
    end
  end
`else
  // With every quad retiring in turn the retire ticket counts the retires, which keeps the
  // induction small
  ticket_t [TILE_SLOT_COUNT-1:0] retire_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_count_r <= '0;
    end else if (retire_valid) begin
      retire_count_r[slot_r[retire_tag]] <= retire_count_r[slot_r[retire_tag]] + 1'b1;
    end
  end

  always_comb begin
    for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
      retired_r[slot] = retire_count_r[slot];
      passed[slot] = retire_count_r[slot] + ticket_t'(retire_valid && 32'(slot_r[retire_tag]) == slot);
    end
  end
`endif

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      head_ready[tag] = busy_r[tag] && done_r[tag] && (seq_r[tag] == retired_r[slot_r[tag]] || independent_r[tag]);
    end
  end

  // An independent quad may retire ahead of the retire ticket when its samples miss those of every
  // earlier quad in flight at its position
  function automatic logic apart(tag_index_t quad);
    logic result;
    result = independent_r[quad];
    for (int tag = 0; tag < TAGS; tag++) begin
      if (busy_r[tag] && slot_r[tag] == slot_r[quad] &&
          ticket_t'(seq_r[tag] - retired_r[slot_r[tag]]) < ticket_t'(seq_r[quad] - retired_r[slot_r[tag]]) &&
          (mask_r[tag] & mask_r[quad]) != '0)
        result = 1'b0;
    end
    return result;
  endfunction

  // A quad with credits gives them back two clocks after the later of its predecessor's retire and
  // its own issue, when none of its beats has returned by the clock after that
  logic [TAGS-1:0] give_event;
  logic [TAGS-1:0] give_first_r;
  logic [TAGS-1:0] give_second_r;

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      logic returning;
      logic behind_retire;
      logic issued_free;
      returning = i_ret_valid && 32'(i_ret_tag) == tag;
      behind_retire = retire_valid && busy_r[tag] && held_r[tag] != '0 && next_r[tag] == '0 && !done_r[tag] &&
          slot_r[tag] == slot_r[retire_tag] && seq_r[tag] != retired_r[slot_r[tag]] &&
          seq_r[tag] == passed[slot_r[tag]];
      issued_free = i_issue_valid && 32'(i_issue_tag) == tag && i_issue_parked &&
          issued_r[i_issue_slot] == passed[i_issue_slot];
      give_event[tag] = (behind_retire || issued_free) && !returning;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      give_first_r  <= '0;
      give_second_r <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        give_first_r[tag]  <= give_event[tag];
        give_second_r[tag] <= give_first_r[tag] && !(i_ret_valid && 32'(i_ret_tag) == tag);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= '0;
      done_r         <= '0;
      age_r          <= '0;
      issued_r       <= '0;
      since_retire_r <= '1;
    end else begin
      // Clocks since the last retire at each position
      for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
        if (retire_valid && 32'(slot_r[retire_tag]) == slot) since_retire_r[slot] <= '0;
        else if (since_retire_r[slot] != '1) since_retire_r[slot] <= since_retire_r[slot] + 1'b1;
      end

      // Age quads that hold their position's turn with every beat returned
      for (int tag = 0; tag < TAGS; tag++) begin
        if (!head_ready[tag] || (retire_valid && 32'(retire_tag) == tag)) age_r[tag] <= '0;
        else if (age_r[tag] != '1) age_r[tag] <= age_r[tag] + 1'b1;
      end

      // Credits given back early
      for (int tag = 0; tag < TAGS; tag++) begin
        if (give_second_r[tag]) held_r[tag] <= '0;
      end

      // Returned beats
      if (i_ret_valid) begin
        next_r[i_ret_tag] <= next_r[i_ret_tag] + 1'b1;
        if (i_ret_last) done_r[i_ret_tag] <= 1'b1;
      end

      // Retired beats and quads
      if (beat_valid) beats_out_r[beat_tag] <= beats_out_r[beat_tag] + 1'b1;
      if (retire_valid) begin
        busy_r[retire_tag] <= 1'b0;
      end

      // Issued quads
      if (i_issue_valid) begin
        busy_r[i_issue_tag]       <= 1'b1;
        done_r[i_issue_tag]       <= 1'b0;
        targets_m1_r[i_issue_tag] <= i_issue_targets_m1;
        interval_r[i_issue_tag]   <= i_issue_interval;
        next_r[i_issue_tag]       <= '0;
        beats_out_r[i_issue_tag]  <= '0;
        slot_r[i_issue_tag]       <= i_issue_slot;
        seq_r[i_issue_tag]        <= issued_r[i_issue_slot];
        mask_r[i_issue_tag]       <= i_issue_mask;
        held_r[i_issue_tag]       <= i_issue_parked ? 3'(i_issue_targets_m1) + 3'd1 : 3'd0;
        parked_r[i_issue_tag]     <= i_issue_parked;
        pred_r[i_issue_tag]       <= last_tag_r[i_issue_slot];
        independent_r[i_issue_tag] <= i_issue_independent;
        issued_r[i_issue_slot]    <= issued_r[i_issue_slot] + 1'b1;
        union_r[i_issue_slot]     <= (issued_r[i_issue_slot] == retired_r[i_issue_slot]) ? i_issue_mask :
            union_r[i_issue_slot] | i_issue_mask;
        if (!i_issue_independent) begin
          last_tag_r[i_issue_slot] <= i_issue_tag;
          last_seq_r[i_issue_slot] <= issued_r[i_issue_slot];
        end
      end
    end
  end

  // Credits held by quads in flight
  logic [HELD_WIDTH-1:0] credits_held;

  always_comb begin
    credits_held = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (busy_r[tag]) credits_held = credits_held + HELD_WIDTH'(held_r[tag]);
    end
  end

  // -------------------------------------------------------------------------
  // Dispatch side: what the dispatch unit guarantees at each issue

  // A quad takes a free tag after the ticket walk. Its ticket is its position's next one and its
  // predecessor the tag of the last quad issued there. It goes without credits only when no earlier
  // quad is pending and the last one retired at least BLEND_WRITE clocks before. Credits of the lane
  // never exceed the pool. The dispatch unit may also grant credits to a quad whose predecessor has
  // already retired, but it hands that predecessor's tag to no other quad before this issue.
  `FORMAL_ASSUME(as_issue_reset, !i_issue_valid || (i_rst_n && !walk_valid_r))
  `FORMAL_ASSUME(as_issue_tag, !i_issue_valid || !busy_r[i_issue_tag])
  `FORMAL_ASSUME(as_issue_mask, !i_issue_valid || i_issue_mask != '0)
  `FORMAL_ASSUME(as_issue_interval,
                 !i_issue_valid || (i_issue_interval >= interval_t'(1) && i_issue_interval <= interval_t'(4)))
  `FORMAL_ASSUME(as_issue_unparked,
                 !i_issue_valid || i_issue_parked || i_issue_independent ||
      (issued_r[i_issue_slot] == retired_r[i_issue_slot] && 32'(since_retire_r[i_issue_slot]) >= BLEND_WRITE))

  // An independent quad takes no credit and misses the samples of every quad issued at its position
  // since the position last drained. Dispatch's view of the drain may lag, so the quad may find none
  // pending. Without FORMAL_INDEPENDENT no quad is independent.
`ifdef FORMAL_INDEPENDENT
  `FORMAL_ASSUME(as_issue_independent,
                 !i_issue_valid || !i_issue_independent ||
      (!i_issue_parked && (union_r[i_issue_slot] & i_issue_mask) == '0))
`else
  `FORMAL_ASSUME(as_issue_ordered, !i_issue_valid || !i_issue_independent)
`endif

  // The predecessor is the last ordered quad at the position. Dispatch links a quad behind it while
  // that quad is pending in its view, which holds at least while it is in flight, and never once its
  // tag has been handed to another quad.
  logic predecessor_live;

  assign predecessor_live = busy_r[last_tag_r[i_issue_slot]] && slot_r[last_tag_r[i_issue_slot]] == i_issue_slot &&
      seq_r[last_tag_r[i_issue_slot]] == last_seq_r[i_issue_slot];

  `FORMAL_ASSUME(as_issue_predecessor,
                 !i_issue_valid || !i_issue_parked || !busy_r[last_tag_r[i_issue_slot]] ||
      slot_r[last_tag_r[i_issue_slot]] == i_issue_slot)
  `FORMAL_ASSUME(as_issue_linked,
                 !i_issue_valid || !i_issue_parked ||
      (i_issue_linked ? (!busy_r[last_tag_r[i_issue_slot]] || predecessor_live) : !predecessor_live))
  `FORMAL_ASSUME(as_issue_credits,
                 !i_issue_valid || !i_issue_parked ||
      32'(credits_held) + 32'(i_issue_targets_m1) + 1 <= CREDITS)

  // -------------------------------------------------------------------------
  // Shader array side: return rules

  logic      [2:0] since_r;
  interval_t       last_interval_r;
  interval_t       prior_interval_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r          <= '1;
      last_interval_r  <= interval_t'(1);
      prior_interval_r <= interval_t'(1);
    end else if (i_ret_valid) begin
      since_r          <= 3'd1;
      last_interval_r  <= interval_r[i_ret_tag];
      prior_interval_r <= last_interval_r;
    end else if (since_r != '1) begin
      since_r <= since_r + 3'd1;
    end
  end

  // A beat returns only for a quad in flight, in target order, once the previous beat's interval has
  // passed and with its own interval ending before the reserved clocks of its frame
  `FORMAL_ASSUME(as_ret_reset, !i_ret_valid || i_rst_n)
  `FORMAL_ASSUME(as_ret_tag, !i_ret_valid || (busy_r[i_ret_tag] && !done_r[i_ret_tag]))
  `FORMAL_ASSUME(as_ret_target,
                 !i_ret_valid ||
      (i_ret_target == next_r[i_ret_tag] && i_ret_last == (next_r[i_ret_tag] == targets_m1_r[i_ret_tag])))
  `FORMAL_ASSUME(as_ret_interval, !i_ret_valid || 32'(since_r) >= 32'(last_interval_r))
  `FORMAL_ASSUME(as_ret_frame,
                 !i_ret_valid || 7'(frame_r) + 7'(interval_r[i_ret_tag]) <= 7'(LAST_BEAT_END))

  // -------------------------------------------------------------------------
  // Properties

  // Each task picks its groups of properties, and a build that picks none checks them all
`ifndef FORMAL_GROUP
`define FORMAL_PROTOCOL
`define FORMAL_RETIRE
`define FORMAL_BEATS
`define FORMAL_BOUND
`define FORMAL_PARK_BOUND
`endif

`ifdef FORMAL_PROTOCOL
  // The return channel never blocks: no legal beat is flagged or dropped
  `FORMAL_ASSERT(a_no_protocol_error, !i_rst_n || !lane_error)
`endif

`ifdef FORMAL_RETIRE
  // Quads retire per position in issue order, once each, after all their beats
  `FORMAL_ASSERT(a_retire_in_flight, !i_rst_n || !retire_valid || (busy_r[retire_tag] && done_r[retire_tag]))
  `FORMAL_ASSERT(a_retire_order,
                 !i_rst_n || !retire_valid || seq_r[retire_tag] == retired_r[slot_r[retire_tag]] || apart(retire_tag))
  `FORMAL_ASSERT(a_retire_ticket,
                 !i_rst_n || !retire_valid || retire.retire_ticket == passed[slot_r[retire_tag]])
  `FORMAL_ASSERT(a_retire_position,
                 !i_rst_n || !retire_valid || retire.slot == tile_slot_t'(slot_r[retire_tag]))
  `FORMAL_ASSERT(a_retire_credits, !i_rst_n || !retire_valid || retire.credits == held_r[retire_tag])

  // Credits come back early exactly when the rule gives them back, so each quad returns its credits once
  logic [HELD_WIDTH-1:0] credits_given;

  always_comb begin
    credits_given = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (give_second_r[tag]) credits_given = credits_given + HELD_WIDTH'(held_r[tag]);
    end
  end

  `FORMAL_ASSERT(a_credit_return, !i_rst_n || 32'(credit_return) == 32'(credits_given))
`endif

`ifdef FORMAL_BEATS
  // Every returned beat retires once, in target order and in its quad's turn, with its quad's
  // position and mask
  `FORMAL_ASSERT(a_beat_in_order,
                 !i_rst_n || !beat_valid ||
      (busy_r[beat_tag] && beat.color[0][9:8] == beat.target && beat.target == beats_out_r[beat_tag] &&
       (done_r[beat_tag] ? beats_out_r[beat_tag] <= targets_m1_r[beat_tag]
                         : beats_out_r[beat_tag] < next_r[beat_tag])))
  `FORMAL_ASSERT(a_beat_position,
                 !i_rst_n || !beat_valid ||
      (beat.slot == tile_slot_t'(slot_r[beat_tag]) && beat.mask == quad_mask_t'(mask_r[beat_tag])))
  `FORMAL_ASSERT(a_beat_turn,
                 !i_rst_n || !beat_valid || seq_r[beat_tag] == retired_r[slot_r[beat_tag]] || apart(beat_tag))
  `FORMAL_ASSERT(a_retire_with_last_beat,
                 !i_rst_n || !retire_valid ||
      (beat_valid && beat_tag == retire_tag && beat.target == targets_m1_r[retire_tag]))
`endif

  // A quad whose turn has come and whose beats are back retires within its bound
  for (genvar tag = 0; tag < TAGS; tag++) begin : g_bound
`ifdef FORMAL_BOUND
    `FORMAL_ASSERT(a_retire_bound, !i_rst_n || held_r[tag] != '0 || 32'(age_r[tag]) <= RETIRE_BOUND)
`endif
  end

  // -------------------------------------------------------------------------
  // Invariants that make the properties inductive

`ifndef FORMAL_NO_HELPERS
  // The bound task assumes the invariants, which the prove task proves
`ifdef FORMAL_ASSUME_HELPERS
`define FORMAL_HELPER(name, expr) `FORMAL_ASSUME(name, expr)
`else
`define FORMAL_HELPER(name, expr) `FORMAL_ASSERT(name, expr)
`endif

  localparam int unsigned ENTRY_BITS = $clog2(CREDITS);
  localparam int unsigned PARKED_WIDTH = $clog2(CREDITS + 1);

  typedef logic [ENTRY_BITS-1:0] entry_index_t;

  // Ticket table address of a lane's position in a tile slot
  function automatic logic [TABLE_ADDR_WIDTH-1:0] position_addr(logic [SLOT_BITS-1:0] slot);
    return TABLE_ADDR_WIDTH'(slot) << (2 * POSITION_BITS);
  endfunction

  // Beats in the pipeline, in parking and at the pick register
  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  logic pick_valid;
  tag_index_t s1_tag;
  tag_index_t s2_tag;
  tag_index_t s3_tag;
  tag_index_t pick_tag;
  logic [1:0] s1_target;
  logic [1:0] s2_target;
  order_beat_t s3_item;
  order_beat_t pick_item;
  order_entry_t s1_entry;
  order_entry_t s2_entry;
  logic [CREDITS-1:0] entry_used;
  order_beat_t [CREDITS-1:0] parked_item;
  tag_index_t [CREDITS-1:0] parked_tag;
  entry_index_t [CREDITS-1:0] ready_entry;
  entry_index_t [TAGS-1:0][CREDITS-1:0] quad_entry;
  logic [PARKED_WIDTH-1:0] ready_count;
  entry_index_t [CREDITS-1:0] links;

  // Entry reached from a list head after a number of links
  function automatic entry_index_t follow(entry_index_t [CREDITS-1:0] next, entry_index_t start, int steps);
    entry_index_t entry;
    entry = start;
    for (int step = 0; step < CREDITS; step++) begin
      if (step < steps) entry = next[entry];
    end
    return entry;
  endfunction
  logic [TAGS-1:0][2:0] quad_count;

  assign s1_valid   = u_lane.s1_valid_r;
  assign s2_valid   = u_lane.s2_valid_r;
  assign s3_valid   = u_lane.s3_valid_r;
  assign pick_valid = u_lane.u_park.pick_r;
  assign s1_tag     = u_lane.s1_beat_r.tag;
  assign s2_tag     = u_lane.s2_beat_r.tag;
  assign s1_target  = u_lane.s1_beat_r.target;
  assign s2_target  = u_lane.s2_beat_r.target;
  assign s1_entry   = u_lane.entry;
  assign s2_entry   = u_lane.s2_entry_r;
  assign s3_item    = u_lane.s3_item_r;
  assign pick_item  = u_lane.u_park.o_pick_beat;
  assign s3_tag     = tag_index_t'(s3_item.tag);
  assign pick_tag   = tag_index_t'(pick_item.tag);
  assign entry_used = ~u_lane.u_park.entry_free_r;
  assign ready_count = u_lane.u_park.ready_count_r;

  always_comb begin
    for (int entry = 0; entry < CREDITS; entry++) begin
      parked_item[entry] = order_beat_t'(u_lane.u_park.u_beats.u_probe.words[entry]);
      parked_tag[entry]  = tag_index_t'(parked_item[entry].tag);
    end
    for (int entry = 0; entry < CREDITS; entry++) links[entry] = u_lane.u_park.next_r[entry];
    for (int index = 0; index < CREDITS; index++) begin
      ready_entry[index] = follow(links, u_lane.u_park.ready_head_r, index);
    end
    for (int tag = 0; tag < TAGS; tag++) begin
      quad_count[tag] = u_lane.u_park.quad_count_r[tag];
      for (int index = 0; index < CREDITS; index++) begin
        quad_entry[tag][index] = follow(links, u_lane.u_park.quad_head_r[tag], index);
      end
    end
  end

  // Per quad: beats returned, where its beats are, and whether it holds its position's turn
  logic [TAGS-1:0][2:0] returned;
  logic [TAGS-1:0][2:0] out_first;
  logic [TAGS-1:0] in_s1;
  logic [TAGS-1:0] in_s2;
  logic [TAGS-1:0] in_s3;
  logic [TAGS-1:0] in_pick;
  logic [TAGS-1:0] holds;
  logic [TAGS-1:0][2:0] entries_of;
  logic [2:0] entries_held;
  logic [PARKED_WIDTH-1:0] entries_ready;

  always_comb begin
    entries_held = '0;
    entries_ready = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      returned[tag] = done_r[tag] ? 3'(targets_m1_r[tag]) + 3'd1 : 3'(next_r[tag]);
      in_s1[tag]    = s1_valid && s1_tag == tag;
      in_s2[tag]    = s2_valid && s2_tag == tag;
      in_s3[tag]    = s3_valid && s3_tag == tag;
      in_pick[tag]  = pick_valid && pick_tag == tag;
      holds[tag]    = seq_r[tag] == retired_r[slot_r[tag]];
      out_first[tag] = 3'(beats_out_r[tag]) + 3'(in_s3[tag]) + 3'(in_pick[tag]);
      entries_of[tag] = '0;
      for (int entry = 0; entry < CREDITS; entry++) begin
        if (entry_used[entry] && parked_tag[entry] == tag) entries_of[tag] = entries_of[tag] + 3'd1;
      end
      entries_held = entries_held + quad_count[tag];
    end
    for (int entry = 0; entry < CREDITS; entry++) begin
      if (entry_used[entry] && holds[parked_tag[entry]]) entries_ready = entries_ready + 1'b1;
    end
  end

  // Unit state that follows the wrapper directly
  `FORMAL_HELPER(h_arrival,
                 !i_rst_n || (u_lane.since_r == since_r &&
      u_lane.previous_r == (s1_valid ? prior_interval_r : last_interval_r)))
  `FORMAL_HELPER(h_park_retired, !i_rst_n || u_lane.u_link.retired_r == ~busy_r)

  // Without independent quads no dependent quad waits at its position or is registered there, and
  // the retire ticket lands on a linked successor at its predecessor's retire
  `FORMAL_HELPER(h_no_detached, !i_rst_n || u_lane.u_link.detached_r == '0)
  `FORMAL_HELPER(h_ordered_only, !i_rst_n || (busy_r & independent_r) == '0)
  `FORMAL_HELPER(h_held_stage, !i_rst_n || !u_lane.u_link.delay_valid_r[0][1])
  `FORMAL_HELPER(h_s3_retire,
                 !i_rst_n || (u_lane.s3_retire_r == (s3_valid && s3_item.last) &&
      u_lane.s3_advance_r == u_lane.s3_retire_r))
  `FORMAL_HELPER(h_register,
                 !i_rst_n || !u_lane.u_link.register_r ||
      (busy_r[u_lane.u_link.register_tag_r] && parked_r[u_lane.u_link.register_tag_r] &&
       seq_r[u_lane.u_link.register_tag_r] == u_lane.u_link.register_ticket_r &&
       u_lane.u_link.register_addr_r == position_addr(slot_r[u_lane.u_link.register_tag_r]) &&
       (u_lane.u_link.race || u_lane.u_link.held) &&
       !u_lane.u_link.returned_r[u_lane.u_link.register_tag_r] && !u_lane.u_link.arrived_r[u_lane.u_link.register_tag_r] &&
       next_r[u_lane.u_link.register_tag_r] == '0 && !done_r[u_lane.u_link.register_tag_r] &&
       held_r[u_lane.u_link.register_tag_r] == 3'(targets_m1_r[u_lane.u_link.register_tag_r]) + 3'd1 &&
       (u_lane.u_link.race || holds[u_lane.u_link.register_tag_r])))
  `FORMAL_HELPER(h_reached_addr,
                 !i_rst_n || !u_lane.u_link.register_r || u_lane.reached_addr_r == u_lane.u_link.register_addr_r)
  `FORMAL_HELPER(h_s3_state,
                 !i_rst_n || !u_lane.s3_retire_r ||
      (u_lane.s3_state_r.ahead == '0 && !u_lane.s3_state_r.waiting &&
       u_lane.s3_addr_r == position_addr(slot_r[s3_tag]) && u_lane.s3_state_r.ticket == seq_r[s3_tag] + 1'b1 &&
       u_lane.s3_advance_r))
  `FORMAL_HELPER(h_s3_wake,
                 !i_rst_n || (u_lane.s3_wake_r == (u_lane.s3_retire_r && u_lane.u_link.link_valid_r[s3_tag]) &&
      (!u_lane.s3_wake_r || u_lane.s3_wake_tag_r == u_lane.u_link.link_tag_r[s3_tag])))
  `FORMAL_HELPER(h_credits_held, !i_rst_n || 32'(credits_held) <= CREDITS)
  `FORMAL_HELPER(h_parked_count,
                 !i_rst_n || (32'(u_lane.u_park.parked_r) == 32'($countones(entry_used)) &&
      32'(entries_held) == 32'(u_lane.u_park.parked_r) && ready_count == entries_ready))
  `FORMAL_HELPER(h_pick_alone, !i_rst_n || !pick_valid || !s2_valid)

  // Retire tickets per position, once the walk has cleared them
  for (genvar slot = 0; slot < TILE_SLOT_COUNT; slot++) begin : g_position
    position_state_t word;
    logic [$bits(ticket_t)-1:0] copy;

    assign word = position_state_t'(u_lane.u_retire.u_probe.words[position_addr(slot)]);
    assign copy = u_lane.u_reached.u_probe.words[position_addr(slot)];

    `FORMAL_HELPER(h_retire_table,
                   !i_rst_n || (walk_valid_r && position_addr(slot) >= walk_addr_r) ||
        (word.ticket == retired_r[slot] && word.ahead == '0 && !word.waiting && copy == retired_r[slot]))
  end
  `FORMAL_HELPER(h_retire_last,
                 !i_rst_n || !u_lane.state_last_r ||
      u_lane.state_last_addr_r[2*POSITION_BITS-1:0] != '0 ||
      (u_lane.state_last_data_r.ticket == retired_r[SLOT_BITS'(u_lane.state_last_addr_r >> (2 * POSITION_BITS))] &&
       u_lane.state_last_data_r.ahead == '0 && !u_lane.state_last_data_r.waiting))
  `FORMAL_HELPER(h_walk_idle,
                 !i_rst_n || !walk_valid_r || (busy_r == '0 && retired_r == '0 && issued_r == '0))

  // Quads pending per position: one per ticket between the retire and issue counts, the newest last
  for (genvar slot = 0; slot < TILE_SLOT_COUNT; slot++) begin : g_pending
    logic [TAG_BITS:0] pending;
    tag_index_t newest;

    assign newest = last_tag_r[slot];

    always_comb begin
      pending = '0;
      for (int tag = 0; tag < TAGS; tag++) begin
        if (busy_r[tag] && slot_r[tag] == slot) pending = pending + 1'b1;
      end
    end

    `FORMAL_HELPER(h_pending, !i_rst_n || issued_r[slot] - retired_r[slot] == ticket_t'(pending))
    `FORMAL_HELPER(h_newest_seq,
                   !i_rst_n || !busy_r[newest] || slot_r[newest] != slot || seq_r[newest] == last_seq_r[slot])
    `FORMAL_HELPER(h_newest,
                   !i_rst_n || ((!busy_r[newest] || slot_r[newest] != slot ||
        seq_r[newest] + 1'b1 == issued_r[slot]) &&
        (issued_r[slot] == retired_r[slot] || (busy_r[newest] && slot_r[newest] == slot))))
  end

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_ticket
    `FORMAL_HELPER(h_ticket_range,
                   !i_rst_n || !busy_r[tag] ||
        seq_r[tag] - retired_r[slot_r[tag]] < issued_r[slot_r[tag]] - retired_r[slot_r[tag]])
    for (genvar other = tag + 1; other < TAGS; other++) begin : g_other
      `FORMAL_HELPER(h_ticket_distinct,
                     !i_rst_n || !busy_r[tag] || !busy_r[other] || slot_r[tag] != slot_r[other] ||
          seq_r[tag] != seq_r[other])
    end
  end

  // Arrival stage
  `FORMAL_HELPER(h_s1_timing,
                 !i_rst_n || !s1_valid ||
      (u_lane.s1_frame_r == frame_r - 1'b1 &&
       7'(u_lane.s1_frame_r) + 7'(interval_r[s1_tag]) <= 7'(LAST_BEAT_END) &&
       32'(u_lane.s1_gap_r) >= 32'(prior_interval_r) && last_interval_r == interval_r[s1_tag] &&
       u_lane.s1_tag_range_r && !u_lane.s1_issued_r))
  `FORMAL_HELPER(h_s1_beat,
                 !i_rst_n || !s1_valid ||
      (busy_r[s1_tag] && 3'(s1_target) + 3'd1 == returned[s1_tag] && s1_target <= targets_m1_r[s1_tag] &&
       u_lane.s1_beat_r.last == (s1_target == targets_m1_r[s1_tag]) &&
       u_lane.s1_beat_r.color[0][9:0] == {s1_target, 8'(s1_tag)} && u_lane.s1_beat_r.discard == '0 &&
       s1_entry.slot == tile_slot_t'(slot_r[s1_tag]) && s1_entry.qx == '0 && s1_entry.qy == '0 &&
       s1_entry.mask == quad_mask_t'(mask_r[s1_tag]) && s1_entry.ticket == seq_r[s1_tag] &&
       s1_entry.parked == parked_r[s1_tag] && s1_entry.independent == independent_r[s1_tag] &&
       s1_entry.targets_m1 == targets_m1_r[s1_tag] &&
       s1_entry.interval == interval_r[s1_tag] && !s1_entry.may_discard))

  // Ticket stage
  `FORMAL_HELPER(h_s2_beat,
                 !i_rst_n || !s2_valid ||
      (busy_r[s2_tag] && 3'(s2_target) + 3'd1 + 3'(in_s1[s2_tag]) == returned[s2_tag] &&
       s2_target <= targets_m1_r[s2_tag] && u_lane.s2_beat_r.last == (s2_target == targets_m1_r[s2_tag]) &&
       u_lane.s2_beat_r.color[0][9:0] == {s2_target, 8'(s2_tag)} && u_lane.s2_beat_r.discard == '0 &&
       u_lane.s2_first_r == (s2_target == 2'd0) && !u_lane.s2_silent_r &&
       (!u_lane.s2_first_r || u_lane.s2_mask_r == quad_mask_t'(mask_r[s2_tag])) &&
       (u_lane.s2_first_r || (u_lane.kept_last_r && u_lane.kept_last_tag_r == s2_tag) ||
        u_lane.kept_read == quad_mask_t'(mask_r[s2_tag])) &&
       s2_entry.slot == tile_slot_t'(slot_r[s2_tag]) && s2_entry.qx == '0 && s2_entry.qy == '0 &&
       s2_entry.ticket == seq_r[s2_tag] && s2_entry.parked == parked_r[s2_tag] &&
       s2_entry.independent == independent_r[s2_tag] &&
       s2_entry.targets_m1 == targets_m1_r[s2_tag] && s2_entry.interval == interval_r[s2_tag] &&
       u_lane.state_addr_r == position_addr(slot_r[s2_tag]) &&
       ((u_lane.state_read_data.ticket == retired_r[slot_r[s2_tag]] && u_lane.state_read_data.ahead == '0 &&
         !u_lane.state_read_data.waiting) ||
        (u_lane.state_last_r && u_lane.state_last_addr_r == position_addr(slot_r[s2_tag])))))
  `FORMAL_HELPER(h_pick_state,
                 !i_rst_n || !pick_valid ||
      (u_lane.state_addr_r == position_addr(slot_r[pick_tag]) &&
       ((u_lane.state_read_data.ticket == retired_r[slot_r[pick_tag]] && u_lane.state_read_data.ahead == '0 &&
         !u_lane.state_read_data.waiting) ||
        (u_lane.state_last_r && u_lane.state_last_addr_r == position_addr(slot_r[pick_tag])))))
  `FORMAL_HELPER(h_kept_last,
                 !i_rst_n || !u_lane.kept_last_r ||
      (busy_r[u_lane.kept_last_tag_r] &&
       u_lane.kept_last_mask_r == quad_mask_t'(mask_r[u_lane.kept_last_tag_r])))

  // Retire stage and the pick register
  `FORMAL_HELPER(h_s3_beat,
                 !i_rst_n || !s3_valid ||
      (busy_r[s3_tag] && holds[s3_tag] && s3_item.tag == tag_t'(s3_tag) &&
       s3_item.target == beats_out_r[s3_tag] && s3_item.target <= targets_m1_r[s3_tag] &&
       s3_item.last == (s3_item.target == targets_m1_r[s3_tag]) &&
       (s3_item.target != targets_m1_r[s3_tag] || done_r[s3_tag]) &&
       s3_item.color[0][9:0] == {s3_item.target, 8'(s3_tag)} &&
       s3_item.mask == quad_mask_t'(mask_r[s3_tag]) && s3_item.slot == tile_slot_t'(slot_r[s3_tag]) &&
       s3_item.qx == '0 && s3_item.qy == '0 && s3_item.ticket == seq_r[s3_tag] &&
       s3_item.parked == parked_r[s3_tag] && s3_item.targets_m1 == targets_m1_r[s3_tag] &&
       s3_item.interval == interval_r[s3_tag]))
  `FORMAL_HELPER(h_pick_beat,
                 !i_rst_n || !pick_valid ||
      (busy_r[pick_tag] && holds[pick_tag] && held_r[pick_tag] != '0 && pick_item.tag == tag_t'(pick_tag) &&
       3'(pick_item.target) == 3'(beats_out_r[pick_tag]) + 3'(in_s3[pick_tag]) &&
       pick_item.target <= targets_m1_r[pick_tag] &&
       pick_item.last == (pick_item.target == targets_m1_r[pick_tag]) &&
       (pick_item.target != targets_m1_r[pick_tag] || done_r[pick_tag]) &&
       pick_item.color[0][9:0] == {pick_item.target, 8'(pick_tag)} &&
       pick_item.mask == quad_mask_t'(mask_r[pick_tag]) && pick_item.slot == tile_slot_t'(slot_r[pick_tag]) &&
       pick_item.qx == '0 && pick_item.qy == '0 && pick_item.ticket == seq_r[pick_tag] && pick_item.parked &&
       pick_item.targets_m1 == targets_m1_r[pick_tag] && pick_item.interval == interval_r[pick_tag]))

  // Quads checked for an early give-back of their credits
  for (genvar stage = 0; stage < 2; stage++) begin : g_delay
    for (genvar source = 0; source < 2; source++) begin : g_source
      tag_index_t tag;
      logic linked;

      assign tag = u_lane.u_link.delay_tag_r[stage][source];

      always_comb begin
        linked = 1'b0;
        for (int other = 0; other < TAGS; other++) begin
          if (u_lane.u_link.link_valid_r[other] && tag_index_t'(u_lane.u_link.link_tag_r[other]) == tag)
            linked = 1'b1;
        end
      end

      // A check names a quad with a beat in, or a quad with credits that holds its turn
      `FORMAL_HELPER(h_delay,
                     !i_rst_n || !u_lane.u_link.delay_valid_r[stage][source] ||
          (u_lane.u_link.arrived_r[tag] && (busy_r[tag] || stage == 1)) ||
          (busy_r[tag] && held_r[tag] != '0 && holds[tag] && !u_lane.u_link.returned_r[tag] &&
           u_lane.u_link.delay_credits_r[stage][source] == held_r[tag] &&
           32'(since_retire_r[slot_r[tag]]) >= stage &&
           (source == 1 || 32'(since_retire_r[slot_r[tag]]) == stage)))

      // A quad settled one clock after its issue has no check running yet
      `FORMAL_HELPER(h_delay_fresh,
                     !i_rst_n || !u_lane.u_link.delay_valid_r[stage][source] || !u_lane.u_link.register_r ||
          u_lane.u_link.register_tag_r != tag)

      // A quad is checked once, and a quad checked at its issue has no predecessor link
      `FORMAL_HELPER(h_delay_unlinked,
                     !i_rst_n || !u_lane.u_link.delay_valid_r[stage][source] || source == 0 || !linked)
      for (genvar other = 0; other < 4; other++) begin : g_other
        if (other != 2 * stage + source) begin : g_pair
          `FORMAL_HELPER(h_delay_distinct,
                         !i_rst_n || !u_lane.u_link.delay_valid_r[stage][source] ||
              !u_lane.u_link.delay_valid_r[other/2][other%2] || u_lane.u_link.arrived_r[tag] ||
              u_lane.u_link.delay_tag_r[other/2][other%2] != tag)
        end
      end
    end
  end

  // Beats that entered retire in the last clocks, by position and target
  for (genvar index = 0; index < 3; index++) begin : g_recent
    logic [SLOT_BITS-1:0] recent_slot;
    logic [1:0] recent_target;
    logic recent_owner;

    assign recent_slot = SLOT_BITS'(u_lane.recent_key_r[index] >> (2 + 2 * POSITION_BITS));
    assign recent_target = u_lane.recent_key_r[index][1:0];

    always_comb begin
      recent_owner = 1'b0;
      for (int tag = 0; tag < TAGS; tag++) begin
        if (busy_r[tag] && holds[tag] && slot_r[tag] == recent_slot && 3'(beats_out_r[tag]) > 3'(recent_target))
          recent_owner = 1'b1;
      end
    end

    `FORMAL_HELPER(h_recent,
                   !i_rst_n || !u_lane.recent_valid_r[index] ||
        (u_lane.recent_key_r[index][2+:2*POSITION_BITS] == '0 &&
         (32'(since_retire_r[recent_slot]) <= index || recent_owner)))
  end

  // Parked beats
  for (genvar entry = 0; entry < CREDITS; entry++) begin : g_entry
    order_beat_t item;
    tag_index_t  tag;

    assign item = parked_item[entry];
    assign tag  = parked_tag[entry];

    `FORMAL_HELPER(h_entry,
                   !i_rst_n || !entry_used[entry] ||
        (busy_r[tag] && held_r[tag] != '0 && item.tag == tag_t'(tag) &&
         3'(item.target) >= out_first[tag] && 3'(item.target) < out_first[tag] + quad_count[tag] &&
         item.last == (item.target == targets_m1_r[tag]) && (item.target != targets_m1_r[tag] || done_r[tag]) &&
         item.color[0][9:0] == {item.target, 8'(tag)} && item.mask == quad_mask_t'(mask_r[tag]) &&
         item.slot == tile_slot_t'(slot_r[tag]) && item.qx == '0 && item.qy == '0 &&
         item.ticket == seq_r[tag] && item.parked && item.targets_m1 == targets_m1_r[tag] &&
         item.interval == interval_r[tag] && u_lane.u_park.entry_tag_r[entry] == tag &&
         u_lane.u_park.entry_interval_r[entry] == interval_r[tag] &&
         u_lane.u_park.entry_key_r[entry] == {position_addr(slot_r[tag]), item.target} &&
         u_lane.u_park.entry_mask_r[entry] == item.mask))

    for (genvar other = 0; other < CREDITS; other++) begin : g_other
      if (other != entry) begin : g_pair
        `FORMAL_HELPER(h_entry_distinct,
                       !i_rst_n || !entry_used[entry] || !entry_used[other] || tag != parked_tag[other] ||
            item.target != parked_item[other].target)
      end
    end

    // An entry of a quad that holds its turn is on the ready list, any other on its quad's own list
    logic on_ready;
    logic on_quad;

    always_comb begin
      on_ready = 1'b0;
      on_quad  = 1'b0;
      for (int index = 0; index < CREDITS; index++) begin
        if (32'(index) < 32'(ready_count) && ready_entry[index] == entry) on_ready = 1'b1;
        if (3'(index) < quad_count[tag] && quad_entry[tag][index] == entry) on_quad = 1'b1;
      end
    end

    `FORMAL_HELPER(h_entry_listed,
                   !i_rst_n || !entry_used[entry] || (holds[tag] ? on_ready : on_quad))
  end

  // Ready list: entries in use of quads that hold their turn, each quad's beats in target order
  for (genvar index = 0; index < CREDITS; index++) begin : g_ready
    `FORMAL_HELPER(h_ready_entry,
                   !i_rst_n || 32'(index) >= 32'(ready_count) ||
        (entry_used[ready_entry[index]] && holds[parked_tag[ready_entry[index]]] &&
         (32'(index) + 1 != 32'(ready_count) || u_lane.u_park.ready_tail_r == ready_entry[index])))
    for (genvar later = index + 1; later < CREDITS; later++) begin : g_later
      `FORMAL_HELPER(h_ready_order,
                     !i_rst_n || 32'(later) >= 32'(ready_count) ||
          (ready_entry[index] != ready_entry[later] &&
           (parked_tag[ready_entry[index]] != parked_tag[ready_entry[later]] ||
            parked_item[ready_entry[index]].target < parked_item[ready_entry[later]].target)))
    end
  end

  // Per quad: beat counts, tables, its own parked list and its predecessor's link
  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
    order_entry_t table_entry;
    tag_index_t   successor;

    assign table_entry = order_entry_t'(u_lane.u_tags.u_probe.words[tag]);
    assign successor   = tag_index_t'(u_lane.u_link.link_tag_r[tag]);

    `FORMAL_HELPER(h_idle_tag,
                   !i_rst_n || busy_r[tag] ||
        (!in_s1[tag] && !in_s2[tag] && !in_s3[tag] && !in_pick[tag] && quad_count[tag] == '0 &&
         entries_of[tag] == '0 && !u_lane.in_flight_r[tag] && !u_lane.u_link.link_valid_r[tag] &&
         age_r[tag] == '0))
    `FORMAL_HELPER(h_shader_state,
                   !i_rst_n || !busy_r[tag] ||
        ((done_r[tag] ? next_r[tag] == targets_m1_r[tag] + 2'd1 : next_r[tag] <= targets_m1_r[tag]) &&
         interval_r[tag] >= interval_t'(1) && interval_r[tag] <= interval_t'(4) && mask_r[tag] != '0 &&
         beats_out_r[tag] <= targets_m1_r[tag] &&
         (held_r[tag] == '0 || held_r[tag] == 3'(targets_m1_r[tag]) + 3'd1) && (parked_r[tag] || held_r[tag] == '0) &&
         returned[tag] == out_first[tag] + quad_count[tag] + 3'(in_s2[tag]) + 3'(in_s1[tag]) &&
         entries_of[tag] == quad_count[tag] && (holds[tag] || (!in_s3[tag] && !in_pick[tag]))))
    `FORMAL_HELPER(h_in_flight,
                   !i_rst_n || u_lane.in_flight_r[tag] == (busy_r[tag] && (!done_r[tag] || in_s1[tag])))
    `FORMAL_HELPER(h_expect,
                   !i_rst_n || !busy_r[tag] || u_lane.expect_r[tag] == next_r[tag] - 2'(in_s1[tag]))
    `FORMAL_HELPER(h_tag_table,
                   !i_rst_n || !busy_r[tag] ||
        (table_entry.slot == tile_slot_t'(slot_r[tag]) && table_entry.qx == '0 && table_entry.qy == '0 &&
         table_entry.mask == quad_mask_t'(mask_r[tag]) && table_entry.ticket == seq_r[tag] &&
         table_entry.parked == parked_r[tag] && table_entry.independent == independent_r[tag] &&
         table_entry.targets_m1 == targets_m1_r[tag] &&
         table_entry.interval == interval_r[tag] && !table_entry.may_discard))
    `FORMAL_HELPER(h_kept_table,
                   !i_rst_n || !busy_r[tag] || returned[tag] == 3'(in_s1[tag]) + 3'(in_s2[tag]) ||
        u_lane.u_kept.u_probe.words[tag] == quad_mask_t'(mask_r[tag]))

    // A quad that waits for its turn keeps its parked beats on its own list in target order
    for (genvar index = 0; index < CREDITS; index++) begin : g_list
      `FORMAL_HELPER(h_quad_list,
                     !i_rst_n || holds[tag] || 3'(index) >= quad_count[tag] ||
          (entry_used[quad_entry[tag][index]] && parked_tag[quad_entry[tag][index]] == tag &&
           3'(parked_item[quad_entry[tag][index]].target) == out_first[tag] + 3'(index) &&
           (3'(index) + 3'd1 != quad_count[tag] || u_lane.u_park.quad_tail_r[tag] == quad_entry[tag][index])))
    end

    // A quad that waits for its turn has credits and is linked from its predecessor
    `FORMAL_HELPER(h_waiting,
                   !i_rst_n || !busy_r[tag] || holds[tag] ||
        (u_lane.u_link.register_r && u_lane.u_link.register_tag_r == tag && u_lane.u_link.race) ||
        (held_r[tag] != '0 && busy_r[pred_r[tag]] && slot_r[pred_r[tag]] == slot_r[tag] &&
         seq_r[pred_r[tag]] + 1'b1 == seq_r[tag] && u_lane.u_link.link_valid_r[pred_r[tag]] &&
         tag_index_t'(u_lane.u_link.link_tag_r[pred_r[tag]]) == TAG_BITS'(tag)))
    `FORMAL_HELPER(h_link,
                   !i_rst_n || !u_lane.u_link.link_valid_r[tag] ||
        (busy_r[tag] && busy_r[successor] && held_r[successor] != '0 && slot_r[successor] == slot_r[tag] &&
         seq_r[successor] == seq_r[tag] + 1'b1 && pred_r[successor] == TAG_BITS'(tag) &&
         u_lane.u_link.link_ticket_r[tag] == seq_r[successor] &&
         u_lane.u_link.credits_r[successor] == 3'(targets_m1_r[successor]) + 3'd1))

    // A quad that gave its credits back holds its turn and parks nothing, and its beats reach the
    // ticket stage only after its predecessor's last beat has left blend's window
    `FORMAL_HELPER(h_returned,
                   !i_rst_n || !busy_r[tag] || !parked_r[tag] || held_r[tag] != '0 ||
        (u_lane.u_link.returned_r[tag] && holds[tag] && quad_count[tag] == '0 && !in_pick[tag] &&
         32'(since_retire_r[slot_r[tag]]) >= 1 && (!in_s1[tag] || 32'(since_retire_r[slot_r[tag]]) >= 2) &&
         (!in_s2[tag] || 32'(since_retire_r[slot_r[tag]]) >= 3)))
    `FORMAL_HELPER(h_credits_kept,
                   !i_rst_n || !busy_r[tag] || u_lane.u_link.credits_r[tag] == 3'(targets_m1_r[tag]) + 3'd1)
    `FORMAL_HELPER(h_returned_flag,
                   !i_rst_n || !busy_r[tag] || u_lane.u_link.returned_r[tag] == (parked_r[tag] && held_r[tag] == '0))
    `FORMAL_HELPER(h_arrived,
                   !i_rst_n || !busy_r[tag] || u_lane.u_link.arrived_r[tag] == (returned[tag] != 3'(in_s1[tag])))

    // The give-back model follows the two clocks of the unit's check
    logic checked_first;
    logic checked_second;

    always_comb begin
      checked_first  = 1'b0;
      checked_second = 1'b0;
      if (u_lane.u_link.held && u_lane.u_link.register_tag_r == tag) checked_first = 1'b1;
      for (int source = 0; source < 2; source++) begin
        if (u_lane.u_link.delay_valid_r[0][source] && u_lane.u_link.delay_tag_r[0][source] == tag)
          checked_first = 1'b1;
        if (u_lane.u_link.delay_valid_r[1][source] && u_lane.u_link.delay_tag_r[1][source] == tag)
          checked_second = 1'b1;
      end
    end

    `FORMAL_HELPER(h_give_first,
                   !i_rst_n || give_first_r[tag] == (checked_first && !u_lane.u_link.arrived_r[tag] && !in_s1[tag]))
    `FORMAL_HELPER(h_give_second,
                   !i_rst_n || give_second_r[tag] == (checked_second && !u_lane.u_link.arrived_r[tag] && !in_s1[tag]))

    // A quad without credits holds its turn, parks nothing, and ages with its last beat
    `FORMAL_HELPER(h_unparked,
                   !i_rst_n || !busy_r[tag] || parked_r[tag] ||
        (holds[tag] && quad_count[tag] == '0 && !in_pick[tag] &&
         32'(since_retire_r[slot_r[tag]]) >= BLEND_WRITE))
    `FORMAL_HELPER(h_age,
                   !i_rst_n || !busy_r[tag] || held_r[tag] != '0 ||
        (!done_r[tag] && age_r[tag] == '0) ||
        (age_r[tag] == age_t'(0) && in_s1[tag] && u_lane.s1_beat_r.last) ||
        (age_r[tag] == age_t'(1) && in_s2[tag] && u_lane.s2_beat_r.last) ||
        (age_r[tag] == age_t'(2) && in_s3[tag] && s3_item.last))
  end
`endif

`ifdef FORMAL_PARK_BOUND
  // The pick stage sees frame position slot_frame. The ready list picks at the latest in the first
  // reserved clock (slot_frame 60, frame count 61) unless its head was woken by a retire of the last
  // clocks, and a quad's last parked beat waits behind at most three entries.
  localparam int unsigned WINDOW_START = LAST_BEAT_END + 1;
  localparam int unsigned PICK_TO_RETIRE = 2;

  logic [FRAME_WIDTH-1:0] slot_frame;
  logic [FRAME_WIDTH-1:0] to_window;

  assign slot_frame = frame_r - 1'b1;
  assign to_window  = FRAME_WIDTH'(WINDOW_START) - frame_r;

  // The beat before the pick stage, arrived or picked, has ended by the reserved clocks
  `FORMAL_ASSERT(h_pick_busy,
                 !i_rst_n || u_lane.u_park.busy_r == '0 ||
      7'(slot_frame) + 7'(u_lane.u_park.busy_r) <= 7'(LAST_BEAT_END) ||
      (32'(slot_frame) > LAST_BEAT_END && 7'(slot_frame) + 7'(u_lane.u_park.busy_r) <= 7'(RETURN_FRAME_CLOCKS)))

  // Place of each quad's last beat on the ready list
  logic [TAGS-1:0] last_listed;
  logic [TAGS-1:0][2:0] last_index;
  logic [TAGS-1:0] aging;

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      aging[tag] = busy_r[tag] && done_r[tag] && holds[tag];
      last_listed[tag] = 1'b0;
      last_index[tag] = '0;
      for (int index = 0; index < CREDITS; index++) begin
        if (32'(index) < 32'(ready_count) && parked_tag[ready_entry[index]] == tag &&
            parked_item[ready_entry[index]].last) begin
          last_listed[tag] = 1'b1;
          last_index[tag] = 3'(index);
        end
      end
    end
  end

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_age
    // A quad ages from the clock its turn has come with every beat back, and its last beat then
    // moves towards retire: arrival, ticket stage, ready list, pick register, retire
    `FORMAL_ASSERT(h_age_idle, !i_rst_n || !busy_r[tag] || aging[tag] || age_r[tag] == '0)
    `FORMAL_ASSERT(h_age_stage,
                   !i_rst_n || !aging[tag] || held_r[tag] == '0 ||
        (in_s1[tag] && u_lane.s1_beat_r.last && age_r[tag] == '0) ||
        (in_s2[tag] && u_lane.s2_beat_r.last && 32'(age_r[tag]) <= 1) ||
        (last_listed[tag] &&
         32'(age_r[tag]) + 32'(to_window) + RETURN_FRAME_CLOCKS * 32'(last_index[tag]) + PICK_TO_RETIRE
         <= PARK_BOUND) ||
        (in_pick[tag] && pick_item.last && 32'(age_r[tag]) + 1 <= PARK_BOUND) ||
        (in_s3[tag] && s3_item.last && 32'(age_r[tag]) <= PARK_BOUND))

    // A quad whose last beat is listed behind the beat of a quad that got its turn in the last
    // clocks has aged no longer than that
    for (genvar index = 0; index < CREDITS; index++) begin : g_ahead
      tag_index_t ahead;

      assign ahead = parked_tag[ready_entry[index]];

      `FORMAL_ASSERT(h_age_behind,
                     !i_rst_n || !aging[tag] || !last_listed[tag] || 32'(index) > 32'(last_index[tag]) ||
          32'(since_retire_r[slot_r[ahead]]) > 3 ||
          32'(age_r[tag]) <= 32'(since_retire_r[slot_r[ahead]]) + 2)
    end

    `FORMAL_ASSERT(a_parked_bound, !i_rst_n || held_r[tag] == '0 || 32'(age_r[tag]) <= PARK_BOUND)
  end
`endif

  // Reachability of the parked cases
  logic beat_before_r;

  always_ff @(posedge i_clk) beat_before_r <= i_rst_n && i_ret_valid;

  `FORMAL_COVER(c_back_to_back, i_rst_n && i_ret_valid && beat_before_r)
  `FORMAL_COVER(c_four_targets, i_rst_n && retire_valid && targets_m1_r[retire_tag] == 2'd3)
  `FORMAL_COVER(c_position_reused, i_rst_n && retire_valid && seq_r[retire_tag] != '0)
  `FORMAL_COVER(c_parked_retire,
                i_rst_n && retire_valid && held_r[retire_tag] != '0 && seq_r[retire_tag] != '0
                && age_r[retire_tag] > age_t'(3))
  `FORMAL_COVER(c_parked_two_targets,
                i_rst_n && retire_valid && held_r[retire_tag] == 3'd2 && age_r[retire_tag] > age_t'(4))
  `FORMAL_COVER(c_parked_full, i_rst_n && lane_parked == CREDITS)
  `FORMAL_COVER(c_credits_back, i_rst_n && credit_return != '0)
`ifdef FORMAL_INDEPENDENT
  `FORMAL_COVER(c_retire_early, i_rst_n && retire_valid && seq_r[retire_tag] != retired_r[slot_r[retire_tag]])
  `FORMAL_COVER(c_pass_over,
                i_rst_n && retire_valid && seq_r[retire_tag] == retired_r[slot_r[retire_tag]] &&
                passed[slot_r[retire_tag]] != seq_r[retire_tag] + 1'b1)
  `FORMAL_COVER(c_wake_after_early,
                i_rst_n && retire_valid && held_r[retire_tag] != '0 && u_lane.u_park.ready_count_r != '0 &&
                independent_r != '0)
`endif

endmodule

`undef FORMAL_ASSERT
`undef FORMAL_ASSUME
`undef FORMAL_COVER
`undef FORMAL_PROTOCOL
`undef FORMAL_RETIRE
`undef FORMAL_BEATS
`undef FORMAL_BOUND
`undef FORMAL_PARK_BOUND
`undef FORMAL_HELPER
