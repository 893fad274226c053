// List reader tile rotation, merge and record grouping

module bkn_list_reader_merge
  import bkn_pkg::*;
  import bkn_list_reader_pkg::*;
#(
    parameter int unsigned CONTEXTS = 16,
    parameter int unsigned DOMAINS = 4,
    parameter int unsigned OPEN_TILES = 16,
    parameter int unsigned GROUPS = 64,
    parameter int unsigned OPEN_GROUPS = 16,
    parameter int unsigned RECORD_BEATS = 256,
    parameter int unsigned ID_BEATS = 128,
    parameter int unsigned IDLE_LIMIT = 40,
    parameter int unsigned KEY_WINDOW = 8
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Next tile in job order, its slot ready and both its lists started
    input  logic                                 i_admit_valid,
    input  context_t                             i_admit_context,
    input  out_job_t                             i_admit_job,
    output logic                                 o_admit,
    // Oldest domain in the reader, the base of the submission order across domains
    input  domain_slot_t                         i_oldest_domain,
    // Head entries of the tile lists and of the large lists, per context
    input  logic         [CONTEXTS-1:0]          i_tile_valid,
    input  logic         [CONTEXTS-1:0]          i_tile_end,
    input  keyed_entry_t [CONTEXTS-1:0]          i_tile,
    input  logic         [CONTEXTS-1:0]          i_large_valid,
    input  logic         [CONTEXTS-1:0]          i_large_end,
    input  keyed_entry_t [CONTEXTS-1:0]          i_large,
    output logic                                 o_tile_pop,
    output logic                                 o_large_pop,
    output context_t                             o_pop_context,
    // Tile whose merge has ended
    output logic                                 o_context_done,
    output context_t                             o_done_context,
    // Pushes into the output queue, taken only with room
    output logic                                 o_item_push,
    input  logic                                 i_item_room,
    output pair_item_t                           o_item,
    output logic                                 o_group_read_push,
    input  logic                                 i_group_read_room,
    output group_read_t                          o_group_read,
    // Group table writes
    output logic                                 o_group_write,
    output group_id_t                            o_group_write_id,
    output group_t                               o_group_write_data,
    // Space given back by the output
    input  logic         [GROUP_WIDTH:0]         i_group_free,
    input  ring_pos_t                            i_record_free,
    input  ring_pos_t                            i_id_free
);

  localparam int unsigned CONTEXT_INDEX_WIDTH = $clog2(CONTEXTS);
  localparam int unsigned OPEN_WIDTH = $clog2(OPEN_TILES + 1);
  localparam int unsigned SLOT_INDEX_WIDTH = $clog2(OPEN_GROUPS);
  localparam int unsigned IDLE_WIDTH = $clog2(IDLE_LIMIT + 1);
  localparam int unsigned MAX_MEMBERS = 15;

  if (GROUPS > MAX_GROUPS || (GROUPS & (GROUPS - 1)) != 0 || GROUPS < 2) begin : g_group_check
    $error("bkn_list_reader_merge: GROUPS must be a power of two from 2 to MAX_GROUPS");
  end
  if (OPEN_GROUPS < 2 || (OPEN_GROUPS & (OPEN_GROUPS - 1)) != 0 || OPEN_GROUPS > GROUPS) begin : g_open_check
    $error("bkn_list_reader_merge: OPEN_GROUPS must be a power of two from 2 to GROUPS");
  end
  if (OPEN_TILES < 1 || OPEN_TILES > CONTEXTS) begin : g_tiles_check
    $error("bkn_list_reader_merge: OPEN_TILES must be from 1 to CONTEXTS");
  end
  if (RECORD_BEATS > MAX_RING_BEATS || ID_BEATS > MAX_RING_BEATS || RECORD_BEATS < RECORDS_PER_BLOCK ||
      ID_BEATS < 2) begin : g_ring_check
    $error("bkn_list_reader_merge: ring sizes out of range");
  end

  localparam int unsigned KEY_WIDTH = DOMAIN_SLOT_WIDTH + BLOCK_INDEX_WIDTH;
  localparam int unsigned KEY_GROUPS = (CONTEXTS + 3) / 4;

  typedef logic [CONTEXT_INDEX_WIDTH-1:0] index_t;
  typedef logic [SLOT_INDEX_WIDTH-1:0] open_slot_t;
  typedef logic [KEY_WIDTH-1:0] key_t;

  // -------------------------------------------------------------------------
  // Rotation: open tiles take turns, one entry or end per turn

  logic [CONTEXTS-1:0] open_r, turn_ready, keyed, in_window;
  key_t [CONTEXTS-1:0] key;
  logic [OPEN_WIDTH-1:0] open_count_r;
  out_job_t [CONTEXTS-1:0] job_r;
  logic merge_valid_r;
  merge_item_t merge_item_r;
  logic merge_ready;

  logic admit, step, both_end, take_large;
  index_t pick;
  keyed_entry_t tile_head, large_head;
  merge_item_t merge_item;

  // Key of each open tile's next entry: the age of its domain, then the block distance
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      block_t distance;
      domain_slot_t age;
      distance = i_tile_end[c] ? i_large[c].distance :
          ((i_large_end[c] || i_tile[c].distance < i_large[c].distance) ? i_tile[c].distance : i_large[c].distance);
      age      = (job_r[c].domain - i_oldest_domain) & domain_slot_t'(DOMAINS - 1);
      key[c]   = {age, distance};
      keyed[c] = open_r[c] && i_tile_valid[c] && i_large_valid[c] && !(i_tile_end[c] && i_large_end[c]);
    end
  end

  // Find the smallest key over two registered stages. A tile of the same domain more than
  // KEY_WINDOW blocks ahead of it waits, so that open tiles move through the submission
  // order together and the entries of one triangle in neighbouring tiles share a group. The
  // minimum may be two clocks old, and a tile below it is in the window.
  key_t [KEY_GROUPS-1:0] group_min_r;
  logic [KEY_GROUPS-1:0] group_min_valid_r;
  key_t min_key_r;
  logic min_valid_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < KEY_GROUPS; g++) begin
      key_t best;
      logic found;
      best  = '1;
      found = 1'b0;
      for (int k = 0; k < 4; k++) begin
        if (4 * g + k < CONTEXTS && keyed[4*g+k] && key[4*g+k] <= best) begin
          best  = key[4*g+k];
          found = 1'b1;
        end
      end
      group_min_r[g]       <= best;
      group_min_valid_r[g] <= found;
    end
  end

  always_ff @(posedge i_clk) begin
    key_t best;
    best = '1;
    for (int g = 0; g < KEY_GROUPS; g++) begin
      if (group_min_valid_r[g] && group_min_r[g] <= best) best = group_min_r[g];
    end
    min_key_r <= best;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) min_valid_r <= 1'b0;
    else min_valid_r <= group_min_valid_r != '0;
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      in_window[c] = !keyed[c] || !min_valid_r || key[c][KEY_WIDTH-1-:DOMAIN_SLOT_WIDTH] !=
          min_key_r[KEY_WIDTH-1-:DOMAIN_SLOT_WIDTH] ||
          (KEY_WIDTH + 1)'(key[c]) <= (KEY_WIDTH + 1)'(min_key_r) + (KEY_WIDTH + 1)'(KEY_WINDOW);
    end
  end

  assign turn_ready = open_r & i_tile_valid & i_large_valid & in_window;
  assign admit = i_admit_valid && 32'(open_count_r) < OPEN_TILES && merge_ready;
  assign step = !admit && turn_ready != '0 && merge_ready;

  bkn_arb_rr #(
      .N(CONTEXTS)
  ) u_turn (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (turn_ready),
      .i_accept     (step),
      // verilator lint_off PINCONNECTEMPTY
      // The index alone selects the tile
      .o_grant      (),
      // verilator lint_on PINCONNECTEMPTY
      .o_grant_index(pick)
  );

  // Merge by key: distance from the domain's first block, then slot
  assign tile_head  = i_tile[pick];
  assign large_head = i_large[pick];
  assign both_end   = i_tile_end[pick] && i_large_end[pick];
  assign take_large = i_tile_end[pick] || (!i_large_end[pick] &&
      {large_head.distance, large_head.slot} < {tile_head.distance, tile_head.slot});

  assign o_admit         = admit;
  assign o_tile_pop     = step && (both_end || !take_large);
  assign o_large_pop    = step && (both_end || take_large);
  assign o_pop_context  = context_t'(pick);
  assign o_context_done = step && both_end;
  assign o_done_context = context_t'(pick);

  always_comb begin
    merge_item = '0;
    if (admit) begin
      merge_item.kind = ITEM_START;
      merge_item.job  = i_admit_job;
    end else if (both_end) begin
      merge_item.kind = ITEM_END;
      merge_item.job  = job_r[pick];
    end else begin
      merge_item.kind       = ITEM_ENTRY;
      merge_item.job        = job_r[pick];
      merge_item.large_list = take_large;
      merge_item.block      = take_large ? large_head.block : tile_head.block;
      merge_item.slot       = take_large ? large_head.slot : tile_head.slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= '0;
      open_count_r  <= '0;
      merge_valid_r <= 1'b0;
    end else begin
      if (admit) open_r[index_t'(i_admit_context)] <= 1'b1;
      if (o_context_done) open_r[pick] <= 1'b0;
      open_count_r <= open_count_r + OPEN_WIDTH'(admit) - OPEN_WIDTH'(o_context_done);
      if (merge_ready) merge_valid_r <= admit || step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (admit) job_r[index_t'(i_admit_context)] <= i_admit_job;
    if (merge_ready) merge_item_r <= merge_item;
  end

  // -------------------------------------------------------------------------
  // Group entries that share a record block, in up to OPEN_GROUPS open groups

  // Open group, oldest first
  typedef struct packed {
    group_id_t    id;
    block_t       block;
    domain_slot_t domain;
    slot_mask_t   mask;
    logic [3:0]   members;
  } open_group_t;

  open_group_t [OPEN_GROUPS-1:0] group_r;
  logic [OPEN_GROUPS-1:0][IDLE_WIDTH-1:0] idle_r;
  open_slot_t oldest_r;
  logic [SLOT_INDEX_WIDTH:0] count_r;
  logic [GROUP_WIDTH:0] group_next_r;
  ring_pos_t record_alloc_r, id_alloc_r, record_reserve_r, id_reserve_r;

  logic [OPEN_GROUPS-1:0] live, match;
  open_group_t head;
  open_slot_t join_slot, new_slot;
  logic item_entry, head_ready, joins, new_group, close_wanted, close_room, close, place, group_room;
  logic item_take, ring_room;
  logic [3:0] records;
  logic [1:0] ids;
  logic record_step, id_step;

  assign item_entry = merge_valid_r && merge_item_r.kind == ITEM_ENTRY;
  assign head       = group_r[oldest_r];
  assign new_slot   = oldest_r + open_slot_t'(count_r);

  // The oldest group closes once it has taken no entry for IDLE_LIMIT clocks, or is full,
  // because the output may already wait for its reads. It also closes to make room.
  assign head_ready = count_r != '0 &&
      (32'(idle_r[oldest_r]) >= IDLE_LIMIT || 32'(head.members) == MAX_MEMBERS);

  always_comb begin
    for (int k = 0; k < OPEN_GROUPS; k++) begin
      live[k]  = 32'(open_slot_t'(open_slot_t'(k) - oldest_r)) < 32'(count_r);
      match[k] = live[k] && item_entry && group_r[k].block == merge_item_r.block &&
          group_r[k].domain == merge_item_r.job.domain && 32'(group_r[k].members) < MAX_MEMBERS &&
          !(head_ready && open_slot_t'(k) == oldest_r);
    end
    join_slot = '0;
    for (int k = OPEN_GROUPS - 1; k >= 0; k--) begin
      if (match[k]) join_slot = open_slot_t'(k);
    end
  end

  assign joins = match != '0;
  assign new_group = item_entry && !joins;
  assign close_wanted = head_ready || (32'(count_r) == OPEN_GROUPS && new_group);

  // Beats of the group: one per record, and the ID beat of the low slots, of the high slots or both
  assign records = 4'($countones(head.mask));
  assign ids = 2'(head.mask[LOW_SLOTS-1:0] != '0) + 2'(head.mask[RECORDS_PER_BLOCK-1:LOW_SLOTS] != '0);

  // Ring space is reserved as entries join, a record beat for each new slot and an ID beat for
  // each new half of the block. Groups of several tiles interleave in the output queue, so a
  // group that waited at its close for space held by older groups could wait for ever.
  always_comb begin
    slot_mask_t mask;
    logic high;
    mask        = group_r[join_slot].mask;
    high        = 32'(merge_item_r.slot) >= LOW_SLOTS;
    record_step = !joins || !mask[merge_item_r.slot];
    id_step     = !joins || (high ? mask[RECORDS_PER_BLOCK-1:LOW_SLOTS] == '0 : mask[LOW_SLOTS-1:0] == '0);
  end

  assign ring_room = 32'(ring_pos_t'(record_reserve_r - i_record_free)) + 32'(record_step) <= RECORD_BEATS &&
      32'(ring_pos_t'(id_reserve_r - i_id_free)) + 32'(id_step) <= ID_BEATS;
  assign close_room = i_group_read_room;
  assign close = close_wanted && close_room;
  assign place = 32'(count_r) < OPEN_GROUPS || close;
  assign group_room = 32'((GROUP_WIDTH + 1)'(group_next_r - i_group_free)) < GROUPS;
  assign item_take = merge_valid_r && i_item_room &&
      (!item_entry || (ring_room && (joins || (place && group_room))));
  assign merge_ready = !merge_valid_r || item_take;

  always_comb begin
    o_item_push       = item_take;
    o_item            = '0;
    o_item.kind       = merge_item_r.kind;
    o_item.job        = merge_item_r.job;
    o_item.large_list = merge_item_r.large_list;
    o_item.group      = joins ? group_r[join_slot].id : group_id_t'(group_next_r);
    o_item.slot       = merge_item_r.slot;
  end

  // Close: table entry and reads of the group
  always_comb begin
    o_group_write                  = close;
    o_group_write_id               = head.id;
    o_group_write_data             = '0;
    o_group_write_data.record_base = record_alloc_r;
    o_group_write_data.id_base     = id_alloc_r;
    o_group_write_data.mask        = head.mask;
    o_group_write_data.members     = head.members;
    o_group_write_data.records     = records;
    o_group_write_data.ids         = ids;
    o_group_read_push              = close;
    o_group_read                   = '0;
    o_group_read.domain            = head.domain;
    o_group_read.block             = head.block;
    o_group_read.mask              = head.mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_r       <= '0;
      count_r        <= '0;
      group_next_r   <= '0;
      record_alloc_r <= '0;
      id_alloc_r     <= '0;
      record_reserve_r <= '0;
      id_reserve_r     <= '0;
    end else begin
      if (item_take && item_entry) begin
        record_reserve_r <= record_reserve_r + ring_pos_t'(record_step);
        id_reserve_r     <= id_reserve_r + ring_pos_t'(id_step);
      end
      if (close) begin
        oldest_r       <= oldest_r + 1'b1;
        record_alloc_r <= record_alloc_r + ring_pos_t'(records);
        id_alloc_r     <= id_alloc_r + ring_pos_t'(ids);
      end
      if (item_take && new_group) group_next_r <= group_next_r + 1'b1;
      count_r <= count_r + (SLOT_INDEX_WIDTH + 1)'(item_take && new_group) - (SLOT_INDEX_WIDTH + 1)'(close);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < OPEN_GROUPS; k++) begin
      if (32'(idle_r[k]) < IDLE_LIMIT) idle_r[k] <= idle_r[k] + 1'b1;
    end
    if (item_take && joins) begin
      idle_r[join_slot]          <= '0;
      group_r[join_slot].members <= group_r[join_slot].members + 4'd1;
      group_r[join_slot].mask    <= group_r[join_slot].mask | (slot_mask_t'(1) << merge_item_r.slot);
    end
    if (item_take && new_group) begin
      idle_r[new_slot]          <= '0;
      group_r[new_slot].id      <= group_id_t'(group_next_r);
      group_r[new_slot].block   <= merge_item_r.block;
      group_r[new_slot].domain  <= merge_item_r.job.domain;
      group_r[new_slot].members <= 4'd1;
      group_r[new_slot].mask    <= slot_mask_t'(1) << merge_item_r.slot;
    end
  end

`ifdef BKN_ASSERT
  // Only open tiles with both heads take turns, and a joining tile is not open yet
  a_join_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit |-> !open_r[index_t'(i_admit_context)]);
  a_open_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(open_count_r) == 32'($countones(
      open_r
  )) && 32'(open_count_r) <= OPEN_TILES);

  // The two lists never hold one record
  a_keys_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && !i_tile_end[pick] && !i_large_end[pick] |->
      {large_head.distance, large_head.slot} != {tile_head.distance, tile_head.slot});

  // Slots lie in the block, and a new group never lands on a live one
  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_take && item_entry |-> 32'(merge_item_r.slot) < RECORDS_PER_BLOCK);
  a_new_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_take && new_group && !close |-> !live[new_slot]);
  a_reserve_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(ring_pos_t'(record_alloc_r - i_record_free)) <= 32'(ring_pos_t'(record_reserve_r - i_record_free)) &&
      32'(ring_pos_t'(record_reserve_r - i_record_free)) <= RECORD_BEATS &&
      32'(ring_pos_t'(id_reserve_r - i_id_free)) <= ID_BEATS);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= OPEN_GROUPS);
`endif

endmodule
