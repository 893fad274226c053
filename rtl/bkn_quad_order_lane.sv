// Quad order lane: return intake and retire pipeline

module bkn_quad_order_lane
  import bkn_pkg::*;
  import bkn_quad_order_pkg::*;
#(
    parameter int unsigned TAGS = TAGS_PER_LANE,
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS,
    parameter int unsigned POSITION_BITS = 3,
    parameter int unsigned PARK_DEPTH = PARK_CREDITS,
    localparam int unsigned TABLE_DEPTH = TILE_SLOT_COUNT << (2 * POSITION_BITS),
    localparam int unsigned TABLE_ADDR_WIDTH = $clog2(TABLE_DEPTH),
    localparam int unsigned STATE_INDEX_WIDTH = $clog2(PASS_COPIES * STATES),
    localparam int unsigned FRAME_WIDTH = $clog2(RETURN_FRAME_CLOCKS)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_cancel,
    output logic                                 o_quiet,
    input  logic                                 i_init_valid,
    input  logic         [ TABLE_ADDR_WIDTH-1:0] i_init_addr,
    input  logic         [      FRAME_WIDTH-1:0] i_frame,
    input  logic                                 i_issue_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The tile coordinates of the job are not needed past dispatch
    input  issue_t                               i_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [STATE_INDEX_WIDTH-1:0] o_state_index,
    input  logic                                 i_may_discard,
    input  logic                                 i_ret_valid,
    input  quad_return_t                         i_ret,
    output logic                                 o_retire_valid,
    output retire_t                              o_retire,
    output credit_count_t                        o_credit_return,
    output logic                                 o_retire_beat_valid,
    output retire_beat_t                         o_retire_beat,
    output logic                                 o_error,
    output logic         [$clog2(PARK_DEPTH+1)-1:0] o_parked
);

  localparam int unsigned SLOT_BITS = $clog2(TILE_SLOT_COUNT);
  localparam int unsigned TAG_BITS = $clog2(TAGS);
  localparam int unsigned LAST_BEAT_END = RETURN_FRAME_CLOCKS - RETURN_RESERVED_CLOCKS;

  typedef logic [TABLE_ADDR_WIDTH-1:0] table_addr_t;
  typedef logic [TAG_BITS-1:0] tag_index_t;

  // Ticket table entry of a quad position in a tile slot
  /* verilator lint_off UNUSEDSIGNAL */
  // Quad coordinate bit 0 is the lane and the bits above the tile are the tile's
  function automatic table_addr_t position_addr(tile_slot_t slot, quad_coord_t qx, quad_coord_t qy);
    return {slot[SLOT_BITS-1:0], qy[POSITION_BITS:1], qx[POSITION_BITS:1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A beat between the tag read and the ticket read
  typedef struct packed {
    tag_index_t       tag;
    logic [1:0]       target;
    logic             last;
    logic [3:0][63:0] color;
    logic [3:0][31:0] depth;
    logic [3:0]       discard;
  } beat_t;

  // Write the tag table at issue
  order_entry_t issue_entry;
  order_entry_t entry;
  logic   issue_quad;

  assign issue_quad = i_issue_valid && (i_issue.kind == PAIR_TRIANGLE);
  assign o_state_index = STATE_INDEX_WIDTH'({i_issue.job.copy, i_issue.state_id});

  always_comb begin
    issue_entry.copy = i_issue.job.copy;
    issue_entry.slot = i_issue.job.slot;
    issue_entry.qx = i_issue.qx;
    issue_entry.qy = i_issue.qy;
    issue_entry.mask = i_issue.mask;
    issue_entry.ticket = i_issue.ticket;
    issue_entry.parked = i_issue.parked;
    issue_entry.targets_m1 = i_issue.targets_m1;
    issue_entry.interval = i_issue.interval;
    issue_entry.prim_slot = i_issue.prim_slot;
    issue_entry.state_id = i_issue.state_id;
    issue_entry.front = i_issue.front;
    issue_entry.late = i_issue.late;
    issue_entry.may_discard = i_may_discard;
  end

  bkn_ram_1r1w #(
      .WIDTH($bits(order_entry_t)),
      .DEPTH(TAGS)
  ) u_tags (
      .i_clk    (i_clk),
      .i_rd_en  (i_ret_valid),
      .i_rd_addr(tag_index_t'(i_ret.tag)),
      .o_rd_data(entry),
      .i_wr_en  (issue_quad),
      .i_wr_addr(tag_index_t'(i_issue.tag)),
      .i_wr_data(issue_entry)
  );

  // Take the beat and note its arrival clock
  logic                    s1_valid_r;
  beat_t                   s1_beat_r;
  logic                    s1_tag_range_r;
  logic  [FRAME_WIDTH-1:0] s1_frame_r;
  logic  [            2:0] s1_gap_r;
  logic  [            2:0] since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      since_r <= 3'd7;
    end else begin
      s1_valid_r <= i_ret_valid;
      if (i_ret_valid) begin
        since_r <= 3'd1;
      end else if (since_r != 3'd7) begin
        since_r <= since_r + 3'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ret_valid) begin
      s1_beat_r.tag <= tag_index_t'(i_ret.tag);
      s1_beat_r.target <= i_ret.target;
      s1_beat_r.last <= i_ret.last;
      s1_beat_r.color <= i_ret.color;
      s1_beat_r.depth <= i_ret.depth;
      s1_beat_r.discard <= i_ret.discard;
      s1_tag_range_r <= (32'(i_ret.tag) < TAGS);
      s1_frame_r <= i_frame;
      s1_gap_r <= since_r;
    end
  end

  // Check the beat against its quad and the timing rules
  logic       [TAGS-1:0] in_flight_r;
  logic       [     1:0] expect_r    [TAGS];
  interval_t             previous_r;
  logic                  tag_known;
  interval_t             interval;
  logic                  order_ok;
  logic                  spacing_ok;
  logic                  frame_ok;
  logic                  s1_accept;
  logic                  s1_silent;
  logic                  s1_done;
  logic                  s1_first;
  quad_mask_t            s1_mask;
  quad_mask_t            discarded;

  assign tag_known = s1_tag_range_r && in_flight_r[s1_beat_r.tag];
  assign interval = tag_known ? entry.interval : interval_t'(1);
  assign order_ok = (s1_beat_r.target == expect_r[s1_beat_r.tag])
      && (s1_beat_r.last == (s1_beat_r.target == entry.targets_m1));
  assign spacing_ok = (s1_gap_r >= 3'(previous_r));
  assign frame_ok = (32'(s1_frame_r) + 32'(interval)) <= LAST_BEAT_END;
  assign o_error = s1_valid_r && !(tag_known && order_ok && spacing_ok && frame_ok);

  // A beat that breaks a timing rule still counts as its quad's beat but writes nothing, so its
  // quad retires and the abort that it starts finds every return accepted
  assign s1_accept = s1_valid_r && tag_known && order_ok;
  assign s1_silent = !(spacing_ok && frame_ok);

  // A dropped last beat still ends its quad, so that the abort waits for no further beat of it
  assign s1_done = s1_valid_r && tag_known && s1_beat_r.last;

  // Discard removes every sample of a pixel, on the first beat only
  always_comb begin
    for (int pixel = 0; pixel < 4; pixel++) begin
      discarded[4*pixel+:4] = {4{entry.may_discard && s1_beat_r.discard[pixel]}};
    end
  end

  assign s1_first = (s1_beat_r.target == 2'd0);
  assign s1_mask  = entry.mask & ~discarded;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
      previous_r  <= interval_t'(1);
    end else begin
      if (s1_valid_r) previous_r <= interval;
      for (int tag = 0; tag < TAGS; tag++) begin
        if (issue_quad && (32'(i_issue.tag) == tag)) begin
          in_flight_r[tag] <= 1'b1;
        end else if (s1_done && (32'(s1_beat_r.tag) == tag)) begin
          in_flight_r[tag] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int tag = 0; tag < TAGS; tag++) begin
      if (issue_quad && (32'(i_issue.tag) == tag)) begin
        expect_r[tag] <= 2'd0;
      end else if (s1_accept && (32'(s1_beat_r.tag) == tag)) begin
        expect_r[tag] <= s1_beat_r.target + 2'd1;
      end
    end
  end

  // Read the position's retire ticket and the kept mask of later beats
  logic         s2_valid_r;
  beat_t        s2_beat_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The mask and the discard flag were applied in the stage before
  order_entry_t s2_entry_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         s2_first_r;
  logic         s2_silent_r;
  quad_mask_t   s2_mask_r;
  ticket_t      retire_read;
  quad_mask_t   kept_read;
  table_addr_t  s1_addr;

  assign s1_addr = position_addr(entry.slot, entry.qx, entry.qy);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_accept) begin
      s2_beat_r  <= s1_beat_r;
      s2_entry_r <= entry;
      s2_first_r  <= s1_first;
      s2_silent_r <= s1_silent;
      s2_mask_r   <= s1_mask;
    end
  end

  // The first beat's mask is final here and kept for the later beats of the quad
  logic       kept_last_r;
  tag_index_t kept_last_tag_r;
  quad_mask_t kept_last_mask_r;
  quad_mask_t s2_mask;
  logic       kept_write;

  assign kept_write = s2_valid_r && s2_first_r;

  always_comb begin
    if (s2_silent_r) begin
      s2_mask = '0;
    end else if (s2_first_r) begin
      s2_mask = s2_mask_r;
    end else if (kept_last_r && (kept_last_tag_r == s2_beat_r.tag)) begin
      s2_mask = kept_last_mask_r;
    end else begin
      s2_mask = kept_read;
    end
  end

  bkn_ram_1r1w #(
      .WIDTH($bits(quad_mask_t)),
      .DEPTH(TAGS)
  ) u_kept (
      .i_clk    (i_clk),
      .i_rd_en  (s1_accept),
      .i_rd_addr(s1_beat_r.tag),
      .o_rd_data(kept_read),
      .i_wr_en  (kept_write),
      .i_wr_addr(s2_beat_r.tag),
      .i_wr_data(s2_mask)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_last_r <= 1'b0;
    end else begin
      kept_last_r <= kept_write;
    end
  end

  always_ff @(posedge i_clk) begin
    kept_last_tag_r  <= s2_beat_r.tag;
    kept_last_mask_r <= s2_mask;
  end

  // Gather the beat and its quad for retire or parking
  order_beat_t s2_item;

  always_comb begin
    s2_item.tag = tag_t'(s2_beat_r.tag);
    s2_item.target = s2_beat_r.target;
    s2_item.last = s2_beat_r.last;
    s2_item.interval = s2_entry_r.interval;
    s2_item.mask = s2_mask;
    s2_item.copy = s2_entry_r.copy;
    s2_item.slot = s2_entry_r.slot;
    s2_item.qx = s2_entry_r.qx;
    s2_item.qy = s2_entry_r.qy;
    s2_item.ticket = s2_entry_r.ticket;
    s2_item.parked = s2_entry_r.parked;
    s2_item.targets_m1 = s2_entry_r.targets_m1;
    s2_item.prim_slot = s2_entry_r.prim_slot;
    s2_item.state_id = s2_entry_r.state_id;
    s2_item.front = s2_entry_r.front;
    s2_item.late = s2_entry_r.late;
    s2_item.color = s2_beat_r.color;
    s2_item.depth = s2_first_r ? s2_beat_r.depth : '0;
    s2_item.discard = s2_first_r ? s2_beat_r.discard : '0;
  end

  // Retire tickets per position
  logic        s3_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The interval matters only while a beat waits in parking
  order_beat_t s3_item_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        retire_write;
  table_addr_t retire_write_addr;
  ticket_t     retire_write_data;
  logic        retire_last_r;
  table_addr_t retire_last_addr_r;
  ticket_t     retire_last_data_r;
  ticket_t     retire_ticket;
  table_addr_t s2_addr;

  assign s2_addr = position_addr(s2_entry_r.slot, s2_entry_r.qx, s2_entry_r.qy);
  assign retire_write = i_init_valid || (s3_valid_r && s3_item_r.last);
  assign retire_write_addr = i_init_valid ? i_init_addr : position_addr(
      s3_item_r.slot, s3_item_r.qx, s3_item_r.qy
  );
  assign retire_write_data = i_init_valid ? '0 : s3_item_r.ticket + 1'b1;

  bkn_ram_1r1w #(
      .WIDTH($bits(ticket_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_retire (
      .i_clk    (i_clk),
      .i_rd_en  (s1_accept),
      .i_rd_addr(s1_addr),
      .o_rd_data(retire_read),
      .i_wr_en  (retire_write),
      .i_wr_addr(retire_write_addr),
      .i_wr_data(retire_write_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_last_r <= 1'b0;
    end else begin
      retire_last_r <= retire_write;
    end
  end

  always_ff @(posedge i_clk) begin
    retire_last_addr_r <= retire_write_addr;
    retire_last_data_r <= retire_write_data;
  end

  // The position's retire ticket as of this clock
  always_comb begin
    retire_ticket = retire_read;
    if (retire_last_r && (retire_last_addr_r == s2_addr)) retire_ticket = retire_last_data_r;
    if (retire_write && (retire_write_addr == s2_addr)) retire_ticket = retire_write_data;
  end

  // Retire or park decision
  logic        holds_ticket;
  logic        quad_parked;
  logic        straight;
  logic        park;
  logic        park_space;
  logic        pick_valid;
  order_beat_t pick_beat;
  logic        retire_returned;

  // Blend forwards a stored word only from the write of the clock in which it reads it, so beats of
  // one position and target enter retire at least five clocks apart. A closer beat waits in parking.
  localparam int unsigned RECENT = 3;
  localparam int unsigned KEY_WIDTH = TABLE_ADDR_WIDTH + 2;

  typedef logic [KEY_WIDTH-1:0] beat_key_t;

  logic      [RECENT-1:0] recent_valid_r;
  beat_key_t              recent_key_r [RECENT];
  beat_key_t              s2_key;
  beat_key_t              s3_key;
  beat_key_t              pick_key;
  beat_key_t              head_key;
  logic                   s2_close;
  logic                   head_close;

  assign s2_key = {s2_addr, s2_beat_r.target};
  assign s3_key = {position_addr(s3_item_r.slot, s3_item_r.qx, s3_item_r.qy), s3_item_r.target};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_valid_r <= '0;
    end else begin
      recent_valid_r <= {recent_valid_r[RECENT-2:0], s3_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    recent_key_r[0] <= s3_key;
    for (int index = 1; index < RECENT; index++) recent_key_r[index] <= recent_key_r[index-1];
  end

  always_comb begin
    s2_close = s3_valid_r && (s3_key == s2_key);
    for (int index = 0; index < RECENT; index++) begin
      if (recent_valid_r[index] && (recent_key_r[index] == s2_key)) s2_close = 1'b1;
    end
  end

  // A pick enters retire two clocks later, so it looks one clock less far back
  always_comb begin
    head_close = (straight && (s2_key == head_key)) || (pick_valid && (pick_key == head_key)) ||
        (s3_valid_r && (s3_key == head_key));
    for (int index = 0; index < RECENT - 1; index++) begin
      if (recent_valid_r[index] && (recent_key_r[index] == head_key)) head_close = 1'b1;
    end
  end

  // Send the beat straight to retire only when its quad holds the ticket and has no beat parked
  assign holds_ticket = (s2_entry_r.ticket == retire_ticket);
  assign straight = s2_valid_r && holds_ticket && !quad_parked && !s2_close;
  assign pick_key = {position_addr(pick_beat.slot, pick_beat.qx, pick_beat.qy), pick_beat.target};
  assign park = s2_valid_r && !straight;

  bkn_quad_order_park #(
      .TAGS      (TAGS),
      .PARK_DEPTH(PARK_DEPTH),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_park (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_issue_valid      (issue_quad),
      .i_issue_tag        (tag_index_t'(i_issue.tag)),
      .i_issue_parked     (i_issue.parked),
      .i_issue_predecessor(tag_index_t'(i_issue.predecessor)),
      .i_issue_targets_m1 (i_issue.targets_m1),
      .i_frame            (i_frame),
      .i_arrival_valid    (s1_valid_r),
      .i_arrival_tag      (s1_beat_r.tag),
      .i_arrival_interval (interval),
      .i_query_tag        (s2_beat_r.tag),
      .o_query_parked     (quad_parked),
      .i_park_valid       (park),
      .i_park_ready       (holds_ticket),
      .i_park_beat        (s2_item),
      .i_park_key         (s2_key),
      .o_head_key         (head_key),
      .i_head_blocked     (head_close),
      .o_space            (park_space),
      .i_retire_valid     (o_retire_valid),
      .i_retire_tag       (tag_index_t'(s3_item_r.tag)),
      .o_retire_returned  (retire_returned),
      .o_credit_return    (o_credit_return),
      .o_pick_valid       (pick_valid),
      .o_pick_beat        (pick_beat),
      .o_parked           (o_parked)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= straight || pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (straight) begin
      s3_item_r <= s2_item;
    end else if (pick_valid) begin
      s3_item_r <= pick_beat;
    end
  end

  // Quiet once the shader array owes no beat and the intake is empty
  assign o_quiet = (in_flight_r == '0) && !s1_valid_r && !s2_valid_r && !s3_valid_r;

  // Retire to blend and back to dispatch
  // Write nothing to the tile buffer while an abort cancels
  assign o_retire_beat_valid = s3_valid_r && (s3_item_r.mask != '0) && !i_cancel;
  assign o_retire_valid = s3_valid_r && s3_item_r.last;

  always_comb begin
    o_retire_beat.copy = s3_item_r.copy;
    o_retire_beat.slot = s3_item_r.slot;
    o_retire_beat.qx = s3_item_r.qx;
    o_retire_beat.qy = s3_item_r.qy;
    o_retire_beat.tag = s3_item_r.tag;
    o_retire_beat.target = s3_item_r.target;
    o_retire_beat.first = (s3_item_r.target == 2'd0);
    o_retire_beat.last = s3_item_r.last;
    o_retire_beat.late = s3_item_r.late;
    o_retire_beat.mask = s3_item_r.mask;
    o_retire_beat.state_id = s3_item_r.state_id;
    o_retire_beat.front = s3_item_r.front;
    o_retire_beat.prim_slot = s3_item_r.prim_slot;
    o_retire_beat.color = s3_item_r.color;
    o_retire_beat.depth = s3_item_r.depth;
    o_retire_beat.discard = s3_item_r.discard;
    o_retire.tag = s3_item_r.tag;
    o_retire.slot = s3_item_r.slot;
    o_retire.qx = s3_item_r.qx;
    o_retire.qy = s3_item_r.qy;
    o_retire.retire_ticket = s3_item_r.ticket + 1'b1;
    o_retire.prim_slot = s3_item_r.prim_slot;
    o_retire.credits = (s3_item_r.parked && !retire_returned) ? 3'(s3_item_r.targets_m1) + 3'd1 : 3'd0;
    o_retire.late = s3_item_r.late;
  end

`ifdef BKN_ASSERT
  // A beat of a quad that took no credit never parks, and parking always has room
  a_unparked_straight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park |-> s2_entry_r.parked);
  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park |-> park_space);

  // A beat retires only while its quad holds the position's ticket
  a_ticket_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      straight |-> retire_ticket == s2_entry_r.ticket);

  // The return channel never waits: an accepted beat goes to retire or to parking in its own clock
  a_return_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> straight || (park && park_space));
  a_retire_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(straight && pick_valid));

  // A tag is issued only while free
  a_issue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_quad |-> (32'(i_issue.tag) < TAGS) && !in_flight_r[TAG_BITS'(i_issue.tag)]);

  // Retire and beats come out together with the pipeline
  a_retire_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_beat_valid |-> s3_valid_r);
`endif

endmodule
