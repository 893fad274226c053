// Baikonur-TBR shared types

// The package publishes every constant of the block, and a build of one unit uses only some of them
/* verilator lint_off UNUSEDPARAM */
package bkn_pkg;

  // Top-level sizes
  localparam int unsigned LANES = 4;
  localparam int unsigned AXI_ADDR_WIDTH = 40;
  localparam int unsigned AXI_DATA_WIDTH = 256;
  localparam int unsigned AXI_STRB_WIDTH = AXI_DATA_WIDTH / 8;
  localparam int unsigned AXI_ID_WIDTH = 4;
  localparam int unsigned AXI_LEN_WIDTH = 8;
  localparam int unsigned AXI_MAX_BEATS = 8;
  localparam int unsigned AXI_READS_OUTSTANDING = 32;
  localparam int unsigned AXI_WRITES_OUTSTANDING = 16;
  localparam int unsigned GRANULE_BYTES = 256;
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;

  // Triangle stream
  localparam int unsigned TRI_TDATA_WIDTH = 256;
  localparam int unsigned TRI_TUSER_WIDTH = 40;
  localparam int unsigned COORD_WIDTH = 24;
  localparam int unsigned COORD_FRAC_BITS = 8;
  localparam int unsigned PRIM_ID_WIDTH = 32;
  localparam int unsigned STATE_ID_WIDTH = 6;
  localparam int unsigned STATES = 64;

  // Render area and tiles
  localparam int unsigned MAX_RENDER_DIM = 2048;
  localparam int unsigned PIXEL_COORD_WIDTH = 12;
  localparam int unsigned MAX_TILES = 16384;
  localparam int unsigned TILE_INDEX_WIDTH = 14;
  localparam int unsigned TILE_COORD_WIDTH = 7;
  localparam int unsigned QUAD_COORD_WIDTH = 10;
  localparam int unsigned MAX_SAMPLES = 4;
  localparam int unsigned MAX_TARGETS = 4;
  localparam int unsigned QUAD_MASK_WIDTH = 4 * MAX_SAMPLES;

  // Ordering resources (full size; the proofs override these per unit)
  localparam int unsigned TAGS_PER_LANE = 256;
  localparam int unsigned TAG_WIDTH = 8;
  localparam int unsigned PARK_CREDITS = 128;
  localparam int unsigned PRIM_SLOTS = 256;
  localparam int unsigned PRIM_SLOT_WIDTH = 8;
  localparam int unsigned TILE_SLOTS = 32;
  localparam int unsigned TILE_SLOT_WIDTH = 5;
  localparam int unsigned PASS_COPIES = 2;
  localparam int unsigned INTERVAL_WIDTH = 3;
  localparam int unsigned RETURN_FRAME_CLOCKS = 64;
  localparam int unsigned RETURN_RESERVED_CLOCKS = 4;
  localparam int unsigned ORDER_WINDOW = 16;

  // Tile buffer
  localparam int unsigned BANKS = 2;
  localparam int unsigned COLOR_BANK_BYTES = 65536;
  localparam int unsigned DS_BANK_BYTES = 16384;
  localparam int unsigned RAM_WORD_WIDTH = 256;

  // Memory formats
  localparam int unsigned DESC_BYTES = 256;
  localparam int unsigned STATE_RECORD_BYTES = 64;
  localparam int unsigned RECORD_BYTES = 32;
  localparam int unsigned RECORDS_PER_BLOCK = 14;
  localparam int unsigned RECORD_BLOCK_BYTES = 512;
  localparam int unsigned CHUNK_BYTES = 128;
  localparam int unsigned ENTRIES_PER_CHUNK = 31;
  localparam int unsigned TILE_HEADER_BYTES = 8;
  localparam int unsigned HEADER_ARRAY_OFFSET = 32;
  localparam int unsigned POOL_UNIT_BYTES = 512;
  localparam int unsigned BLOCK_INDEX_WIDTH = 24;
  localparam int unsigned CHUNK_INDEX_WIDTH = 31;

  typedef logic [AXI_ADDR_WIDTH-1:0] addr_t;
  typedef logic [AXI_ID_WIDTH-1:0] axi_id_t;
  typedef logic [AXI_DATA_WIDTH-1:0] axi_data_t;
  typedef logic [AXI_STRB_WIDTH-1:0] axi_strb_t;
  typedef logic signed [COORD_WIDTH-1:0] coord_t;
  typedef logic [PRIM_ID_WIDTH-1:0] prim_id_t;
  typedef logic [STATE_ID_WIDTH-1:0] state_id_t;
  typedef logic [TILE_INDEX_WIDTH-1:0] tile_index_t;
  typedef logic [TILE_COORD_WIDTH-1:0] tile_coord_t;
  typedef logic [QUAD_COORD_WIDTH-1:0] quad_coord_t;
  typedef logic [QUAD_MASK_WIDTH-1:0] quad_mask_t;
  typedef logic [TAG_WIDTH-1:0] tag_t;
  typedef logic [PRIM_SLOT_WIDTH-1:0] prim_slot_t;
  typedef logic [TILE_SLOT_WIDTH-1:0] tile_slot_t;
  typedef logic [INTERVAL_WIDTH-1:0] interval_t;
  typedef logic [$clog2(PASS_COPIES)-1:0] copy_t;

  // Ordering domains that the list writer holds at once, and a count of them
  localparam int unsigned DOMAIN_SLOTS = 4;
  typedef logic [$clog2(DOMAIN_SLOTS+1)-1:0] slot_count_t;
  typedef logic [31:0] fp32_t;
  typedef logic [15:0] fp16_t;

  // AXI encodings
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [3:0] AXI_CACHE_NORMAL = 4'b0011;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Memory streams, one AXI ID each
  typedef enum logic [2:0] {
    STREAM_CMD   = 3'd0,
    STREAM_LIST  = 3'd1,
    STREAM_LOAD  = 3'd2,
    STREAM_BIN   = 3'd3,
    STREAM_STORE = 3'd4,
    STREAM_FLUSH = 3'd5
  } stream_e;
  localparam int unsigned READ_STREAMS = 3;
  localparam int unsigned WRITE_STREAMS = 2;
  localparam int unsigned STORE_CHANNELS = 2;
  localparam int unsigned STREAMS = 5;

  localparam axi_id_t AXI_ID_CMD = 4'd0;
  localparam axi_id_t AXI_ID_LIST = 4'd1;
  localparam axi_id_t AXI_ID_LOAD = 4'd2;
  localparam axi_id_t AXI_ID_BIN = 4'd8;
  localparam axi_id_t AXI_ID_FLUSH = 4'd9;
  localparam axi_id_t AXI_ID_STORE = 4'd10;

  // Default AxQOS per stream, also the arbitration priority
  localparam logic [3:0] QOS_FLUSH = 4'd12;
  localparam logic [3:0] QOS_LIST = 4'd8;
  localparam logic [3:0] QOS_STORE = 4'd4;
  localparam logic [3:0] QOS_LOAD = 4'd4;
  localparam logic [3:0] QOS_BIN = 4'd0;
  localparam logic [3:0] QOS_CMD = 4'd0;

  // Descriptor fields
  typedef enum logic [1:0] {
    TILE_16X16 = 2'd0,
    TILE_32X16 = 2'd1,
    TILE_32X32 = 2'd2
  } tile_size_e;

  typedef enum logic [1:0] {
    SAMPLES_1 = 2'd0,
    SAMPLES_2 = 2'd1,
    SAMPLES_4 = 2'd2
  } samples_e;

  typedef enum logic [1:0] {
    DEPTH_NONE = 2'd0,
    DEPTH_D24S8 = 2'd1,
    DEPTH_D32F_S8 = 2'd2
  } depth_format_e;

  typedef enum logic [1:0] {
    ORDER_RASTER = 2'd0,
    ORDER_STRIP = 2'd1,
    ORDER_MORTON = 2'd2
  } tile_order_e;

  typedef enum logic [1:0] {
    FORMAT_RGBA8 = 2'd0,
    FORMAT_RGB10A2 = 2'd1,
    FORMAT_RGBA16F = 2'd2,
    FORMAT_R32F = 2'd3
  } color_format_e;

  typedef enum logic {
    LAYOUT_LINEAR = 1'b0,
    LAYOUT_BLOCKED = 1'b1
  } surface_layout_e;

  typedef struct packed {
    addr_t           base;
    logic [23:0]     pitch;
    surface_layout_e layout;
    color_format_e   format;
    logic          load;
    logic          discard;
    logic [63:0]   clear;
  } target_desc_t;

  // Sizes and counts hold their real values (width 1 to 2048, state_count 1 to 64)
  typedef struct packed {
    tile_size_e                tile_size;
    samples_e                  samples;
    logic [1:0]                targets_m1;
    depth_format_e             depth_format;
    tile_order_e               tile_order;
    logic                      strip_mode;
    logic                      hiz_off;
    logic [7:0]                strip_rows;
    logic [PIXEL_COORD_WIDTH:0] width;
    logic [PIXEL_COORD_WIDTH:0] height;
    logic [PIXEL_COORD_WIDTH:0] scissor_x0;
    logic [PIXEL_COORD_WIDTH:0] scissor_y0;
    logic [PIXEL_COORD_WIDTH:0] scissor_x1;
    logic [PIXEL_COORD_WIDTH:0] scissor_y1;
    logic [15:0]               large_threshold;
    addr_t                     state_base;
    logic [6:0]                state_count;
    addr_t                     pool_base;
    logic [31:0]               pool_bytes;
    addr_t                     header_base;
    logic [31:0]               header_bytes;
    addr_t                     scratch_base;
    logic [31:0]               scratch_bytes;
    addr_t                     depth_base;
    logic [23:0]               depth_pitch;
    surface_layout_e           depth_layout;
    logic                      depth_load;
    logic                      depth_discard;
    fp32_t                     depth_clear;
    logic [7:0]                stencil_clear;
    logic [31:0]               pass_id;
    target_desc_t [MAX_TARGETS-1:0] target;
  } desc_t;

  // Values derived from a descriptor once it passes its check
  typedef struct packed {
    logic [5:0]              tile_width;
    logic [5:0]              tile_height;
    logic [2:0]              tile_width_log2;
    logic [2:0]              tile_height_log2;
    logic [TILE_COORD_WIDTH:0] tiles_x;
    logic [TILE_COORD_WIDTH:0] tiles_y;
    logic [TILE_INDEX_WIDTH:0] tiles;
    logic [TILE_COORD_WIDTH:0] strips;
    logic [16:0]             color_footprint;
    logic [14:0]             ds_footprint;
    logic [4:0]              slots_per_bank;
    logic [4:0]              zs_slots_per_bank;
    logic [16:0]             tile_slot_stride;
    logic [31:0]             strip_header_stride;
    logic [31:0]             scratch_tile_stride;
  } pass_derived_t;

  typedef struct packed {
    desc_t         desc;
    pass_derived_t derived;
  } pass_t;

  // State record fields
  typedef enum logic [1:0] {
    CULL_NONE = 2'd0,
    CULL_FRONT = 2'd1,
    CULL_BACK = 2'd2
  } cull_e;

  typedef enum logic [2:0] {
    FUNC_NEVER = 3'd0,
    FUNC_LESS = 3'd1,
    FUNC_EQUAL = 3'd2,
    FUNC_LEQUAL = 3'd3,
    FUNC_GREATER = 3'd4,
    FUNC_NOTEQUAL = 3'd5,
    FUNC_GEQUAL = 3'd6,
    FUNC_ALWAYS = 3'd7
  } compare_e;

  typedef enum logic [2:0] {
    STENCIL_KEEP = 3'd0,
    STENCIL_ZERO = 3'd1,
    STENCIL_REPLACE = 3'd2,
    STENCIL_INCR_SAT = 3'd3,
    STENCIL_DECR_SAT = 3'd4,
    STENCIL_INVERT = 3'd5,
    STENCIL_INCR_WRAP = 3'd6,
    STENCIL_DECR_WRAP = 3'd7
  } stencil_op_e;

  typedef enum logic [3:0] {
    FACTOR_ZERO = 4'd0,
    FACTOR_ONE = 4'd1,
    FACTOR_SRC_COLOR = 4'd2,
    FACTOR_ONE_MINUS_SRC_COLOR = 4'd3,
    FACTOR_DST_COLOR = 4'd4,
    FACTOR_ONE_MINUS_DST_COLOR = 4'd5,
    FACTOR_SRC_ALPHA = 4'd6,
    FACTOR_ONE_MINUS_SRC_ALPHA = 4'd7,
    FACTOR_DST_ALPHA = 4'd8,
    FACTOR_ONE_MINUS_DST_ALPHA = 4'd9,
    FACTOR_CONSTANT_COLOR = 4'd10,
    FACTOR_ONE_MINUS_CONSTANT_COLOR = 4'd11,
    FACTOR_CONSTANT_ALPHA = 4'd12,
    FACTOR_ONE_MINUS_CONSTANT_ALPHA = 4'd13,
    FACTOR_SRC_ALPHA_SATURATE = 4'd14
  } blend_factor_e;

  typedef enum logic [2:0] {
    EQUATION_ADD = 3'd0,
    EQUATION_SUBTRACT = 3'd1,
    EQUATION_REVERSE_SUBTRACT = 3'd2,
    EQUATION_MIN = 3'd3,
    EQUATION_MAX = 3'd4
  } blend_equation_e;

  typedef struct packed {
    compare_e    func;
    stencil_op_e fail_op;
    stencil_op_e depth_fail_op;
    stencil_op_e pass_op;
    // Keep the field name of the stencil state, a keyword only in other languages
    /* verilator lint_off SYMRSVDWORD */
    logic [7:0]  reference;
    /* verilator lint_on SYMRSVDWORD */
    logic [7:0]  read_mask;
    logic [7:0]  write_mask;
  } stencil_state_t;

  typedef struct packed {
    logic            enable;
    blend_factor_e   src_color;
    blend_factor_e   dst_color;
    blend_equation_e color_equation;
    blend_factor_e   src_alpha;
    blend_factor_e   dst_alpha;
    blend_equation_e alpha_equation;
    logic [3:0]      write_mask;
  } blend_state_t;

  typedef struct packed {
    cull_e          cull;
    logic           front_negative;
    logic           depth_enable;
    compare_e       depth_func;
    logic           depth_write;
    logic           stencil_enable;
    logic           writes_depth;
    logic           may_discard;
    stencil_state_t front;
    stencil_state_t back;
    blend_state_t [MAX_TARGETS-1:0] blend;
    fp32_t [3:0]    blend_constant;
  } state_t;

  // State table broadcast from the command queue, one record per beat
  typedef struct packed {
    logic      bin_copy;
    copy_t     copy;
    state_id_t index;
    state_t    state;
  } state_write_t;

  // Stream TUSER
  typedef struct packed {
    logic      marker;
    logic      end_of_strip;
    state_id_t state_id;
    prim_id_t  prim_id;
  } tri_user_t;

  typedef struct packed {
    fp32_t  z;
    coord_t y;
    coord_t x;
  } vertex_t;

  // Primitive record as stored in memory (256 bits, little-endian)
  typedef struct packed {
    logic [8:0]  reserved;
    logic        front;
    state_id_t   state_id;
    vertex_t     v2;
    vertex_t     v1;
    vertex_t     v0;
  } record_t;

  // List entry and pointers
  typedef struct packed {
    logic [3:0]                   flags;
    logic [BLOCK_INDEX_WIDTH-1:0] block;
    logic [3:0]                   slot;
  } list_entry_t;

  typedef struct packed {
    logic                         valid;
    logic [CHUNK_INDEX_WIDTH-1:0] chunk;
  } chunk_pointer_t;

  typedef struct packed {
    logic [31:0]    count;
    chunk_pointer_t head;
  } tile_header_t;

  // Triangle from bin setup to tile overlap
  typedef enum logic [1:0] {
    BIN_TRIANGLE = 2'd0,
    BIN_END_STRIP = 2'd1,
    BIN_END_PASS = 2'd2
  } bin_kind_e;

  typedef struct packed {
    bin_kind_e                  kind;
    logic                       large_prim;
    logic [TILE_COORD_WIDTH-1:0] tile_x0;
    logic [TILE_COORD_WIDTH-1:0] tile_y0;
    logic [TILE_COORD_WIDTH-1:0] tile_x1;
    logic [TILE_COORD_WIDTH-1:0] tile_y1;
    logic [50:0]                area;
    prim_id_t                   prim_id;
    record_t                    record;
  } bin_tri_t;

  // Tile hits from tile overlap to the list writer
  typedef struct packed {
    bin_kind_e                           kind;
    logic                                first;
    logic                                last;
    logic                                large_prim;
    logic [3:0]                          hit_valid;
    tile_index_t [3:0]                   hit_tile;
    prim_id_t                            prim_id;
    record_t                             record;
  } bin_hits_t;

  // Memory port client requests
  typedef struct packed {
    addr_t      addr;
    logic [2:0] beats_m1;
  } mem_req_t;

  typedef struct packed {
    axi_data_t data;
    logic      last;
    logic      error;
  } mem_rdata_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic      last;
  } mem_wdata_t;

  // Write request: the tag comes back with the acknowledgement of the burst
  typedef struct packed {
    addr_t      addr;
    logic [2:0] beats_m1;
    logic       urgent;
    logic [7:0] tag;
  } mem_wreq_t;

  // Abort sequence from the command queue: cancel is a level, clear a one-clock pulse
  typedef struct packed {
    logic cancel;
    logic clear;
  } abort_t;

  // Ordering domain completed by the list writer
  typedef struct packed {
    copy_t                      copy;
    logic [TILE_COORD_WIDTH:0]  index;
    logic                       strip;
    logic                       final_segment;
    logic                       segment;
    logic [31:0]                pool_start;
    logic [31:0]                pool_end;
    logic [TILE_COORD_WIDTH-1:0] large_x0;
    logic [TILE_COORD_WIDTH-1:0] large_y0;
    logic [TILE_COORD_WIDTH-1:0] large_x1;
    logic [TILE_COORD_WIDTH-1:0] large_y1;
  } domain_t;

  // Pool range given back by the list reader
  typedef struct packed {
    copy_t       copy;
    logic [31:0] pool_end;
  } release_t;

  // Tile from the scheduler to the list reader
  typedef struct packed {
    copy_t                      copy;
    tile_slot_t                 slot;
    tile_slot_t                 zs_slot;
    tile_index_t                tile;
    logic [TILE_COORD_WIDTH-1:0] tile_x;
    logic [TILE_COORD_WIDTH-1:0] tile_y;
    logic [TILE_COORD_WIDTH:0]  domain;
    logic                       segment_final;
    logic                       loaded;
  } tile_job_t;

  // A job with segment_final low stores every sample unresolved to scratch and writes no
  // target. A job with loaded high fills its slot from scratch instead of clear or load. Colour
  // lives in the colour slot (slot) and depth and stencil in the depth-stencil slot (zs_slot).

  // Triangle-tile pair from the list reader to triangle setup
  typedef enum logic [1:0] {
    PAIR_TRIANGLE = 2'd0,
    PAIR_TILE_START = 2'd1,
    PAIR_TILE_END = 2'd2,
    PAIR_MARKER = 2'd3
  } pair_kind_e;

  typedef struct packed {
    pair_kind_e kind;
    tile_job_t  job;
    prim_id_t   prim_id;
    record_t    record;
  } pair_t;

  // Primitive planes from setup, also the side channel payload
  typedef struct packed {
    prim_slot_t slot;
    prim_id_t   prim_id;
    state_id_t  state_id;
    logic       front;
    copy_t      copy;
    coord_t     x0;
    coord_t     y0;
    coord_t     x1;
    coord_t     y1;
    coord_t     x2;
    coord_t     y2;
    fp32_t      depth_c;
    fp32_t      depth_a;
    fp32_t      depth_b;
    logic [TILE_COORD_WIDTH-1:0] tile_x;
    logic [TILE_COORD_WIDTH-1:0] tile_y;
  } prim_planes_t;

  // Triangle-tile pair after setup
  typedef struct packed {
    logic signed [51:0] origin;
    logic signed [24:0] step_x;
    logic signed [24:0] step_y;
    logic               top_left;
  } edge_t;

  typedef struct packed {
    pair_kind_e         kind;
    tile_job_t          job;
    edge_t [2:0]        edges;
    logic [5:0]         box_x0;
    logic [5:0]         box_y0;
    logic [5:0]         box_x1;
    logic [5:0]         box_y1;
    logic               late;
    prim_planes_t       planes;
  } setup_t;

  // Quad from the rasterizer to the depth unit, per lane
  typedef struct packed {
    pair_kind_e                  kind;
    tile_job_t                   job;
    quad_coord_t                 qx;
    quad_coord_t                 qy;
    quad_mask_t                  mask;
    logic [QUAD_MASK_WIDTH-1:0][31:0] depth;
    logic [7:0]                  prim_sequence;
    state_id_t                   state_id;
    logic                        front;
    logic                        late;
  } raster_quad_t;

  // Quad after the early test, per lane
  typedef struct packed {
    pair_kind_e   kind;
    tile_job_t    job;
    quad_coord_t  qx;
    quad_coord_t  qy;
    quad_mask_t   mask;
    logic [7:0]   prim_sequence;
    state_id_t    state_id;
    logic         front;
    logic         late;
  } zs_quad_t;

  // Primitive token from the rasterizer to dispatch, in primitive order
  typedef struct packed {
    logic [7:0]   prim_sequence;
    prim_planes_t planes;
  } prim_token_t;

  // Issue record from dispatch to the order unit, per lane
  typedef logic [TAG_WIDTH:0] ticket_t;

  typedef struct packed {
    pair_kind_e  kind;
    tag_t        tag;
    tile_job_t   job;
    quad_coord_t qx;
    quad_coord_t qy;
    quad_mask_t  mask;
    ticket_t     ticket;
    logic        parked;
    logic        independent;
    logic        linked;
    tag_t        predecessor;
    logic [1:0]  targets_m1;
    interval_t   interval;
    logic        late;
    prim_slot_t  prim_slot;
    state_id_t   state_id;
    logic        front;
  } issue_t;

  // Parking credits that the order unit gives back ahead of retire, per lane and clock
  typedef logic [3:0] credit_count_t;

  // Retire notice from the order unit back to dispatch, per lane
  typedef struct packed {
    tag_t       tag;
    tile_slot_t slot;
    quad_coord_t qx;
    quad_coord_t qy;
    ticket_t    retire_ticket;
    prim_slot_t prim_slot;
    logic [2:0] credits;
    logic       late;
  } retire_t;

  // Beat from the order unit's retire pipeline to blend, per lane
  typedef struct packed {
    copy_t            copy;
    tile_slot_t       slot;
    quad_coord_t      qx;
    quad_coord_t      qy;
    tag_t             tag;
    logic [1:0]       target;
    logic             first;
    logic             last;
    logic             late;
    quad_mask_t       mask;
    state_id_t        state_id;
    logic             front;
    prim_slot_t       prim_slot;
    logic [3:0][63:0] color;
    logic [3:0][31:0] depth;
    logic [3:0]       discard;
  } retire_beat_t;

  // Tile buffer word address within one lane RAM
  localparam int unsigned COLOR_LANE_WORDS = BANKS * COLOR_BANK_BYTES / LANES / (RAM_WORD_WIDTH / 8);
  localparam int unsigned DEPTH_LANE_WORDS = BANKS * DS_BANK_BYTES / LANES / (RAM_WORD_WIDTH / 8);
  localparam int unsigned STENCIL_LANE_WORDS = DEPTH_LANE_WORDS / 4;
  typedef logic [$clog2(COLOR_LANE_WORDS)-1:0] color_addr_t;
  typedef logic [$clog2(DEPTH_LANE_WORDS)-1:0] depth_addr_t;
  typedef logic [$clog2(STENCIL_LANE_WORDS)-1:0] stencil_addr_t;
  typedef logic [RAM_WORD_WIDTH-1:0] ram_word_t;

  // Performance increments to the register block
  typedef struct packed {
    logic       triangle;
    logic       culled;
    logic [2:0] hits;
    logic [2:0] quads;
    logic       tile;
    logic [2:0] hiz_rejects;
    logic [2:0] parked;
    logic       credit_stall;
    logic       shader_stall;
    logic       stream_stall;
    logic [1:0] read_beats;
    logic [1:0] write_beats;
  } perf_inc_t;

  // Quad dispatch to the shader array, per lane
  typedef struct packed {
    tag_t        tag;
    quad_coord_t qx;
    quad_coord_t qy;
    quad_mask_t  mask;
    prim_slot_t  prim_slot;
    interval_t   interval;
    logic [1:0]  targets_m1;
    logic        late;
  } quad_dispatch_t;

  // Quad return from the shader array, per lane
  typedef struct packed {
    tag_t               tag;
    logic [1:0]         target;
    logic               last;
    logic [3:0][63:0]   color;
    logic [3:0][31:0]   depth;
    logic [3:0]         discard;
  } quad_return_t;

  // Status events to the register block
  typedef struct packed {
    logic pass_done;
    logic desc_error;
    logic bus_error;
    logic protocol_error;
    logic abort_done;
    logic segment_done;
    logic strip_done;
  } status_events_t;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h020;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h024;
  localparam logic [11:0] REG_RING_SIZE = 12'h028;
  localparam logic [11:0] REG_RING_HEAD = 12'h02C;
  localparam logic [11:0] REG_RING_TAIL = 12'h030;
  localparam logic [11:0] REG_PASS_DONE_COUNT = 12'h040;
  localparam logic [11:0] REG_DESC_ERROR_COUNT = 12'h044;
  localparam logic [11:0] REG_ABORT_COUNT = 12'h048;
  localparam logic [11:0] REG_SEGMENT_COUNT = 12'h04C;
  localparam logic [11:0] REG_LAST_PASS_ID = 12'h050;
  localparam logic [11:0] REG_ERROR_INFO = 12'h054;
  localparam logic [11:0] REG_QOS = 12'h060;
  localparam logic [11:0] REG_QOS_OVERRIDE = 12'h064;
  localparam logic [11:0] REG_PERF_TRIANGLES = 12'h080;
  localparam logic [11:0] REG_PERF_CULLED = 12'h084;
  localparam logic [11:0] REG_PERF_HITS = 12'h088;
  localparam logic [11:0] REG_PERF_QUADS = 12'h08C;
  localparam logic [11:0] REG_PERF_TILES = 12'h090;
  localparam logic [11:0] REG_PERF_HIZ_REJECTS = 12'h094;
  localparam logic [11:0] REG_PERF_PARKED = 12'h098;
  localparam logic [11:0] REG_PERF_CREDIT_STALLS = 12'h09C;
  localparam logic [11:0] REG_PERF_SHADER_STALLS = 12'h0A0;
  localparam logic [11:0] REG_PERF_STREAM_STALLS = 12'h0A4;
  localparam logic [11:0] REG_PERF_READ_BEATS = 12'h0A8;
  localparam logic [11:0] REG_PERF_WRITE_BEATS = 12'h0AC;
  localparam logic [11:0] REG_PERF_BUSY_CLOCKS = 12'h0B0;
  localparam int unsigned PERF_COUNTERS = 13;

  localparam logic [31:0] QOS_RESET = {8'd0, QOS_STORE, QOS_FLUSH, QOS_BIN, QOS_LOAD, QOS_LIST, QOS_CMD};
  localparam logic [31:0] BKN_ID_VALUE = 32'h424B_4E31;
  localparam logic [31:0] BKN_VERSION_VALUE = 32'h0001_0000;

  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_ABORT_BIT = 1;

  localparam int unsigned IRQ_PASS_DONE_BIT = 0;
  localparam int unsigned IRQ_DESC_ERROR_BIT = 1;
  localparam int unsigned IRQ_BUS_ERROR_BIT = 2;
  localparam int unsigned IRQ_PROTOCOL_ERROR_BIT = 3;
  localparam int unsigned IRQ_ABORT_DONE_BIT = 4;
  localparam int unsigned IRQ_SEGMENT_DONE_BIT = 5;
  localparam int unsigned IRQ_STRIP_DONE_BIT = 6;
  localparam int unsigned IRQ_BITS = 7;

  // Tile geometry helpers
  function automatic logic [5:0] tile_width(tile_size_e size);
    return (size == TILE_16X16) ? 6'd16 : 6'd32;
  endfunction

  function automatic logic [5:0] tile_height(tile_size_e size);
    return (size == TILE_32X32) ? 6'd32 : 6'd16;
  endfunction

  function automatic logic [2:0] sample_count(samples_e samples);
    case (samples)
      SAMPLES_2: return 3'd2;
      SAMPLES_4: return 3'd4;
      default:   return 3'd1;
    endcase
  endfunction

  function automatic logic [3:0] format_bytes(color_format_e format);
    return (format == FORMAT_RGBA16F) ? 4'd8 : 4'd4;
  endfunction

  // Quad position class selects the lane
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] lane_of(quad_coord_t qx, quad_coord_t qy);
    return {qy[0], qx[0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest slot set in a mask of tile slots
  function automatic tile_slot_t lowest_slot(logic [TILE_SLOTS-1:0] mask);
    logic [TILE_SLOTS-1:0] pick;
    tile_slot_t            slot;
    pick = mask & (~mask + 1'b1);
    slot = '0;
    for (int i = 0; i < TILE_SLOTS; i++) begin
      if (pick[i]) slot = slot | tile_slot_t'(i);
    end
    return slot;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
