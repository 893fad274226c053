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
  table_addr_t issue_addr;

  assign issue_quad = i_issue_valid && (i_issue.kind == PAIR_TRIANGLE);
  assign issue_addr = position_addr(i_issue.job.slot, i_issue.qx, i_issue.qy);
  assign o_state_index = STATE_INDEX_WIDTH'({i_issue.job.copy, i_issue.state_id});

  always_comb begin
    issue_entry.copy = i_issue.job.copy;
    issue_entry.slot = i_issue.job.slot;
    issue_entry.qx = i_issue.qx;
    issue_entry.qy = i_issue.qy;
    issue_entry.mask = i_issue.mask;
    issue_entry.ticket = i_issue.ticket;
    issue_entry.parked = i_issue.parked;
    issue_entry.independent = i_issue.independent;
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
  logic                    s1_issued_r;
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
      s1_issued_r <= issue_quad && (i_ret.tag == i_issue.tag);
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

  // A beat in its tag's issue clock names a tag not yet in flight, although the issue has set
  // in_flight_r by now. The tag read of that clock returned the entry from before the issue's write.
  assign tag_known = s1_tag_range_r && in_flight_r[s1_beat_r.tag] && !s1_issued_r;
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

  // Position and target of a beat, for the spacing in retire
  localparam int unsigned KEY_WIDTH = TABLE_ADDR_WIDTH + 2;

  typedef logic [KEY_WIDTH-1:0] beat_key_t;

  // Retire state per position: one read per clock, for a returned beat in the stage before or for
  // the pick of this clock, and one write per clock from the retire stage
  logic            state_read;
  table_addr_t     state_read_addr;
  table_addr_t     state_addr_r;
  position_state_t state_read_data;
  position_state_t state;
  detached_t       detached_read;
  detached_t       detached;
  logic            state_write;
  table_addr_t     state_write_addr;
  position_state_t state_write_data;
  logic            state_last_r;
  table_addr_t     state_last_addr_r;
  position_state_t state_last_data_r;
  logic            s3_valid_r;
  logic            s3_retire_r;
  table_addr_t     s3_addr_r;
  position_state_t s3_state_r;
  logic            s3_advance_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The interval matters only while a beat waits in parking
  order_beat_t     s3_item_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            pick;
  logic            pick_valid;
  order_beat_t     pick_beat;
  beat_key_t       head_key;
  quad_mask_t      head_mask;
  table_addr_t     s2_addr;

  assign s2_addr = position_addr(s2_entry_r.slot, s2_entry_r.qx, s2_entry_r.qy);
  assign state_read = s1_accept || pick;
  assign state_read_addr = s1_accept ? s1_addr : head_key[KEY_WIDTH-1:2];
  assign state_write = i_init_valid || s3_retire_r;
  assign state_write_addr = i_init_valid ? i_init_addr : s3_addr_r;
  assign state_write_data = i_init_valid ? '0 : s3_state_r;

  bkn_ram_1r1w #(
      .WIDTH($bits(position_state_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_retire (
      .i_clk    (i_clk),
      .i_rd_en  (state_read),
      .i_rd_addr(state_read_addr),
      .o_rd_data(state_read_data),
      .i_wr_en  (state_write),
      .i_wr_addr(state_write_addr),
      .i_wr_data(state_write_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_last_r <= 1'b0;
    end else begin
      state_last_r <= state_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_read) state_addr_r <= state_read_addr;
    state_last_addr_r <= state_write_addr;
    state_last_data_r <= state_write_data;
  end

  // The position's retire state as of this clock
  always_comb begin
    state = state_read_data;
    if (state_last_r && (state_last_addr_r == state_addr_r)) state = state_last_data_r;
    if (state_write && (state_write_addr == state_addr_r)) state = state_write_data;
  end

  // Copy of the retire tickets, read at a dependent quad's issue to tell whether the ticket has
  // reached it. The issue of the clock before is the one whose answer is due.
  ticket_t     reached_read;
  ticket_t     reached;
  table_addr_t reached_addr_r;

  bkn_ram_1r1w #(
      .WIDTH($bits(ticket_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_reached (
      .i_clk    (i_clk),
      .i_rd_en  (issue_quad),
      .i_rd_addr(issue_addr),
      .o_rd_data(reached_read),
      .i_wr_en  (state_write),
      .i_wr_addr(state_write_addr),
      .i_wr_data(state_write_data.ticket)
  );

  always_ff @(posedge i_clk) begin
    if (issue_quad) reached_addr_r <= issue_addr;
  end

  always_comb begin
    reached = reached_read;
    if (state_last_r && (state_last_addr_r == reached_addr_r)) reached = state_last_data_r.ticket;
    if (state_write && (state_write_addr == reached_addr_r)) reached = state_write_data.ticket;
  end

  // Dependent quads registered at their position at issue, with the same read address
  logic        register_valid;
  table_addr_t register_addr;
  detached_t   register_entry;
  logic        register_last_r;
  table_addr_t register_last_addr_r;
  detached_t   register_last_r_entry;

  bkn_ram_1r1w #(
      .WIDTH($bits(detached_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_detached (
      .i_clk    (i_clk),
      .i_rd_en  (state_read),
      .i_rd_addr(state_read_addr),
      .o_rd_data(detached_read),
      .i_wr_en  (register_valid),
      .i_wr_addr(register_addr),
      .i_wr_data(register_entry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      register_last_r <= 1'b0;
    end else begin
      register_last_r <= register_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    register_last_addr_r  <= register_addr;
    register_last_r_entry <= register_entry;
  end

  always_comb begin
    detached = detached_read;
    if (register_last_r && (register_last_addr_r == state_addr_r)) detached = register_last_r_entry;
    if (register_valid && (register_addr == state_addr_r)) detached = register_entry;
  end

  // Beats of one position and target whose samples meet enter retire at least five clocks apart,
  // because blend forwards a stored word only from the write of the clock in which it reads it. A
  // closer beat of a dependent quad waits in parking. Quads of disjoint samples need no spacing.
  localparam int unsigned RECENT = 3;

  logic      [RECENT-1:0] recent_valid_r;
  beat_key_t              recent_key_r [RECENT];
  quad_mask_t             recent_mask_r[RECENT];
  beat_key_t              s2_key;
  beat_key_t              s3_key;
  beat_key_t              pick_key;
  logic                   s2_close;
  logic                   head_close;
  logic                   straight;

  assign s2_key = {s2_addr, s2_beat_r.target};
  assign s3_key = {position_addr(s3_item_r.slot, s3_item_r.qx, s3_item_r.qy), s3_item_r.target};
  assign pick_key = {position_addr(pick_beat.slot, pick_beat.qx, pick_beat.qy), pick_beat.target};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_valid_r <= '0;
    end else begin
      recent_valid_r <= {recent_valid_r[RECENT-2:0], s3_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    recent_key_r[0]  <= s3_key;
    recent_mask_r[0] <= s3_item_r.mask;
    for (int index = 1; index < RECENT; index++) begin
      recent_key_r[index]  <= recent_key_r[index-1];
      recent_mask_r[index] <= recent_mask_r[index-1];
    end
  end

  // Compare with the quad's dispatched mask, which holds every sample that its beats can write
  always_comb begin
    s2_close = s3_valid_r && (s3_key == s2_key) && ((s3_item_r.mask & s2_entry_r.mask) != '0);
    for (int index = 0; index < RECENT; index++) begin
      if (recent_valid_r[index] && (recent_key_r[index] == s2_key) &&
          ((recent_mask_r[index] & s2_entry_r.mask) != '0)) begin
        s2_close = 1'b1;
      end
    end
  end

  // A pick enters retire two clocks later, so it looks one clock less far back
  always_comb begin
    head_close = (straight && (s2_key == head_key) && ((s2_entry_r.mask & head_mask) != '0)) ||
        (pick_valid && (pick_key == head_key) && ((pick_beat.mask & head_mask) != '0)) ||
        (s3_valid_r && (s3_key == head_key) && ((s3_item_r.mask & head_mask) != '0));
    for (int index = 0; index < RECENT - 1; index++) begin
      if (recent_valid_r[index] && (recent_key_r[index] == head_key) &&
          ((recent_mask_r[index] & head_mask) != '0)) begin
        head_close = 1'b1;
      end
    end
  end

  // Retire or park decision. An independent quad retires as its beats return. A dependent quad's
  // beat goes straight only while its quad holds the retire ticket and has no beat parked.
  logic holds_ticket;
  logic quad_parked;
  logic park;
  logic park_space;

  assign holds_ticket = (s2_entry_r.ticket == state.ticket);
  assign straight = s2_valid_r && (s2_entry_r.independent || (holds_ticket && !quad_parked &&
      !(s2_entry_r.parked && s2_close)));
  assign park = s2_valid_r && !straight;

  // Pass the retire ticket over a quad's last beat and wake the dependent quad that it reaches: the
  // successor linked to the retiring quad, the quad waiting at the position, or one registered there
  order_beat_t     op_item;
  logic            op_valid;
  logic            op_retire;
  position_state_t op_state;
  logic            op_advance;
  logic            link_valid;
  tag_index_t      link_tag;
  ticket_t         link_ticket;
  logic            detached_live;
  logic            op_wake;
  tag_index_t      op_wake_tag;
  logic            s3_wake_r;
  tag_index_t      s3_wake_tag_r;

  assign op_valid = straight || pick_valid;
  assign op_item = straight ? s2_item : pick_beat;
  assign op_retire = op_valid && op_item.last;
  assign op_advance = (op_item.ticket == state.ticket);

  always_comb begin
    op_state = retire_advance(state, op_item.ticket);
    op_wake = 1'b0;
    op_wake_tag = link_tag;
    if (op_advance) begin
      if (link_valid) begin
        if (op_state.ticket == link_ticket) begin
          op_wake = 1'b1;
        end else begin
          op_state.waiting = 1'b1;
          op_state.waiter_tag = tag_t'(link_tag);
          op_state.waiter_ticket = link_ticket;
        end
      end else if (state.waiting && (op_state.ticket == state.waiter_ticket)) begin
        op_wake = 1'b1;
        op_wake_tag = tag_index_t'(state.waiter_tag);
        op_state.waiting = 1'b0;
      end else if (detached_live && (op_state.ticket == detached.ticket)) begin
        op_wake = 1'b1;
        op_wake_tag = tag_index_t'(detached.tag);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r   <= 1'b0;
      s3_retire_r  <= 1'b0;
      s3_advance_r <= 1'b0;
      s3_wake_r    <= 1'b0;
    end else begin
      s3_valid_r   <= op_valid;
      s3_retire_r  <= op_retire;
      s3_advance_r <= op_retire && op_advance;
      s3_wake_r    <= op_retire && op_wake;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid) begin
      s3_item_r     <= op_item;
      s3_addr_r     <= state_addr_r;
      s3_state_r    <= op_state;
      s3_wake_tag_r <= op_wake_tag;
    end
  end

  // Links, registrations and early credit return. A beat in its tag's issue clock does not arrive
  // for the new quad, so it leaves the quad's early credit return alone.
  logic       arrival_valid;
  logic       race_valid;
  tag_index_t race_tag;
  logic       wake_valid;
  tag_index_t wake_tag;
  logic       retire_returned;

  assign arrival_valid = s1_valid_r && !s1_issued_r;
  assign wake_valid = s3_wake_r || race_valid;
  assign wake_tag = s3_wake_r ? s3_wake_tag_r : race_tag;

  bkn_quad_order_link #(
      .TAGS      (TAGS),
      .ADDR_WIDTH(TABLE_ADDR_WIDTH)
  ) u_link (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_issue_valid      (issue_quad),
      .i_issue_tag        (tag_index_t'(i_issue.tag)),
      .i_issue_parked     (i_issue.parked),
      .i_issue_linked     (i_issue.linked),
      .i_issue_predecessor(tag_index_t'(i_issue.predecessor)),
      .i_issue_ticket     (i_issue.ticket),
      .i_issue_targets_m1 (i_issue.targets_m1),
      .i_issue_addr       (issue_addr),
      .i_landing_valid    (s3_advance_r),
      .i_landing_addr     (s3_addr_r),
      .i_landing_ticket   (s3_state_r.ticket),
      .i_retiring_valid   (op_retire),
      .i_retiring_tag     (tag_index_t'(op_item.tag)),
      .i_retire_valid     (o_retire_valid),
      .i_retire_tag       (tag_index_t'(s3_item_r.tag)),
      .o_link_valid       (link_valid),
      .o_link_tag         (link_tag),
      .o_link_ticket      (link_ticket),
      .i_detached_tag     (tag_index_t'(detached.tag)),
      .i_detached_addr    (state_addr_r),
      .o_detached_live    (detached_live),
      .o_register_valid   (register_valid),
      .o_register_addr    (register_addr),
      .i_register_reached (reached),
      .o_register         (register_entry),
      .o_race_valid       (race_valid),
      .o_race_tag         (race_tag),
      .i_wake_valid       (wake_valid),
      .i_wake_tag         (wake_tag),
      .i_arrival_valid    (arrival_valid),
      .i_arrival_tag      (s1_beat_r.tag),
      .o_retire_returned  (retire_returned),
      .o_credit_return    (o_credit_return)
  );

  // Parking storage and the ready list
  bkn_quad_order_park #(
      .TAGS      (TAGS),
      .PARK_DEPTH(PARK_DEPTH),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_park (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_frame           (i_frame),
      .i_arrival_valid   (s1_valid_r),
      .i_arrival_interval(interval),
      .i_query_tag       (s2_beat_r.tag),
      .o_query_parked    (quad_parked),
      .i_park_valid      (park),
      .i_park_ready      (holds_ticket),
      .i_park_beat       (s2_item),
      .i_park_key        (s2_key),
      .o_head_key        (head_key),
      .o_head_mask       (head_mask),
      .i_head_blocked    (head_close),
      .o_space           (park_space),
      .i_wake_valid      (wake_valid),
      .i_wake_tag        (wake_tag),
      .o_pick            (pick),
      .o_pick_valid      (pick_valid),
      .o_pick_beat       (pick_beat),
      .o_parked          (o_parked)
  );

  // Quiet once the shader array owes no beat and the intake is empty
  assign o_quiet = (in_flight_r == '0) && !s1_valid_r && !s2_valid_r && !s3_valid_r;

  // Retire to blend and back to dispatch
  // Write nothing to the tile buffer while an abort cancels
  assign o_retire_beat_valid = s3_valid_r && (s3_item_r.mask != '0) && !i_cancel;
  assign o_retire_valid = s3_retire_r;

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
    o_retire.retire_ticket = s3_state_r.ticket;
    o_retire.prim_slot = s3_item_r.prim_slot;
    o_retire.credits = (s3_item_r.parked && !retire_returned) ? 3'(s3_item_r.targets_m1) + 3'd1 : 3'd0;
    o_retire.late = s3_item_r.late;
  end

`ifdef BKN_ASSERT
  // Only a dependent quad parks, and parking always has room
  a_dependent_parks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park |-> s2_entry_r.parked);
  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park |-> park_space);

  // A beat of an ordered quad retires only while its quad holds the position's ticket, and a quad
  // outside the retire window never retires ahead of it
  a_ticket_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      straight && !s2_entry_r.independent |-> holds_ticket);
  a_ticket_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_retire |-> ticket_t'(op_item.ticket - state.ticket) <= ticket_t'(ORDER_WINDOW));

  // Beats of quads without credits never meet a close beat of overlapping samples
  a_unparked_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && !s2_entry_r.parked |-> !s2_close);

  // The return channel never waits: an accepted beat goes to retire or to parking in its own clock
  a_return_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> straight || (park && park_space));
  a_retire_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(straight && pick_valid));

  // One quad waits at a position, and a retire's own wake and a registration's never meet
  a_waiter_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_retire && op_advance && link_valid |-> !state.waiting);
  a_wake_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s3_wake_r && race_valid));

  // The read of a pick is never taken by a returned beat
  a_read_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s1_accept && pick));

  // A beat in its tag's issue clock is a protocol error and never counts as the quad's beat
  a_issue_clock_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ret_valid && issue_quad && (i_ret.tag == i_issue.tag) |=> o_error && !s1_accept && !s1_done);

  // A tag is issued only while free
  a_issue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_quad |-> (32'(i_issue.tag) < TAGS) && !in_flight_r[TAG_BITS'(i_issue.tag)]);

  // Retire and beats come out together with the pipeline
  a_retire_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_beat_valid |-> s3_valid_r);
`endif

endmodule
