// List reader domain table

module bkn_list_reader_domains
  import bkn_pkg::*;
  import bkn_list_reader_pkg::*;
#(
    parameter  int unsigned DOMAINS            = 4,
    localparam int unsigned DOMAIN_INDEX_WIDTH = $clog2(DOMAINS)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  pass_t        [       PASS_COPIES-1:0] i_rnd_pass,
    // Domains from the scheduler
    input  logic                                  i_domain_valid,
    output logic                                  o_domain_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // A domain is read the same way whichever segment of its pass it is
    input  domain_t                               i_domain,
    /* verilator lint_on UNUSEDSIGNAL */
    // Table
    output logic         [           DOMAINS-1:0] o_valid,
    output domain_info_t [           DOMAINS-1:0] o_info,
    output logic         [           DOMAINS-1:0] o_large_known,
    output chunk_t       [           DOMAINS-1:0] o_large_chunk,
    output count_t       [           DOMAINS-1:0] o_large_count,
    // Domain of the next job, and the last job of a domain taken
    output logic                                  o_job_valid,
    output logic         [DOMAIN_INDEX_WIDTH-1:0] o_job_domain,
    input  logic                                  i_job_domain_last,
    // Large-list header: the oldest domain not yet asked, and its header once read
    output logic                                  o_ask_valid,
    output logic         [DOMAIN_INDEX_WIDTH-1:0] o_ask_domain,
    input  logic                                  i_ask_taken,
    input  logic                                  i_large_valid,
    input  logic         [DOMAIN_INDEX_WIDTH-1:0] i_large_domain,
    input  chunk_t                                i_large_chunk,
    input  count_t                                i_large_count,
    // Last tile of a domain read, and the release of its pool range
    input  logic                                  i_done_valid,
    input  logic         [DOMAIN_INDEX_WIDTH-1:0] i_done_domain,
    output logic                                  o_release_valid,
    output release_t                              o_release,
    // Oldest domain in the table
    output logic         [DOMAIN_INDEX_WIDTH-1:0] o_oldest
);

  localparam int unsigned HEADER_SHIFT = $clog2(TILE_HEADER_BYTES);
  localparam int unsigned UNIT_SHIFT = $clog2(POOL_UNIT_BYTES);

  typedef logic [DOMAIN_INDEX_WIDTH-1:0] index_t;
  typedef logic [DOMAIN_INDEX_WIDTH:0] pointer_t;
  typedef logic [TILE_COORD_WIDTH:0] row_t;

  typedef enum logic [2:0] {
    INTAKE_IDLE,
    INTAKE_FIRST,
    INTAKE_AREA,
    INTAKE_COUNT,
    INTAKE_LAST
  } intake_e;

  logic [DOMAINS-1:0] valid_r, asked_r, known_r;
  domain_info_t [DOMAINS-1:0] info_r;
  chunk_t [DOMAINS-1:0] large_chunk_r;
  count_t [DOMAINS-1:0] large_count_r;
  pointer_t write_r, job_r;
  index_t write_index, free_r;

  // The job pointer trails the write pointer by the domains whose jobs are still to come
  assign write_index   = index_t'(write_r);
  assign o_job_valid   = job_r != write_r;
  assign o_job_domain  = index_t'(job_r);

  assign o_valid       = valid_r;
  assign o_oldest      = free_r;
  assign o_info        = info_r;
  assign o_large_known = known_r;
  assign o_large_chunk = large_chunk_r;
  assign o_large_count = large_count_r;

  // -------------------------------------------------------------------------
  // Intake: header area, first tile and tile count over four clocks

  intake_e intake_r;
  copy_t copy_r;
  row_t index_r;
  logic strip_r;
  unit_t pool_start_r;
  logic [31:0] pool_end_r;
  addr_t header_base_r, pool_base_r;
  logic [31:0] stride_r, pool_bytes_r;
  logic [7:0] strip_rows_r;
  row_t tiles_x_r, tiles_y_r;
  logic raster_r;
  row_t row_first_r, rows_r;
  logic [39:0] stride_product_r;
  addr_t area_r;
  tile_index_t first_r;
  logic [TILE_INDEX_WIDTH:0] tiles_r;
  logic domain_fire;

  assign o_domain_ready = i_rst_n && intake_r == INTAKE_IDLE && !valid_r[write_index];
  assign domain_fire = i_domain_valid && o_domain_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intake_r <= INTAKE_IDLE;
    end else begin
      case (intake_r)
        INTAKE_IDLE:  if (domain_fire) intake_r <= INTAKE_FIRST;
        INTAKE_FIRST: intake_r <= INTAKE_AREA;
        INTAKE_AREA:  intake_r <= INTAKE_COUNT;
        INTAKE_COUNT: intake_r <= INTAKE_LAST;
        default:      intake_r <= INTAKE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (intake_r)
      INTAKE_IDLE: begin
        if (domain_fire) begin
          copy_r        <= i_domain.copy;
          index_r       <= i_domain.index;
          strip_r       <= i_domain.strip;
          pool_start_r  <= unit_t'(i_domain.pool_start);
          pool_end_r    <= i_domain.pool_end;
          header_base_r <= i_rnd_pass[i_domain.copy].desc.header_base;
          pool_base_r   <= i_rnd_pass[i_domain.copy].desc.pool_base;
          stride_r      <= i_rnd_pass[i_domain.copy].derived.strip_header_stride;
          pool_bytes_r  <= i_rnd_pass[i_domain.copy].desc.pool_bytes;
          strip_rows_r  <= i_rnd_pass[i_domain.copy].desc.strip_rows;
          tiles_x_r     <= i_rnd_pass[i_domain.copy].derived.tiles_x;
          tiles_y_r     <= i_rnd_pass[i_domain.copy].derived.tiles_y;
          raster_r      <= i_rnd_pass[i_domain.copy].desc.tile_order == ORDER_RASTER;
        end
      end
      INTAKE_FIRST: begin
        // A strip's first row lies inside the grid, so the product fits a row number
        row_first_r      <= strip_r ? index_r * row_t'(strip_rows_r) : '0;
        stride_product_r <= 40'(index_r) * 40'(stride_r);
      end
      INTAKE_AREA: begin
        row_t rows_left;
        rows_left = tiles_y_r - row_first_r;
        rows_r  <= (strip_r && row_t'(strip_rows_r) < rows_left) ? row_t'(strip_rows_r) : rows_left;
        area_r  <= header_base_r + addr_t'(stride_product_r);
        first_r <= tile_index_t'(row_first_r) * tile_index_t'(tiles_x_r);
      end
      INTAKE_COUNT: begin
        tiles_r <= (TILE_INDEX_WIDTH + 1)'(rows_r) * (TILE_INDEX_WIDTH + 1)'(tiles_x_r);
      end
      default: ;
    endcase
  end

  // -------------------------------------------------------------------------
  // Table

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      asked_r <= '0;
      known_r <= '0;
      write_r <= '0;
      job_r   <= '0;
      free_r  <= '0;
    end else begin
      if (intake_r == INTAKE_LAST) begin
        valid_r[write_index] <= 1'b1;
        asked_r[write_index] <= 1'b0;
        known_r[write_index] <= 1'b0;
        write_r              <= write_r + 1'b1;
      end
      if (i_job_domain_last) job_r <= job_r + 1'b1;
      if (i_ask_taken) asked_r[o_ask_domain] <= 1'b1;
      if (i_large_valid) known_r[i_large_domain] <= 1'b1;
      if (i_done_valid) begin
        valid_r[i_done_domain] <= 1'b0;
        free_r                 <= free_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (intake_r == INTAKE_LAST) begin
      info_r[write_index].copy <= copy_r;
      info_r[write_index].area <= area_r;
      info_r[write_index].first <= first_r;
      info_r[write_index].last_beat  <= beat_addr_t'((area_r + addr_t'(HEADER_ARRAY_OFFSET) +
                                                      (addr_t'(tiles_r) << HEADER_SHIFT) - 1'b1) >> BEAT_SHIFT);
      info_r[write_index].pool_base <= pool_base_r;
      info_r[write_index].pool_units <= unit_t'(pool_bytes_r >> UNIT_SHIFT);
      info_r[write_index].pool_start <= pool_start_r;
      info_r[write_index].pool_end <= pool_end_r;
      info_r[write_index].raster <= raster_r;
    end
    if (i_large_valid) begin
      large_chunk_r[i_large_domain] <= i_large_chunk;
      large_count_r[i_large_domain] <= i_large_count;
    end
  end

  // Oldest domain whose large-list header is still to be asked for
  always_comb begin
    o_ask_domain = free_r;
    for (int k = DOMAINS - 1; k >= 0; k--) begin
      index_t d;
      d = free_r + index_t'(k);
      if (valid_r[d] && !asked_r[d]) o_ask_domain = d;
    end
  end

  assign o_ask_valid = valid_r[o_ask_domain] && !asked_r[o_ask_domain];

  // Release each domain's pool range in order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_release_valid <= 1'b0;
    end else begin
      o_release_valid <= i_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_done_valid) begin
      o_release.copy     <= info_r[i_done_domain].copy;
      o_release.pool_end <= info_r[i_done_domain].pool_end;
    end
  end

`ifdef BKN_ASSERT
  // Domains finish in order
  a_done_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> i_done_domain == free_r && valid_r[free_r]);

  // Jobs only come for a domain in the table, and large headers only for one that asked
  a_job_domain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_domain_last |-> o_job_valid);
  a_large_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_large_valid |-> valid_r[i_large_domain] && asked_r[i_large_domain]);
`endif

endmodule
