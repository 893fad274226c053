// List reader types

package bkn_list_reader_pkg;

  import bkn_pkg::*;

  // Pool units below a 32-bit pool size, chunks of 128 bytes and list counts
  localparam int unsigned UNIT_WIDTH = 23;
  localparam int unsigned CHUNK_WIDTH = UNIT_WIDTH + 2;
  localparam int unsigned COUNT_WIDTH = 28;
  localparam int unsigned BEAT_SHIFT = 5;
  localparam int unsigned BEAT_ADDR_WIDTH = AXI_ADDR_WIDTH - BEAT_SHIFT;

  // Chunk and record block layout, in 32-byte beats
  localparam int unsigned CHUNK_BEATS = CHUNK_BYTES / 32;
  localparam int unsigned WORD_ENTRIES = 8;
  localparam int unsigned LOW_SLOTS = 8;
  localparam int unsigned LOW_ID_BEAT = 14;
  localparam int unsigned HIGH_ID_BEAT = 15;

  // Index widths at the largest sizes the parameters allow
  localparam int unsigned MAX_CONTEXTS = 16;
  localparam int unsigned CONTEXT_WIDTH = 4;
  localparam int unsigned MAX_DOMAINS = 4;
  localparam int unsigned DOMAIN_SLOT_WIDTH = 2;
  localparam int unsigned MAX_GROUPS = 64;
  localparam int unsigned GROUP_WIDTH = 6;
  localparam int unsigned MAX_SEGMENTS = 64;
  localparam int unsigned SEGMENT_WIDTH = 6;
  localparam int unsigned MAX_RING_BEATS = 512;
  localparam int unsigned RING_POS_WIDTH = 10;
  localparam int unsigned HEADER_GEN_WIDTH = 5;

  typedef logic [UNIT_WIDTH-1:0] unit_t;
  typedef logic [CHUNK_WIDTH-1:0] chunk_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [BLOCK_INDEX_WIDTH-1:0] block_t;
  typedef logic [BEAT_ADDR_WIDTH-1:0] beat_addr_t;
  typedef logic [3:0] record_slot_t;
  typedef logic [3:0] block_beat_t;
  typedef logic [CONTEXT_WIDTH-1:0] context_t;
  typedef logic [DOMAIN_SLOT_WIDTH-1:0] domain_slot_t;
  typedef logic [GROUP_WIDTH-1:0] group_id_t;
  typedef logic [SEGMENT_WIDTH-1:0] segment_t;
  typedef logic [RING_POS_WIDTH-1:0] ring_pos_t;
  typedef logic [HEADER_GEN_WIDTH-1:0] header_gen_t;

  // Domain as the reader keeps it
  typedef struct packed {
    copy_t       copy;
    addr_t       area;
    tile_index_t first;
    beat_addr_t  last_beat;
    addr_t       pool_base;
    unit_t       pool_units;
    unit_t       pool_start;
    logic [31:0] pool_end;
    logic        raster;
  } domain_info_t;

  // List entry with its distance in units from the domain's first block
  typedef struct packed {
    block_t       distance;
    block_t       block;
    record_slot_t slot;
  } keyed_entry_t;

  // Reads in flight, in request order
  typedef enum logic [2:0] {
    READ_HEADER       = 3'd0,
    READ_LARGE_HEADER = 3'd1,
    READ_CHUNK        = 3'd2,
    READ_RECORD       = 3'd3,
    READ_SCAN         = 3'd4
  } read_kind_e;

  typedef struct packed {
    read_kind_e   kind;
    context_t     tile_context;
    logic         large_list;
    segment_t     segment;
    header_gen_t  gen;
    domain_slot_t domain;
    block_beat_t  first;
    logic [2:0]   beats_m1;
    logic         low_ids;
  } read_t;

  // Merged list items, and the same items once grouped by record block
  typedef enum logic [1:0] {
    ITEM_START = 2'd0,
    ITEM_ENTRY = 2'd1,
    ITEM_END   = 2'd2
  } item_kind_e;

  // Job of a tile on its way to the pair output
  typedef struct packed {
    tile_job_t    job;
    logic         domain_last;
    domain_slot_t domain;
  } out_job_t;

  typedef struct packed {
    item_kind_e   kind;
    out_job_t     job;
    logic         large_list;
    block_t       block;
    record_slot_t slot;
  } merge_item_t;

  typedef struct packed {
    item_kind_e   kind;
    out_job_t     job;
    logic         large_list;
    group_id_t    group;
    record_slot_t slot;
  } pair_item_t;

  typedef logic [RECORDS_PER_BLOCK-1:0] slot_mask_t;

  // Entries that share a record block, of one tile or of several: the records read, in slot
  // order, and their IDs
  typedef struct packed {
    ring_pos_t  record_base;
    ring_pos_t  id_base;
    slot_mask_t mask;
    logic [3:0] members;
    logic [3:0] records;
    logic [1:0] ids;
  } group_t;

  // Reads of a group: one burst per run of slots, and the ID beats
  typedef struct packed {
    domain_slot_t domain;
    block_t       block;
    slot_mask_t   mask;
  } group_read_t;

endpackage
