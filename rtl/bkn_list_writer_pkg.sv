// List writer types

package bkn_list_writer_pkg;

  import bkn_pkg::*;

  // Pool units of 512 bytes and 128-byte chunks below pool_bytes of 32 bits
  localparam int unsigned UNIT_WIDTH = 23;
  localparam int unsigned CHUNK_WIDTH = UNIT_WIDTH + 2;
  localparam int unsigned COUNT_WIDTH = 28;
  localparam int unsigned FILL_WIDTH = 5;
  localparam int unsigned GEN_WIDTH = 2;
  localparam int unsigned LW_TAG_WIDTH = 6;
  localparam int unsigned MAX_WRITE_TAGS = 1 << LW_TAG_WIDTH;
  localparam int unsigned LINE_WIDTH = 7;
  localparam int unsigned MAX_LINES = 1 << LINE_WIDTH;
  localparam int unsigned WAY_WIDTH = 6;
  localparam int unsigned MAX_WAYS = 1 << WAY_WIDTH;

  // Update lanes, domains in flight and table banks
  localparam int unsigned HIT_LANES = 2;
  localparam int unsigned DOMAIN_SLOT_WIDTH = 2;
  localparam int unsigned TAIL_BANKS = 4;

  // Pool units that the slices inside the update pipeline may still take
  localparam int unsigned RESERVE_WIDTH = 4;

  // Chunk image: 31 entries and the next pointer, eight words per beat
  localparam int unsigned BEAT_ENTRIES = 8;
  localparam int unsigned CHUNK_BEATS = 4;
  localparam int unsigned CHUNK_SLOTS = 32;
  localparam logic [FILL_WIDTH-1:0] POINTER_SLOT = 5'd31;

  // Record block: 14 records, then two beats of primitive IDs
  localparam int unsigned BLOCK_BEATS = 16;
  localparam int unsigned HALF_BEATS = 8;
  localparam int unsigned ID_BEAT = 14;

  typedef logic [UNIT_WIDTH-1:0] unit_t;
  typedef logic [CHUNK_WIDTH-1:0] chunk_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [FILL_WIDTH-1:0] fill_t;
  typedef logic [GEN_WIDTH-1:0] gen_t;
  typedef logic [LW_TAG_WIDTH-1:0] lw_tag_t;
  typedef logic [LINE_WIDTH-1:0] line_t;
  typedef logic [WAY_WIDTH-1:0] way_t;
  typedef logic [DOMAIN_SLOT_WIDTH-1:0] dslot_t;
  typedef logic [TILE_INDEX_WIDTH:0] tile_count_t;

  // A tile list, or the domain's large-primitive list
  typedef struct packed {
    logic        is_large;
    tile_index_t tile;
  } list_id_t;

  // Tail state of one list. A generation of 0 marks an entry with no list.
  typedef struct packed {
    gen_t    gen;
    chunk_t  head;
    count_t  count;
    chunk_t  chunk;
    fill_t   fill;
    logic    tag_valid;
    lw_tag_t tag;
  } tail_t;

  // Up to two hits of one beat on their way to the list update
  typedef struct packed {
    bin_kind_e                kind;
    logic [HIT_LANES-1:0]     valid;
    list_id_t [HIT_LANES-1:0] list;
    logic                     assign_record;
    dslot_t                   domain;
    prim_id_t                 prim_id;
    record_t                  record;
  } slice_t;

  // Chunk write offered to the launcher
  typedef struct packed {
    chunk_t chunk;
    fill_t  first;
    fill_t  last;
    logic   next_valid;
    chunk_t next;
    logic   line_valid;
    line_t  line;
    logic   release_line;
    logic   from_way;
    way_t   way;
    dslot_t domain;
  } chunk_job_t;

  // Full chunk waiting for its last write, with the next pointer
  typedef struct packed {
    chunk_t  chunk;
    fill_t   first;
    chunk_t  next;
    logic    line_valid;
    line_t   line;
    dslot_t  domain;
    logic    manager;
    logic    inflight;
    lw_tag_t tag;
  } full_chunk_t;

  // Header area of an ended domain
  typedef struct packed {
    dslot_t      domain;
    addr_t       area;
    tile_index_t first;
    tile_count_t tiles;
    gen_t        gen;
    tail_t       large_tail;
  } header_job_t;

endpackage
