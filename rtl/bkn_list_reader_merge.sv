// List reader merge and record grouping

module bkn_list_reader_merge
  import bkn_pkg::*;
  import bkn_list_reader_pkg::*;
#(
    parameter int unsigned GROUPS = 64,
    parameter int unsigned RECORD_BEATS = 256,
    parameter int unsigned ID_BEATS = 128,
    parameter int unsigned IDLE_LIMIT = 8
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Context at the merge
    input  logic                         i_context_valid,
    input  context_t                     i_context,
    input  tile_job_t                    i_context_job,
    input  logic                         i_context_domain_last,
    input  domain_slot_t                 i_context_domain,
    output logic                         o_context_done,
    // Heads of the tile list and of the large list
    input  logic                         i_tile_valid,
    input  logic                         i_tile_end,
    input  context_t                     i_tile_context,
    input  keyed_entry_t                 i_tile,
    output logic                         o_tile_pop,
    input  logic                         i_large_valid,
    input  logic                         i_large_end,
    input  context_t                     i_large_context,
    input  keyed_entry_t                 i_large,
    output logic                         o_large_pop,
    // Pushes into the output queues, each taken only with room
    output logic                         o_job_push,
    input  logic                         i_job_room,
    output out_job_t                     o_job,
    output logic                         o_item_push,
    input  logic                         i_item_room,
    output pair_item_t                   o_item,
    output logic                         o_group_read_push,
    input  logic                         i_group_read_room,
    output group_read_t                  o_group_read,
    // Group table writes
    output logic                         o_group_write,
    output group_id_t                    o_group_write_id,
    output group_t                       o_group_write_data,
    // Space given back by the output
    input  logic         [GROUP_WIDTH:0] i_group_free,
    input  ring_pos_t                    i_record_free,
    input  ring_pos_t                    i_id_free
);

  localparam int unsigned MAX_MEMBERS = RECORDS_PER_BLOCK;

  if (GROUPS > MAX_GROUPS || (GROUPS & (GROUPS - 1)) != 0 || GROUPS < 2) begin : g_group_check
    $error("bkn_list_reader_merge: GROUPS must be a power of two from 2 to MAX_GROUPS");
  end
  if (RECORD_BEATS > MAX_RING_BEATS || ID_BEATS > MAX_RING_BEATS || RECORD_BEATS < RECORDS_PER_BLOCK ||
      ID_BEATS < 2) begin : g_ring_check
    $error("bkn_list_reader_merge: ring sizes out of range");
  end

  // -------------------------------------------------------------------------
  // Merge by key: distance from the domain's first block, then slot

  logic started_r;
  logic merge_valid_r;
  merge_item_t merge_item_r;
  logic merge_ready;

  logic heads_valid, both_end, take_large, start, step;
  merge_item_t merge_item;

  assign heads_valid = i_tile_valid && i_large_valid;
  assign both_end = i_tile_end && i_large_end;
  assign take_large  = i_tile_end || (!i_large_end &&
      {i_large.distance, i_large.slot} < {i_tile.distance, i_tile.slot});
  assign start = !started_r && i_context_valid && i_job_room && merge_ready;
  assign step = started_r && heads_valid && merge_ready;

  assign o_job_push = start;
  assign o_job.job = i_context_job;
  assign o_job.domain_last = i_context_domain_last;
  assign o_job.domain = i_context_domain;
  assign o_tile_pop = step && (both_end || !take_large);
  assign o_large_pop = step && (both_end || take_large);
  assign o_context_done = step && both_end;

  always_comb begin
    merge_item        = '0;
    merge_item.domain = i_context_domain;
    if (start) begin
      merge_item.kind = ITEM_START;
    end else if (both_end) begin
      merge_item.kind = ITEM_END;
    end else begin
      merge_item.kind = ITEM_ENTRY;
      merge_item.large_list = take_large;
      merge_item.block = take_large ? i_large.block : i_tile.block;
      merge_item.slot = take_large ? i_large.slot : i_tile.slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r     <= 1'b0;
      merge_valid_r <= 1'b0;
    end else begin
      if (start) started_r <= 1'b1;
      else if (step && both_end) started_r <= 1'b0;
      if (merge_ready) merge_valid_r <= start || step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge_ready) merge_item_r <= merge_item;
  end

  // -------------------------------------------------------------------------
  // Group entries of one tile that share a record block

  logic open_r;
  group_id_t group_id_r;
  logic [GROUP_WIDTH:0] group_next_r;
  block_t block_r;
  domain_slot_t domain_r;
  slot_mask_t mask_r;
  record_slot_t last_slot_r;
  logic [3:0] members_r;
  logic [$clog2(IDLE_LIMIT+1)-1:0] idle_r;
  ring_pos_t record_alloc_r, id_alloc_r;

  logic item_entry, idle_close, joins, close_wanted, close_room;
  logic close, item_take, new_group, group_room;
  logic [3:0] records;
  logic [1:0] ids;

  assign item_entry = merge_valid_r && merge_item_r.kind == ITEM_ENTRY;
  // A group that has taken no entry for a while is closed, because the output may already be
  // waiting for its reads while the merge waits for list words
  assign idle_close = 32'(idle_r) >= IDLE_LIMIT;
  assign joins = open_r && !idle_close && item_entry && merge_item_r.block == block_r &&
      merge_item_r.domain == domain_r && 32'(members_r) < MAX_MEMBERS;
  assign close_wanted = open_r && ((merge_valid_r && !joins) || idle_close);

  // Beats of the group: one per record, and the ID beat of the low slots, of the high slots or both
  assign records = 4'($countones(mask_r));
  assign ids = 2'(mask_r[LOW_SLOTS-1:0] != '0) + 2'(mask_r[RECORDS_PER_BLOCK-1:LOW_SLOTS] != '0);

  assign close_room = i_group_read_room &&
      32'(ring_pos_t'(record_alloc_r - i_record_free)) + 32'(records) <= RECORD_BEATS &&
      32'(ring_pos_t'(id_alloc_r - i_id_free)) + 32'(ids) <= ID_BEATS;
  assign close = close_wanted && close_room;
  assign new_group = item_entry && !joins;
  assign group_room = 32'((GROUP_WIDTH + 1)'(group_next_r - i_group_free)) < GROUPS;
  assign item_take  = merge_valid_r && i_item_room && (joins || !open_r || close) && (!new_group || group_room);
  assign merge_ready = !merge_valid_r || item_take;

  always_comb begin
    o_item_push       = item_take;
    o_item            = '0;
    o_item.kind       = merge_item_r.kind;
    o_item.large_list = merge_item_r.large_list;
    o_item.group      = joins ? group_id_r : group_id_t'(group_next_r);
    o_item.slot       = merge_item_r.slot;
  end

  // Close: table entry and reads of the group
  always_comb begin
    o_group_write                  = close;
    o_group_write_id               = group_id_r;
    o_group_write_data             = '0;
    o_group_write_data.record_base = record_alloc_r;
    o_group_write_data.id_base     = id_alloc_r;
    o_group_write_data.mask        = mask_r;
    o_group_write_data.members     = members_r;
    o_group_write_data.records     = records;
    o_group_write_data.ids         = ids;
    o_group_read_push              = close;
    o_group_read                   = '0;
    o_group_read.domain            = domain_r;
    o_group_read.block             = block_r;
    o_group_read.mask              = mask_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r         <= 1'b0;
      group_next_r   <= '0;
      record_alloc_r <= '0;
      id_alloc_r     <= '0;
      idle_r         <= '0;
    end else begin
      if (close) begin
        open_r         <= 1'b0;
        record_alloc_r <= record_alloc_r + ring_pos_t'(records);
        id_alloc_r     <= id_alloc_r + ring_pos_t'(ids);
      end
      if (item_take && new_group) begin
        open_r       <= 1'b1;
        group_next_r <= group_next_r + 1'b1;
      end
      if (item_take && item_entry) idle_r <= '0;
      else if (open_r && 32'(idle_r) < IDLE_LIMIT) idle_r <= idle_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (item_take && item_entry) begin
      last_slot_r <= merge_item_r.slot;
      if (new_group) begin
        group_id_r <= group_id_t'(group_next_r);
        block_r    <= merge_item_r.block;
        domain_r   <= merge_item_r.domain;
        members_r  <= 4'd1;
        mask_r     <= slot_mask_t'(1) << merge_item_r.slot;
      end else begin
        members_r <= members_r + 4'd1;
        mask_r    <= mask_r | (slot_mask_t'(1) << merge_item_r.slot);
      end
    end
  end

`ifdef BKN_ASSERT
  // Heads belong to the context at the merge
  a_tile_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r && i_tile_valid |-> i_tile_context == i_context);
  a_large_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r && i_large_valid |-> i_large_context == i_context);

  // The two lists never hold one record
  a_keys_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && !i_tile_end && !i_large_end |-> {i_large.distance, i_large.slot} != {i_tile.distance, i_tile.slot});

  // Slots rise within a group, and a tile's groups close before its end and next start
  a_slot_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) item_take && joins |-> merge_item_r.slot > last_slot_r);
  a_group_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_take && merge_item_r.kind != ITEM_ENTRY |-> !open_r || close);
  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_take && item_entry |-> 32'(merge_item_r.slot) < RECORDS_PER_BLOCK);
`endif

endmodule
