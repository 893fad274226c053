// Rasterizer internal types

package bkn_raster_pkg;

  import bkn_pkg::*;

  // Window walk and coverage
  localparam int unsigned EDGES = 3;
  localparam int unsigned WINDOW_COLUMNS = 16;
  localparam int unsigned ROW_TERMS = 16;
  localparam int unsigned ODD_MULTIPLES = 8;
  localparam int unsigned WIDE_WIDTH = 52;
  localparam int unsigned NARROW_WIDTH = 40;
  localparam int unsigned STEP_WIDTH = 25;
  localparam int unsigned MULTIPLE_WIDTH = 29;
  localparam int unsigned LANE_SLOTS = 16;
  localparam int unsigned LANE_BITS = 64;

  // Hierarchical Z: 8x8-pixel blocks of a tile, bit 4 * by + bx, and the quads a lane takes per block
  localparam int unsigned HIZ_BLOCKS = 16;
  localparam int unsigned HIZ_DEAL_WIDTH = 3;

  typedef logic [HIZ_BLOCKS-1:0] hiz_blocks_t;

  // Window of a triangle asking which blocks hierarchical Z rejects
  typedef struct packed {
    tile_job_t   job;
    logic        first;
    hiz_blocks_t covered;
    logic [4:0]  window_x;
    logic [4:0]  window_y;
    samples_e    samples;
    state_id_t   state_id;
    logic        front;
    fp32_t       depth_c;
    fp32_t       depth_a;
    fp32_t       depth_b;
  } hiz_query_t;

  // Quads that one lane takes from a window, per block
  typedef struct packed {
    copy_t                                     copy;
    tile_slot_t                                slot;
    logic [HIZ_BLOCKS-1:0][HIZ_DEAL_WIDTH-1:0] quads;
  } hiz_deal_t;

  // Idle lane markers, in primitive tokens
  localparam int unsigned MARKER_SPAN = 64;

  // Primitive tokens told apart by their 8-bit sequence: up to TOKEN_AHEAD_LIMIT - 1 issued and
  // not yet taken by dispatch, and up to 256 - TOKEN_AHEAD_LIMIT taken and still open there
  localparam int unsigned TOKEN_AHEAD_LIMIT = 16;

  // Depth interpolation
  localparam int unsigned DEPTH_UNITS = 8;
  localparam int unsigned DEPTH_OFFSET_WIDTH = 15;
  localparam logic [31:0] F32_ONE = 32'h3F80_0000;
  localparam logic [31:0] D24_MAX = 32'h00FF_FFFF;

  typedef logic signed [WIDE_WIDTH-1:0] wide_t;
  typedef logic signed [NARROW_WIDTH-1:0] narrow_t;
  typedef logic signed [STEP_WIDTH-1:0] step_t;
  typedef logic signed [MULTIPLE_WIDTH-1:0] multiple_t;
  typedef logic signed [DEPTH_OFFSET_WIDTH-1:0] depth_offset_t;

  // Pair fields that travel with every window
  typedef struct packed {
    pair_kind_e    kind;
    tile_job_t     job;
    samples_e      samples;
    depth_format_e depth_format;
    tile_size_e    tile_size;
    logic          late;
    prim_planes_t  planes;
  } pair_info_t;

  // Per-edge constants of one pair for the window walk. The multiples
  // hold 1, 3, 5 ... 15 times the x and y steps.
  typedef struct packed {
    wide_t                         origin;
    step_t                         step_x;
    step_t                         step_y;
    multiple_t [ODD_MULTIPLES-1:0] column_multiple;
    multiple_t [ODD_MULTIPLES-1:0] row_multiple;
    narrow_t [3:0]                 sample_term;
    wide_t                         bound_high;
    wide_t                         bound_low;
  } edge_walk_t;

  // Window from the walker to the coverage stage
  typedef struct packed {
    pair_info_t                               info;
    logic                                     first;
    logic [4:0]                               window_x;
    logic [4:0]                               window_y;
    logic [WINDOW_COLUMNS-1:0]                column_mask;
    logic [ROW_TERMS-1:0]                     row_mask;
    logic [EDGES-1:0]                         reject;
    logic [EDGES-1:0]                         accept;
    narrow_t [EDGES-1:0][ROW_TERMS-1:0]       row_value;
    multiple_t [EDGES-1:0][ODD_MULTIPLES-1:0] column_multiple;
  } window_t;

  // One lane's share of a window, or a tile token. Slot n is the quad at
  // base + (2 * (n % 4), 2 * (n / 4)) and holds 4 x samples coverage bits.
  typedef struct packed {
    pair_kind_e           kind;
    tile_job_t            job;
    logic [4:0]           base_qx;
    logic [4:0]           base_qy;
    logic [LANE_BITS-1:0] coverage;
    samples_e             samples;
    depth_format_e        depth_format;
    tile_size_e           tile_size;
    fp32_t                depth_c;
    fp32_t                depth_a;
    fp32_t                depth_b;
    logic [7:0]           prim_sequence;
    state_id_t            state_id;
    logic                 front;
    logic                 late;
  } lane_entry_t;

  // Sample positions in 1/256 pixel from the pixel centre
  function automatic logic signed [7:0] sample_offset_x(samples_e samples, logic [1:0] index);
    case (samples)
      SAMPLES_2: return (index[0] == 1'b0) ? 8'sd64 : -8'sd64;
      SAMPLES_4: begin
        case (index)
          2'd0: return -8'sd32;
          2'd1: return 8'sd96;
          2'd2: return -8'sd96;
          default: return 8'sd32;
        endcase
      end
      default:   return 8'sd0;
    endcase
  endfunction

  function automatic logic signed [7:0] sample_offset_y(samples_e samples, logic [1:0] index);
    case (samples)
      SAMPLES_2: return (index[0] == 1'b0) ? 8'sd64 : -8'sd64;
      SAMPLES_4: begin
        case (index)
          2'd0: return -8'sd96;
          2'd1: return -8'sd32;
          2'd2: return 8'sd32;
          default: return 8'sd96;
        endcase
      end
      default:   return 8'sd0;
    endcase
  endfunction

  // Windows are 16 pixels wide and 16, 8 or 4 rows tall, 256 sample points
  function automatic logic [2:0] window_rows_log2(samples_e samples);
    case (samples)
      SAMPLES_2: return 3'd3;
      SAMPLES_4: return 3'd2;
      default:   return 3'd4;
    endcase
  endfunction

  // First window of a pair. Windows start on a block column, and at 1x on a block row, so that
  // a window touches at most two block columns and rows and hierarchical Z tests every block of
  // it. Windows of 8 and 4 rows start on any quad row, because a block boundary start would add
  // a window row there, and they touch at most two block rows either way.
  /* verilator lint_off UNUSEDSIGNAL */
  // The low bits of the box corner do not move the window
  function automatic logic [4:0] window_start_x(logic [5:0] box_x0);
    return {box_x0[4:3], 3'd0};
  endfunction

  function automatic logic [4:0] window_start_y(samples_e samples, logic [5:0] box_y0);
    return (samples == SAMPLES_1) ? {box_y0[4:3], 3'd0} : {box_y0[4:1], 1'b0};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Window row and sample of row term rs
  function automatic logic [3:0] term_row(samples_e samples, logic [3:0] term);
    case (samples)
      SAMPLES_2: return {1'b0, term[3:1]};
      SAMPLES_4: return {2'b00, term[3:2]};
      default:   return term;
    endcase
  endfunction

  function automatic logic [1:0] term_sample(samples_e samples, logic [1:0] term);
    case (samples)
      SAMPLES_2: return {1'b0, term[0]};
      SAMPLES_4: return term;
      default:   return 2'd0;
    endcase
  endfunction

  // Multiple i of a step from the odd multiples, i = odd << shift
  function automatic narrow_t step_multiple(multiple_t [ODD_MULTIPLES-1:0] odd, logic [3:0] i);
    case (i)
      4'd0: return '0;
      4'd1: return narrow_t'(odd[0]);
      4'd2: return narrow_t'(odd[0]) <<< 1;
      4'd3: return narrow_t'(odd[1]);
      4'd4: return narrow_t'(odd[0]) <<< 2;
      4'd5: return narrow_t'(odd[2]);
      4'd6: return narrow_t'(odd[1]) <<< 1;
      4'd7: return narrow_t'(odd[3]);
      4'd8: return narrow_t'(odd[0]) <<< 3;
      4'd9: return narrow_t'(odd[4]);
      4'd10: return narrow_t'(odd[2]) <<< 1;
      4'd11: return narrow_t'(odd[5]);
      4'd12: return narrow_t'(odd[1]) <<< 2;
      4'd13: return narrow_t'(odd[6]);
      4'd14: return narrow_t'(odd[3]) <<< 1;
      default: return narrow_t'(odd[7]);
    endcase
  endfunction

endpackage
