// Quad dispatch lane

module bkn_quad_dispatch_lane
  import bkn_pkg::*;
  import bkn_quad_dispatch_pkg::*;
#(
    parameter int unsigned TAGS = TAGS_PER_LANE,
    parameter int unsigned PRIM_SLOT_COUNT = PRIM_SLOTS,
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS,
    parameter int unsigned POSITION_BITS = 3,
    localparam int unsigned TABLE_DEPTH = TILE_SLOT_COUNT << (2 * POSITION_BITS),
    localparam int unsigned TABLE_ADDR_WIDTH = $clog2(TABLE_DEPTH),
    localparam int unsigned STATE_INDEX_WIDTH = $clog2(PASS_COPIES * STATES)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_cancel,
    input  logic                                    i_init_valid,
    input  logic            [ TABLE_ADDR_WIDTH-1:0] i_init_addr,
    input  logic                                    i_zs_quad_valid,
    output logic                                    o_zs_quad_ready,
    input  zs_quad_t                                i_zs_quad,
    output logic                                    o_accept_valid,
    output prim_slot_t                              o_accept_slot,
    output logic            [STATE_INDEX_WIDTH-1:0] o_state_index,
    input  dispatch_flags_t                         i_state_flags,
    input  pass_t           [      PASS_COPIES-1:0] i_rnd_pass,
    input  logic                                    i_unsent_valid,
    input  logic            [                  7:0] i_unsent_sequence,
    output logic                                    o_quad_valid,
    input  logic                                    i_quad_ready,
    output quad_dispatch_t                          o_quad,
    output logic                                    o_issue_valid,
    output issue_t                                  o_issue,
    output logic                                    o_credit_request,
    output logic            [                  2:0] o_credit_need,
    input  logic                                    i_credit_grant,
    input  logic                                    i_retire_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Primitive references and credits of a retire are counted by the parent
    input  retire_t                                 i_retire
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SLOT_BITS = $clog2(TILE_SLOT_COUNT);
  localparam int unsigned PRIM_SLOT_BITS = $clog2(PRIM_SLOT_COUNT);
  localparam int unsigned TAG_BITS = $clog2(TAGS);

  typedef logic [TABLE_ADDR_WIDTH-1:0] table_addr_t;

  // Ticket table entry of a quad position in a tile slot
  /* verilator lint_off UNUSEDSIGNAL */
  // Quad coordinate bit 0 is the lane and the bits above the tile are the tile's
  function automatic table_addr_t position_addr(tile_slot_t slot, quad_coord_t qx, quad_coord_t qy);
    return {slot[SLOT_BITS-1:0], qy[POSITION_BITS:1], qx[POSITION_BITS:1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Quad between the ticket lookup and the output register
  typedef struct packed {
    zs_quad_t    quad;
    table_addr_t addr;
    interval_t   interval;
    logic [1:0]  targets_m1;
  } lookup_t;

  // Input stage
  logic     in_keep;
  logic     in_valid;
  logic     in_ready;
  logic     accept;
  logic     a_valid;
  zs_quad_t a_quad;
  logic     a_to_b;
  pass_t    a_pass;
  logic     a_late;
  lookup_t  a_lookup;

  // Tile starts and other tokens end here, once their sequence stamp has been seen
  assign in_keep = (i_zs_quad.kind == PAIR_TRIANGLE) || (i_zs_quad.kind == PAIR_TILE_END);
  assign in_valid = i_zs_quad_valid && in_keep && !i_init_valid;
  assign o_zs_quad_ready = in_ready && !i_init_valid;
  assign accept = i_zs_quad_valid && o_zs_quad_ready && !i_cancel;

  // Count the primitive reference as soon as the quad is taken
  assign o_accept_valid = accept && (i_zs_quad.kind == PAIR_TRIANGLE);
  assign o_accept_slot = prim_slot_t'(i_zs_quad.prim_sequence[PRIM_SLOT_BITS-1:0]);

  // Take quads through a skid buffer, so that the ready to the depth unit is a register. While an
  // abort cancels, the buffer keeps taking quads and drops them at its output.
  bkn_skid #(
      .WIDTH($bits(zs_quad_t))
  ) u_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (i_zs_quad),
      .o_valid(a_valid),
      .i_ready(a_to_b || i_cancel),
      .o_data (a_quad)
  );

  // Interval from the quad's pass copy and state
  assign o_state_index = STATE_INDEX_WIDTH'({a_quad.job.copy, a_quad.state_id});
  assign a_pass = i_rnd_pass[a_quad.job.copy];

  // Shaders that write depth or discard always test late
  assign a_late = a_quad.late || i_state_flags.writes_depth || i_state_flags.may_discard;

  always_comb begin
    a_lookup.quad = a_quad;
    a_lookup.quad.late = a_late;
    a_lookup.addr = position_addr(a_quad.job.slot, a_quad.qx, a_quad.qy);
    a_lookup.interval = beat_interval(a_pass, i_state_flags.blend_enable, a_late);
    a_lookup.targets_m1 = a_pass.desc.targets_m1;
  end

  // Issue table word: the next ticket, the masks of the quads issued since the position last
  // drained, and the last ordered quad with the count of independent quads issued after it
  typedef logic [$clog2(ORDER_WINDOW+1)-1:0] between_t;

  typedef struct packed {
    tag_t       last_tag;
    between_t   between;
    quad_mask_t samples;
    ticket_t    ticket;
  } issue_word_t;

  // Ticket tables: issue tickets and the shadow of the retire tickets
  logic        b_valid_r;
  lookup_t     b_r;
  logic        b_to_c;
  logic        b_triangle;
  issue_word_t issue_word;
  ticket_t     issue_ticket;
  ticket_t     shadow_ticket;
  issue_word_t issue_read;
  ticket_t     shadow_read;
  logic        issue_write;
  table_addr_t issue_write_addr;
  issue_word_t issue_write_data;
  issue_word_t issue_next;
  logic        shadow_write;
  table_addr_t shadow_write_addr;
  ticket_t     shadow_write_data;
  table_addr_t retire_addr;
  logic        [TAG_BITS-1:0] tag_pick;

  assign a_to_b = a_valid && (!b_valid_r || b_to_c) && !i_cancel;
  assign retire_addr = position_addr(i_retire.slot, i_retire.qx, i_retire.qy);

  assign issue_write = i_init_valid || (b_to_c && b_triangle);
  assign issue_write_addr = i_init_valid ? i_init_addr : b_r.addr;
  assign issue_write_data = i_init_valid ? '0 : issue_next;
  assign shadow_write = i_init_valid || i_retire_valid;
  assign shadow_write_addr = i_init_valid ? i_init_addr : retire_addr;
  assign shadow_write_data = i_init_valid ? '0 : i_retire.retire_ticket;

  bkn_ram_1r1w #(
      .WIDTH($bits(issue_word_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_issue (
      .i_clk    (i_clk),
      .i_rd_en  (a_to_b),
      .i_rd_addr(a_lookup.addr),
      .o_rd_data(issue_read),
      .i_wr_en  (issue_write),
      .i_wr_addr(issue_write_addr),
      .i_wr_data(issue_write_data)
  );

  bkn_ram_1r1w #(
      .WIDTH($bits(ticket_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_shadow (
      .i_clk    (i_clk),
      .i_rd_en  (a_to_b),
      .i_rd_addr(a_lookup.addr),
      .o_rd_data(shadow_read),
      .i_wr_en  (shadow_write),
      .i_wr_addr(shadow_write_addr),
      .i_wr_data(shadow_write_data)
  );

  // Writes of the clock of the read are not in the read data, so forward them
  logic        b_fresh_r;
  issue_word_t b_issue_r;
  ticket_t     b_shadow_r;
  logic        issue_last_r;
  table_addr_t issue_last_addr_r;
  issue_word_t issue_last_data_r;
  logic        shadow_last_r;
  table_addr_t shadow_last_addr_r;
  ticket_t     shadow_last_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_last_r  <= 1'b0;
      shadow_last_r <= 1'b0;
    end else begin
      issue_last_r  <= issue_write;
      shadow_last_r <= shadow_write;
    end
  end

  always_ff @(posedge i_clk) begin
    issue_last_addr_r  <= issue_write_addr;
    issue_last_data_r  <= issue_write_data;
    shadow_last_addr_r <= shadow_write_addr;
    shadow_last_data_r <= shadow_write_data;
  end

  always_comb begin
    issue_word    = b_issue_r;
    shadow_ticket = b_shadow_r;
    if (b_fresh_r) begin
      issue_word    = (issue_last_r && issue_last_addr_r == b_r.addr) ? issue_last_data_r : issue_read;
      shadow_ticket = (shadow_last_r && shadow_last_addr_r == b_r.addr) ? shadow_last_data_r : shadow_read;
    end
  end

  assign issue_ticket = issue_word.ticket;

  // Free tags, lowest first
  logic [TAGS-1:0] tag_free_r;

  always_comb begin
    tag_pick = '0;
    for (int tag = TAGS - 1; tag >= 0; tag--) begin
      if (tag_free_r[tag]) tag_pick = TAG_BITS'(tag);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_free_r <= '1;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (i_retire_valid && (32'(i_retire.tag) == tag)) begin
          tag_free_r[tag] <= 1'b1;
        end else if (b_to_c && b_triangle && (32'(tag_pick) == tag)) begin
          tag_free_r[tag] <= 1'b0;
        end
      end
    end
  end

  // Classify the quad against the quads pending at its position. A quad whose samples miss every
  // pending quad's, within the retire window, is independent and needs no credit.
  ticket_t  distance;
  ticket_t  predecessor_distance;
  logic     pending;
  logic     overlap;
  logic     independent;
  logic     dependent;
  logic     predecessor_live;

  assign distance = issue_ticket - shadow_ticket;
  assign predecessor_distance = issue_ticket - ticket_t'(issue_word.between) - 1'b1 - shadow_ticket;
  assign pending = (distance != '0);
  assign overlap = ((b_r.quad.mask & issue_word.samples) != '0);
  assign independent = pending && !overlap && (distance <= ticket_t'(ORDER_WINDOW));
  assign dependent = pending && !independent;

  // The last ordered quad is still pending only while dispatch has not seen its retire, so its tag
  // has not been handed out again
  assign predecessor_live = (predecessor_distance < distance);

  always_comb begin
    issue_next.ticket = issue_ticket + 1'b1;
    issue_next.samples = pending ? (issue_word.samples | b_r.quad.mask) : b_r.quad.mask;
    issue_next.last_tag = independent ? issue_word.last_tag : tag_t'(tag_pick);
    issue_next.between = independent ? issue_word.between + 1'b1 : '0;
  end

  // A quad goes on once a tag is free and its planes are out. A dependent quad also needs one
  // parking credit per target from the shared pool.
  logic planes_out;
  logic b_ready;
  logic b_go;
  logic c_ready;

  assign b_triangle = (b_r.quad.kind == PAIR_TRIANGLE);
  // The unsent tokens are the oldest one, named by the sequence, and at most one after it
  assign planes_out = !(i_unsent_valid && (8'(b_r.quad.prim_sequence - i_unsent_sequence) <= 8'd1));
  assign b_ready = b_valid_r && c_ready && !i_cancel;
  assign o_credit_request = b_ready && b_triangle && dependent && (tag_free_r != '0) && planes_out;
  assign o_credit_need = 3'(b_r.targets_m1) + 3'd1;
  assign b_go = !b_triangle || ((tag_free_r != '0) && planes_out && (!dependent || i_credit_grant));
  assign b_to_c = b_ready && b_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cancel) begin
      b_valid_r <= 1'b0;
      b_fresh_r <= 1'b0;
    end else if (a_to_b) begin
      b_valid_r <= 1'b1;
      b_fresh_r <= 1'b1;
    end else begin
      if (b_to_c) b_valid_r <= 1'b0;
      b_fresh_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_to_b) begin
      b_r <= a_lookup;
    end
    b_issue_r <= issue_word;
    b_shadow_r <= (i_retire_valid && (retire_addr == b_r.addr)) ? i_retire.retire_ticket : shadow_ticket;
  end

  // Output toward the shader array, behind a skid buffer so that the shader array's ready reaches
  // only the buffer's output register
  issue_t b_issue;
  issue_t c_issue;
  logic   c_valid;
  logic   c_taken;

  always_comb begin
    b_issue.kind = b_r.quad.kind;
    b_issue.tag = tag_t'(tag_pick);
    b_issue.job = b_r.quad.job;
    b_issue.qx = b_r.quad.qx;
    b_issue.qy = b_r.quad.qy;
    b_issue.mask = b_r.quad.mask;
    b_issue.ticket = issue_ticket;
    b_issue.parked = dependent;
    b_issue.independent = independent;
    b_issue.linked = predecessor_live;
    b_issue.predecessor = issue_word.last_tag;
    b_issue.targets_m1 = b_r.targets_m1;
    b_issue.interval = b_r.interval;
    b_issue.late = b_r.quad.late;
    b_issue.prim_slot = prim_slot_t'(b_r.quad.prim_sequence[PRIM_SLOT_BITS-1:0]);
    b_issue.state_id = b_r.quad.state_id;
    b_issue.front = b_r.quad.front;
  end

  bkn_skid #(
      .WIDTH($bits(issue_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(b_to_c),
      .o_ready(c_ready),
      .i_data (b_issue),
      .o_valid(c_valid),
      .i_ready(c_taken),
      .o_data (c_issue)
  );

  // Tile ends leave without the shader array
  assign c_taken = (c_issue.kind != PAIR_TRIANGLE) || i_quad_ready;
  assign o_quad_valid = c_valid && (c_issue.kind == PAIR_TRIANGLE);
  assign o_issue_valid = c_valid && c_taken;
  assign o_issue = c_issue;

  always_comb begin
    o_quad.tag = c_issue.tag;
    o_quad.qx = c_issue.qx;
    o_quad.qy = c_issue.qy;
    o_quad.mask = c_issue.mask;
    o_quad.prim_slot = c_issue.prim_slot;
    o_quad.interval = c_issue.interval;
    o_quad.targets_m1 = c_issue.targets_m1;
    o_quad.late = c_issue.late;
  end

`ifdef BKN_ASSERT
  // Handshake rules
  a_quad_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_quad_valid && !i_quad_ready |=> o_quad_valid && $stable(
      o_quad
  ));
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_zs_quad_ready);
  a_valid_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_quad_valid && !o_issue_valid);

  // Only a tag in flight retires, and a tag in flight is never handed out
  a_retire_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> !tag_free_r[TAG_BITS'(i_retire.tag)]);
  a_tag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> (32'(i_retire.tag) < TAGS));

  // Dispatched quads carry samples and an interval
  a_quad_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_quad_valid |-> o_quad.mask != '0);
  a_quad_interval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_quad_valid |-> (o_quad.interval >= 3'd1) && (o_quad.interval <= 3'd4));

  // A quad with an earlier quad pending leaves only with its credits
  a_parked_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_to_c && b_triangle && dependent |-> i_credit_grant && o_credit_request);

  // An independent quad lies inside the retire window and misses every pending quad's samples
  a_independent_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_to_c && b_triangle && independent |-> (distance <= ticket_t'(ORDER_WINDOW)) && !overlap);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_credit_grant |-> o_credit_request);

  // Only tile ends and quads come through
  a_token_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r |-> (b_r.quad.kind == PAIR_TRIANGLE) || (b_r.quad.kind == PAIR_TILE_END));
`endif

endmodule
