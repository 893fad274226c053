// Hierarchical Z lane ranges

module bkn_hiz_lane
  import bkn_pkg::*;
  import bkn_hiz_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_update_valid,
    input  update_t                         i_update,
    input  range_t      [   TILE_SLOTS-1:0] i_start,
    input  logic        [  BLOCK_COUNT-1:0] i_fresh,
    output logic                            o_write_valid,
    output block_t                          o_write_block,
    input  logic                            i_query_en,
    input  class_addr_t [      CLASSES-1:0] i_query_addr,
    output range_t      [      CLASSES-1:0] o_query_range
);

  // Register the update
  logic    update_valid_r;
  update_t update_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_valid_r <= 1'b0;
    end else begin
      update_valid_r <= i_update_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_update_valid) update_r <= i_update;
  end

  // Reduce the written samples to four ranges
  range_t [QUAD_MASK_WIDTH-1:0] sample_range;
  range_t [              7:0] pair_range;
  range_t [              3:0] group_range;

  always_comb begin
    for (int i = 0; i < QUAD_MASK_WIDTH; i++) begin
      sample_range[i].low  = update_r.written[i] ? update_r.depth[i] : '1;
      sample_range[i].high = update_r.written[i] ? update_r.depth[i] : '0;
    end
    for (int i = 0; i < 8; i++) pair_range[i] = range_union(sample_range[2*i], sample_range[2*i+1]);
    for (int i = 0; i < 4; i++) group_range[i] = range_union(pair_range[2*i], pair_range[2*i+1]);
  end

  typedef struct packed {
    tile_slot_t slot;
    block_t     block;
    logic [1:0] quad;
    logic       full;
    logic       narrow;
  } place_t;

  logic            reduce_valid_r;
  place_t          reduce_place_r;
  range_t    [3:0] reduce_range_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reduce_valid_r <= 1'b0;
    end else begin
      reduce_valid_r <= update_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_valid_r) begin
      reduce_place_r.slot <= update_r.slot;
      reduce_place_r.block <= update_r.block;
      reduce_place_r.quad <= update_r.quad;
      reduce_place_r.full <= update_r.full;
      reduce_place_r.narrow <= update_r.narrow;
      reduce_range_r <= group_range;
    end
  end

  // Finish the written range and read the block's quad ranges
  logic         merge_valid_r;
  place_t       merge_place_r;
  range_t       written_r;
  logic         fresh_r;
  quad_ranges_t stored;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_valid_r <= 1'b0;
    end else begin
      merge_valid_r <= reduce_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reduce_valid_r) begin
      merge_place_r <= reduce_place_r;
      written_r <= range_union(
          range_union(reduce_range_r[0], reduce_range_r[1]),
          range_union(reduce_range_r[2], reduce_range_r[3])
      );
      fresh_r <= i_fresh[reduce_place_r.block];
    end
  end

  // Write stage registers, and the last word written for reads that missed it
  logic         write_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The write stage needs only the block and its class
  place_t       write_place_r;
  /* verilator lint_on UNUSEDSIGNAL */
  quad_ranges_t write_quads_r;
  logic         last_valid_r;
  block_t       last_block_r;
  quad_ranges_t last_quads_r;

  bkn_ram_1r1w #(
      .WIDTH($bits(quad_ranges_t)),
      .DEPTH(BLOCK_COUNT)
  ) u_quads (
      .i_clk    (i_clk),
      .i_rd_en  (reduce_valid_r),
      .i_rd_addr(reduce_place_r.block),
      .o_rd_data(stored),
      .i_wr_en  (write_valid_r),
      .i_wr_addr(write_place_r.block),
      .i_wr_data(write_quads_r)
  );

  // Merge the write into the quad, forwarding the two writes the read missed
  quad_ranges_t current;
  quad_ranges_t merged;

  always_comb begin
    if (write_valid_r && (write_place_r.block == merge_place_r.block)) begin
      current = write_quads_r;
    end else if (last_valid_r && (last_block_r == merge_place_r.block)) begin
      current = last_quads_r;
    end else if (fresh_r) begin
      current = {4{i_start[merge_place_r.slot]}};
    end else begin
      current = stored;
    end
    merged = current;
    merged[merge_place_r.quad] = merge_place_r.full ? written_r
        : range_union(current[merge_place_r.quad], written_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      last_valid_r  <= 1'b0;
    end else begin
      write_valid_r <= merge_valid_r;
      last_valid_r  <= write_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge_valid_r) begin
      write_place_r <= merge_place_r;
      write_quads_r <= merged;
    end
    last_block_r <= write_place_r.block;
    last_quads_r <= write_quads_r;
  end

  assign o_write_valid = write_valid_r;
  assign o_write_block = write_place_r.block;

  // Keep the union of the lane's four quads per block, one RAM per parity class
  range_t      block_range;
  logic [1:0]  write_class;
  class_addr_t write_addr;

  assign block_range = range_union(
      range_union(write_quads_r[0], write_quads_r[1]),
      range_union(write_quads_r[2], write_quads_r[3])
  );
  assign write_class = class_of(write_place_r.narrow, write_place_r.block);
  assign write_addr  = class_addr(write_place_r.narrow, write_place_r.block);

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    bkn_ram_1r1w #(
        .WIDTH($bits(range_t)),
        .DEPTH(CLASS_DEPTH)
    ) u_blocks (
        .i_clk    (i_clk),
        .i_rd_en  (i_query_en),
        .i_rd_addr(i_query_addr[c]),
        .o_rd_data(o_query_range[c]),
        .i_wr_en  (write_valid_r && (write_class == 2'(c))),
        .i_wr_addr(write_addr),
        .i_wr_data(block_range)
    );
  end

`ifdef BKN_ASSERT
  // Every update writes at least one sample
  a_update_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_update_valid |-> i_update.written != '0);

  // A written range is ordered
  a_written_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merge_valid_r |-> written_r.low <= written_r.high);
`endif

endmodule
