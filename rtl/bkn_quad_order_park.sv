// Quad order parking storage and wake

module bkn_quad_order_park
  import bkn_pkg::*;
  import bkn_quad_order_pkg::*;
#(
    parameter int unsigned TAGS = TAGS_PER_LANE,
    parameter int unsigned PARK_DEPTH = PARK_CREDITS,
    parameter int unsigned KEY_WIDTH = 8,
    localparam int unsigned TAG_BITS = $clog2(TAGS),
    localparam int unsigned ENTRY_BITS = $clog2(PARK_DEPTH),
    localparam int unsigned COUNT_WIDTH = $clog2(PARK_DEPTH + 1),
    localparam int unsigned FRAME_WIDTH = $clog2(RETURN_FRAME_CLOCKS)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [FRAME_WIDTH-1:0] i_frame,
    input  logic                          i_arrival_valid,
    input  interval_t                     i_arrival_interval,
    input  logic        [   TAG_BITS-1:0] i_query_tag,
    output logic                          o_query_parked,
    input  logic                          i_park_valid,
    input  logic                          i_park_ready,
    input  order_beat_t                   i_park_beat,
    input  logic        [  KEY_WIDTH-1:0] i_park_key,
    output logic        [  KEY_WIDTH-1:0] o_head_key,
    output quad_mask_t                    o_head_mask,
    input  logic                          i_head_blocked,
    output logic                          o_space,
    input  logic                          i_wake_valid,
    input  logic        [   TAG_BITS-1:0] i_wake_tag,
    output logic                          o_pick,
    output logic                          o_pick_valid,
    output order_beat_t                   o_pick_beat,
    output logic        [COUNT_WIDTH-1:0] o_parked
);

  localparam int unsigned LAST_BEAT_END = RETURN_FRAME_CLOCKS - RETURN_RESERVED_CLOCKS;
  localparam int unsigned QUAD_COUNT_WIDTH = 3;

  typedef logic [ENTRY_BITS-1:0] entry_index_t;
  typedef logic [TAG_BITS-1:0] tag_index_t;
  typedef logic [QUAD_COUNT_WIDTH-1:0] quad_count_t;

  // Per entry: list link, owner and interval
  entry_index_t                    next_r         [PARK_DEPTH];
  tag_index_t                      entry_tag_r    [PARK_DEPTH];
  interval_t                       entry_interval_r[PARK_DEPTH];
  logic         [   KEY_WIDTH-1:0] entry_key_r    [PARK_DEPTH];
  quad_mask_t                      entry_mask_r   [PARK_DEPTH];
  logic         [  PARK_DEPTH-1:0] entry_free_r;

  // Per quad: its own list of beats waiting for the retire ticket
  entry_index_t                    quad_head_r    [TAGS];
  entry_index_t                    quad_tail_r    [TAGS];
  quad_count_t                     quad_count_r   [TAGS];

  // Ready list of the lane, oldest first
  entry_index_t                    ready_head_r;
  entry_index_t                    ready_tail_r;
  logic         [ COUNT_WIDTH-1:0] ready_count_r;
  logic         [ COUNT_WIDTH-1:0] parked_r;

  // Pick the lowest free entry
  entry_index_t free_pick;

  always_comb begin
    free_pick = '0;
    for (int index = PARK_DEPTH - 1; index >= 0; index--) begin
      if (entry_free_r[index]) free_pick = ENTRY_BITS'(index);
    end
  end

  assign o_space = (entry_free_r != '0);
  assign o_query_parked = (quad_count_r[i_query_tag] != '0);
  assign o_parked = parked_r;

  // Clocks of the lane still taken by the beat before, counted for the clock after the arrival
  logic       [FRAME_WIDTH-1:0] slot_frame;
  logic       [            2:0] busy_r;
  interval_t                    head_interval;
  logic                         head_fits;
  logic                         pick;

  assign slot_frame = i_frame - 1'b1;
  assign head_interval = entry_interval_r[ready_head_r];

  // A beat longer than one clock starts only where it ends inside the reserved clocks
  assign head_fits = (head_interval == interval_t'(1)) ||
      ((32'(slot_frame) >= LAST_BEAT_END) &&
       (32'(slot_frame) + 32'(head_interval) <= RETURN_FRAME_CLOCKS));
  assign o_head_key = entry_key_r[ready_head_r];
  assign o_head_mask = entry_mask_r[ready_head_r];
  assign pick = (ready_count_r != '0) && !i_arrival_valid && (busy_r == '0) && head_fits && !i_head_blocked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else if (i_arrival_valid) begin
      busy_r <= 3'(i_arrival_interval) - 3'd1;
    end else if (pick) begin
      busy_r <= 3'(head_interval) - 3'd1;
    end else if (busy_r != '0) begin
      busy_r <= busy_r - 3'd1;
    end
  end

  // Wake the quad that the retire ticket has reached
  logic       wake;
  tag_index_t wake_tag;

  assign wake_tag = i_wake_tag;
  assign wake = i_wake_valid && (quad_count_r[wake_tag] != '0);

  // List updates of one clock, in the order pick, wake, park
  entry_index_t                   ready_head_nxt;
  entry_index_t                   ready_tail_nxt;
  logic         [COUNT_WIDTH-1:0] ready_count_nxt;
  logic                           link_write_a;
  entry_index_t                   link_addr_a;
  entry_index_t                   link_data_a;
  logic                           link_write_b;
  entry_index_t                   link_addr_b;
  entry_index_t                   park_entry;
  tag_index_t                     park_tag;
  tag_index_t                     pick_tag;

  assign park_entry = free_pick;
  assign park_tag = tag_index_t'(i_park_beat.tag);
  assign pick_tag = entry_tag_r[ready_head_r];

  always_comb begin
    ready_head_nxt = ready_head_r;
    ready_tail_nxt = ready_tail_r;
    ready_count_nxt = ready_count_r;
    link_write_a = 1'b0;
    link_addr_a = '0;
    link_data_a = '0;
    link_write_b = 1'b0;
    link_addr_b = '0;

    if (pick) begin
      ready_head_nxt  = next_r[ready_head_r];
      ready_count_nxt = ready_count_nxt - 1'b1;
    end

    if (wake) begin
      if (ready_count_nxt == '0) begin
        ready_head_nxt = quad_head_r[wake_tag];
      end else begin
        link_write_a = 1'b1;
        link_addr_a  = ready_tail_nxt;
        link_data_a  = quad_head_r[wake_tag];
      end
      ready_tail_nxt  = quad_tail_r[wake_tag];
      ready_count_nxt = ready_count_nxt + COUNT_WIDTH'(quad_count_r[wake_tag]);
    end

    if (i_park_valid && i_park_ready) begin
      if (ready_count_nxt == '0) begin
        ready_head_nxt = park_entry;
      end else begin
        link_write_b = 1'b1;
        link_addr_b  = ready_tail_nxt;
      end
      ready_tail_nxt  = park_entry;
      ready_count_nxt = ready_count_nxt + 1'b1;
    end else if (i_park_valid && (quad_count_r[park_tag] != '0)) begin
      link_write_b = 1'b1;
      link_addr_b  = quad_tail_r[park_tag];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_head_r  <= '0;
      ready_tail_r  <= '0;
      ready_count_r <= '0;
      parked_r      <= '0;
      entry_free_r  <= '1;
    end else begin
      ready_head_r  <= ready_head_nxt;
      ready_tail_r  <= ready_tail_nxt;
      ready_count_r <= ready_count_nxt;
      parked_r      <= parked_r + COUNT_WIDTH'(i_park_valid) - COUNT_WIDTH'(pick);
      if (pick) entry_free_r[ready_head_r] <= 1'b1;
      if (i_park_valid) entry_free_r[park_entry] <= 1'b0;
    end
  end

  // Entry fields
  always_ff @(posedge i_clk) begin
    if (link_write_a) next_r[link_addr_a] <= link_data_a;
    if (link_write_b) next_r[link_addr_b] <= park_entry;
    if (i_park_valid) begin
      entry_tag_r[park_entry] <= park_tag;
      entry_interval_r[park_entry] <= i_park_beat.interval;
      entry_key_r[park_entry] <= i_park_key;
      entry_mask_r[park_entry] <= i_park_beat.mask;
    end
  end

  // Quad lists and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int tag = 0; tag < TAGS; tag++) quad_count_r[tag] <= '0;
    end else begin
      if (pick) quad_count_r[pick_tag] <= quad_count_r[pick_tag] - 1'b1;
      if (i_park_valid) begin
        quad_count_r[park_tag] <= quad_count_r[park_tag] + 1'b1
            - quad_count_t'(pick && (pick_tag == park_tag));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_park_valid && !i_park_ready) begin
      if (quad_count_r[park_tag] == '0) quad_head_r[park_tag] <= park_entry;
      quad_tail_r[park_tag] <= park_entry;
    end
  end

  // Parked beats
  logic pick_r;

  bkn_ram_1r1w #(
      .WIDTH($bits(order_beat_t)),
      .DEPTH(PARK_DEPTH)
  ) u_beats (
      .i_clk    (i_clk),
      .i_rd_en  (pick),
      .i_rd_addr(ready_head_r),
      .o_rd_data(o_pick_beat),
      .i_wr_en  (i_park_valid),
      .i_wr_addr(park_entry),
      .i_wr_data(i_park_beat)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r <= 1'b0;
    end else begin
      pick_r <= pick;
    end
  end

  assign o_pick = pick;
  assign o_pick_valid = pick_r;

`ifdef BKN_ASSERT
  // Parking never overflows, and the ready list stays inside it
  a_park_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park_valid |-> o_space);
  a_ready_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_count_r <= parked_r);
  a_parked_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(parked_r) + 32'($countones(entry_free_r)) == PARK_DEPTH);

  // A picked entry is in use, and a beat parks behind its quad only while the quad waits
  a_pick_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> !entry_free_r[ready_head_r]);
  a_pick_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> quad_count_r[pick_tag] != '0);

  // A parked pick never meets a beat of the intake
  a_pick_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> !i_arrival_valid);

`endif

endmodule
