// Quad order lane: return intake and retire pipeline

module bkn_quad_order_lane
  import bkn_pkg::*;
#(
    parameter int unsigned TAGS = TAGS_PER_LANE,
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS,
    parameter int unsigned POSITION_BITS = 3,
    localparam int unsigned TABLE_DEPTH = TILE_SLOT_COUNT << (2 * POSITION_BITS),
    localparam int unsigned TABLE_ADDR_WIDTH = $clog2(TABLE_DEPTH),
    localparam int unsigned STATE_INDEX_WIDTH = $clog2(PASS_COPIES * STATES),
    localparam int unsigned FRAME_WIDTH = $clog2(RETURN_FRAME_CLOCKS)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_init_valid,
    input  logic         [ TABLE_ADDR_WIDTH-1:0] i_init_addr,
    input  logic         [      FRAME_WIDTH-1:0] i_frame,
    input  logic                                 i_issue_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Facing and the late flag are for the late depth test, which is not in this pipeline yet
    input  issue_t                               i_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [STATE_INDEX_WIDTH-1:0] o_state_index,
    input  logic                                 i_may_discard,
    input  logic                                 i_ret_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Returned depth is for the late depth test, which is not in this pipeline yet
    input  quad_return_t                         i_ret,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                 o_retire_valid,
    output retire_t                              o_retire,
    output logic                                 o_retire_beat_valid,
    output retire_beat_t                         o_retire_beat,
    output logic                                 o_error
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

  // What the lane keeps of each quad in flight
  typedef struct packed {
    copy_t       copy;
    tile_slot_t  slot;
    quad_coord_t qx;
    quad_coord_t qy;
    quad_mask_t  mask;
    ticket_t     ticket;
    logic        parked;
    logic [1:0]  targets_m1;
    interval_t   interval;
    prim_slot_t  prim_slot;
    state_id_t   state_id;
    logic        may_discard;
  } entry_t;

  // A beat on its way through the retire pipeline
  typedef struct packed {
    tag_index_t       tag;
    logic [1:0]       target;
    logic             last;
    logic [3:0][63:0] color;
  } beat_t;

  // What retire needs of the quad
  typedef struct packed {
    copy_t       copy;
    tile_slot_t  slot;
    quad_coord_t qx;
    quad_coord_t qy;
    ticket_t     ticket;
    logic        parked;
    logic [1:0]  targets_m1;
    prim_slot_t  prim_slot;
    state_id_t   state_id;
  } retire_info_t;

  // Write the tag table at issue
  entry_t issue_entry;
  entry_t entry;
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
    issue_entry.may_discard = i_may_discard;
  end

  bkn_ram_1r1w #(
      .WIDTH($bits(entry_t)),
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
  logic  [            3:0] s1_discard_r;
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
      s1_discard_r <= i_ret.discard;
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
  logic                  s1_first;
  quad_mask_t            s1_mask;
  quad_mask_t            discarded;

  assign tag_known = s1_tag_range_r && in_flight_r[s1_beat_r.tag];
  assign interval = tag_known ? entry.interval : interval_t'(1);
  assign order_ok = (s1_beat_r.target == expect_r[s1_beat_r.tag])
      && (s1_beat_r.last == (s1_beat_r.target == entry.targets_m1));
  assign spacing_ok = (s1_gap_r >= 3'(previous_r));
  assign frame_ok = (32'(s1_frame_r) + 32'(interval)) <= LAST_BEAT_END;
  assign s1_accept = s1_valid_r && tag_known && order_ok && spacing_ok && frame_ok;
  assign o_error = s1_valid_r && !s1_accept;

  // Discard removes every sample of a pixel, on the first beat only
  always_comb begin
    for (int pixel = 0; pixel < 4; pixel++) begin
      discarded[4*pixel+:4] = {4{entry.may_discard && s1_discard_r[pixel]}};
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
        end else if (s1_accept && s1_beat_r.last && (32'(s1_beat_r.tag) == tag)) begin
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
  retire_info_t s2_entry_r;
  logic         s2_first_r;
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
      s2_beat_r <= s1_beat_r;
      s2_entry_r <= '{
          copy: entry.copy,
          slot: entry.slot,
          qx: entry.qx,
          qy: entry.qy,
          ticket: entry.ticket,
          parked: entry.parked,
          targets_m1: entry.targets_m1,
          prim_slot: entry.prim_slot,
          state_id: entry.state_id
      };
      s2_first_r <= s1_first;
      s2_mask_r <= s1_mask;
    end
  end

  // Late depth test stage: the first beat's mask is final here and kept for the later beats
  logic       kept_last_r;
  tag_index_t kept_last_tag_r;
  quad_mask_t kept_last_mask_r;
  quad_mask_t s2_mask;
  logic       kept_write;

  assign kept_write = s2_valid_r && s2_first_r;

  always_comb begin
    if (s2_first_r) begin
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

  // Retire tickets per position
  logic                     s3_valid_r;
  tag_index_t               s3_tag_r;
  logic         [1:0]       s3_target_r;
  logic                     s3_last_r;
  logic         [3:0][63:0] s3_color_r;
  retire_info_t             s3_entry_r;
  quad_mask_t               s3_mask_r;
  logic                     retire_write;
  table_addr_t              retire_write_addr;
  ticket_t                  retire_write_data;
  logic                     retire_last_r;
  table_addr_t              retire_last_addr_r;
  ticket_t                  retire_last_data_r;
  ticket_t                  retire_ticket;
  table_addr_t              s2_addr;

  assign s2_addr = position_addr(s2_entry_r.slot, s2_entry_r.qx, s2_entry_r.qy);
  assign retire_write = i_init_valid || (s3_valid_r && s3_last_r);
  assign retire_write_addr = i_init_valid ? i_init_addr : position_addr(
      s3_entry_r.slot, s3_entry_r.qx, s3_entry_r.qy
  );
  assign retire_write_data = i_init_valid ? '0 : s3_entry_r.ticket + 1'b1;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_tag_r    <= s2_beat_r.tag;
      s3_target_r <= s2_beat_r.target;
      s3_last_r   <= s2_beat_r.last;
      s3_color_r  <= s2_beat_r.color;
      s3_entry_r  <= s2_entry_r;
      s3_mask_r   <= s2_mask;
    end
  end

  // Retire to blend and back to dispatch
  assign o_retire_beat_valid = s3_valid_r && (s3_mask_r != '0);
  assign o_retire_valid = s3_valid_r && s3_last_r;

  always_comb begin
    o_retire_beat = '0;
    o_retire = '0;
    o_retire_beat.copy = s3_entry_r.copy;
    o_retire_beat.tag = tag_t'(s3_tag_r);
    o_retire_beat.first = (s3_target_r == 2'd0);
    o_retire_beat.last = s3_last_r;
    o_retire_beat.slot = s3_entry_r.slot;
    o_retire_beat.qx = s3_entry_r.qx;
    o_retire_beat.qy = s3_entry_r.qy;
    o_retire_beat.target = s3_target_r;
    o_retire_beat.mask = s3_mask_r;
    o_retire_beat.state_id = s3_entry_r.state_id;
    o_retire_beat.color = s3_color_r;
    o_retire.tag = tag_t'(s3_tag_r);
    o_retire.slot = s3_entry_r.slot;
    o_retire.qx = s3_entry_r.qx;
    o_retire.qy = s3_entry_r.qy;
    o_retire.retire_ticket = s3_entry_r.ticket + 1'b1;
    o_retire.prim_slot = s3_entry_r.prim_slot;
    o_retire.credits = s3_entry_r.parked ? 3'(s3_entry_r.targets_m1) + 3'd1 : 3'd0;
  end

`ifdef BKN_ASSERT
  // Only unparked quads are dispatched, and each finds its ticket current when it returns
  a_unparked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_quad |-> !i_issue.parked);
  a_ticket_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && !s2_entry_r.parked |-> retire_ticket == s2_entry_r.ticket);

  // A tag is issued only while free
  a_issue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_quad |-> (32'(i_issue.tag) < TAGS) && !in_flight_r[TAG_BITS'(i_issue.tag)]);

  // Retire and beats come out together with the pipeline
  a_retire_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_beat_valid |-> s3_valid_r);
`endif

endmodule
