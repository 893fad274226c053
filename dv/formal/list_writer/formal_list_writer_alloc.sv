// List writer pool allocator proof wrapper

`include "formal_defs.svh"

module formal_list_writer_alloc
  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;
#(
    parameter int unsigned UNIT_BITS = 3,
    localparam int unsigned UNITS = 1 << UNIT_BITS
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    // Pass start
    input logic                 i_start,
    // Update steps and domain ends of the list writer
    input logic                 i_commit,
    input logic                 i_record_need,
    input logic [HIT_LANES-1:0] i_chunk_need,
    input logic [HIT_LANES-1:0] i_chunk_class,
    input logic                 i_domain_end,
    // Units reserved by the list writer for the steps in its pipeline
    input logic [RESERVE_WIDTH-1:0] i_reserve,
    // Releases of ended domains by the renderer
    input logic                 i_release_valid,
    // Symbolic pool unit, held for the whole run
    input logic [UNIT_BITS-1:0] i_sym_unit
);

  localparam int unsigned END_DEPTH = 4;
  localparam int unsigned END_COUNT_WIDTH = $clog2(END_DEPTH + 1);

  typedef logic [UNIT_BITS-1:0] small_unit_t;

  // First clock is in reset
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;
`else
  logic init_r;

  assign init_r = 1'b0;
`endif

  `FORMAL_ASSUME(as_init_reset, !init_r || !i_rst_n)

  // Hold the symbolic unit
  small_unit_t sym_unit_r;

  always_ff @(posedge i_clk) sym_unit_r <= i_sym_unit;

  `FORMAL_ASSUME(as_sym_held, !i_rst_n || i_sym_unit == sym_unit_r)

  // Allocator under test
  unit_t                  record_unit;
  chunk_t [HIT_LANES-1:0] chunk;
  unit_t                  bump;
  logic                   ok;
  logic                   waiting;
  unit_t                  release_end;

  bkn_list_writer_alloc u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_units        (unit_t'(UNITS)),
      .i_commit       (i_commit),
      .i_record_need  (i_record_need),
      .i_chunk_need   (i_chunk_need),
      .i_chunk_class  (i_chunk_class),
      .o_record_unit  (record_unit),
      .o_chunk        (chunk),
      .i_domain_end   (i_domain_end),
      .o_bump         (bump),
      .i_release_valid(i_release_valid),
      .i_release_end  (release_end),
      .i_reserve      (i_reserve),
      .i_need         ('0),
      // verilator lint_off PINCONNECTEMPTY
      // Admission of slices belongs to the list writer
      .o_room         (),
      // verilator lint_on PINCONNECTEMPTY
      .o_ok           (ok),
      .o_waiting      (waiting)
  );

  // -------------------------------------------------------------------------
  // List writer side: a pass starts, update steps run only with units free,
  // and a domain ends between steps

  logic started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) started_r <= 1'b0;
    else if (i_start) started_r <= 1'b1;
  end

  `FORMAL_ASSUME(as_start_reset, !i_start || i_rst_n)
  `FORMAL_ASSUME(as_idle_before_start,
                 started_r || (!i_commit && !i_domain_end && !i_release_valid))
  `FORMAL_ASSUME(as_step_room, !i_commit || ok)
  `FORMAL_ASSUME(as_step_reserved,
                 !i_commit || RESERVE_WIDTH'(i_record_need) + RESERVE_WIDTH'(i_chunk_need[0]) +
                     RESERVE_WIDTH'(i_chunk_need[1]) <= i_reserve)
  `FORMAL_ASSUME(as_record_in_step, !i_record_need || i_commit)
  `FORMAL_ASSUME(as_end_alone, !(i_domain_end && (i_commit || i_start)))
  `FORMAL_ASSUME(as_start_alone, !(i_start && (i_commit || i_release_valid)))

  // -------------------------------------------------------------------------
  // Renderer side: ended domains are given back in order, each once

  small_unit_t [END_DEPTH-1:0] ends_r;
  logic [END_COUNT_WIDTH-1:0] ends_count_r;
  small_unit_t release_ptr_r;
  logic release_take;

  assign release_take = i_release_valid && i_rst_n;
  assign release_end  = unit_t'(ends_r[0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      ends_count_r  <= '0;
      release_ptr_r <= '0;
    end else begin
      if (release_take) begin
        for (int entry = 0; entry < END_DEPTH - 1; entry++) ends_r[entry] <= ends_r[entry+1];
        release_ptr_r <= ends_r[0];
      end
      if (i_domain_end) ends_r[ends_count_r-END_COUNT_WIDTH'(release_take)] <= small_unit_t'(bump);
      ends_count_r <= ends_count_r + END_COUNT_WIDTH'(i_domain_end) - END_COUNT_WIDTH'(release_take);
    end
  end

  `FORMAL_ASSUME(as_release_ended, !i_release_valid || ends_count_r != '0)
  `FORMAL_ASSUME(as_ends_room, !i_domain_end || 32'(ends_count_r) < END_DEPTH)

  // -------------------------------------------------------------------------
  // Use of the symbolic unit since its last release

  logic record_out;
  logic [HIT_LANES-1:0] chunk_out;
  logic unit_record_r;
  logic [3:0] unit_chunks_r;
  logic unit_released;

  assign record_out = i_commit && i_record_need;

  always_comb begin
    for (int k = 0; k < HIT_LANES; k++) chunk_out[k] = i_commit && i_chunk_need[k];
  end

  // Ring distance from a base unit, with a power-of-two pool
  function automatic small_unit_t ring(small_unit_t unit, small_unit_t base);
    return unit - base;
  endfunction

  assign unit_released = release_take && ring(
      sym_unit_r, release_ptr_r
  ) < ring(
      ends_r[0], release_ptr_r
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || unit_released) begin
      unit_record_r <= 1'b0;
      unit_chunks_r <= '0;
    end else begin
      if (record_out && small_unit_t'(record_unit) == sym_unit_r) unit_record_r <= 1'b1;
      for (int k = 0; k < HIT_LANES; k++) begin
        if (chunk_out[k] && small_unit_t'(chunk[k] >> 2) == sym_unit_r)
          unit_chunks_r[chunk[k][1:0]] <= 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Properties: no unit or chunk is handed out twice before its release

  `FORMAL_ASSERT(
      a_record_unit_fresh,
      !i_rst_n || !record_out || small_unit_t'(record_unit) != sym_unit_r || (!unit_record_r && unit_chunks_r == '0))
  `FORMAL_ASSERT(a_record_in_pool, !i_rst_n || !record_out || record_unit < unit_t'(UNITS))

  for (genvar k = 0; k < HIT_LANES; k++) begin : g_chunk
    `FORMAL_ASSERT(a_chunk_fresh,
                   !i_rst_n || !chunk_out[k] || small_unit_t'(chunk[k] >> 2) != sym_unit_r ||
        (!unit_record_r && !unit_chunks_r[chunk[k][1:0]]))
    `FORMAL_ASSERT(
        a_chunk_not_record,
        !i_rst_n || !chunk_out[k] || !record_out || (chunk[k] >> 2) != chunk_t'(record_unit))
    `FORMAL_ASSERT(a_chunk_in_pool, !i_rst_n || !chunk_out[k] || chunk[k] < chunk_t'(4 * UNITS))
    `FORMAL_ASSERT(a_chunk_class, !i_rst_n || !chunk_out[k] || chunk[k][1] == i_chunk_class[k])
  end

  `FORMAL_ASSERT(a_chunks_apart, !i_rst_n || chunk_out != 2'b11 || chunk[0] != chunk[1])

  // -------------------------------------------------------------------------
  // Invariants of the allocator against the ring of units in use

  small_unit_t bump_unit;
  small_unit_t release_unit;
  small_unit_t in_use;
  small_unit_t domain_units;
  logic        sym_in_use;

  assign bump_unit    = small_unit_t'(u_alloc.fresh_r[0]);
  assign release_unit = small_unit_t'(u_alloc.release_ptr_r);
  assign in_use       = ring(bump_unit, release_unit);

  assign domain_units = small_unit_t'(u_alloc.domain_units_r);
  assign sym_in_use   = ring(sym_unit_r, release_unit) < in_use;

  // Units of the open domain lie just below the bump pointer
  small_unit_t domain_start;

  assign domain_start = bump_unit - domain_units;

  function automatic logic in_domain(small_unit_t unit);
    return ring(unit, domain_start) < domain_units;
  endfunction

  `FORMAL_ASSERT(
      h_pool,
      !i_rst_n || !started_r || (u_alloc.units_r == unit_t'(UNITS) && release_unit == release_ptr_r && u_alloc.release_ptr_r < unit_t'(UNITS) && u_alloc.fresh_r[0] < unit_t'(UNITS) && u_alloc.fresh_r[0] == unit_t'(bump_unit) && u_alloc.free_r == (UNIT_WIDTH + 1)'(UNITS) - (UNIT_WIDTH + 1)'(in_use) && u_alloc.free_r != '0 && u_alloc.domain_units_r <= (UNIT_WIDTH + 1)'(in_use) && ring(
      bump_unit, release_unit) >= domain_units))
  for (genvar j = 1; j < 4; j++) begin : g_fresh
    `FORMAL_ASSERT(h_fresh,
                   !i_rst_n || !started_r ||
        u_alloc.fresh_r[j] == unit_t'(small_unit_t'(bump_unit + small_unit_t'(j))))
  end
  `FORMAL_ASSERT(
      h_idle,
      !i_rst_n || started_r || (ends_count_r == '0 && !unit_record_r && unit_chunks_r == '0))
  `FORMAL_ASSERT(h_unused, !i_rst_n || sym_in_use || (!unit_record_r && unit_chunks_r == '0))

  // Domain ends waiting for release lie in order between the release pointer and the open domain
  for (genvar entry = 0; entry < END_DEPTH; entry++) begin : g_end
    `FORMAL_ASSERT(h_end, !i_rst_n || 32'(ends_count_r) <= entry || (ring(
                   ends_r[entry], release_unit) <= ring(bump_unit, release_unit
                   ) - domain_units && (entry == 0 || ring(ends_r[entry], release_unit) >= ring(
                   ends_r[entry==0?0 : entry-1], release_unit))))
  end
  `FORMAL_ASSERT(h_ends_count, !i_rst_n || 32'(ends_count_r) <= END_DEPTH)

  // Half units of each class and their spares belong to the open domain, with their unused chunks unused
  for (genvar c = 0; c < 2; c++) begin : g_class
    small_unit_t half_unit;
    small_unit_t spare_unit;

    assign half_unit  = small_unit_t'(u_alloc.half_unit_r[c]);
    assign spare_unit = small_unit_t'(u_alloc.spare_unit_r[c]);

    `FORMAL_ASSERT(h_half,
                   !i_rst_n || !started_r || u_alloc.half_left_r[c] == 2'd0 ||
        (u_alloc.half_left_r[c] == 2'd1 && u_alloc.half_unit_r[c] < unit_t'(UNITS) && in_domain(
                   half_unit
                   ) && (half_unit != sym_unit_r ||
                         (!unit_record_r && !unit_chunks_r[{1'(c), 1'b1}]))))
    `FORMAL_ASSERT(h_spare,
                   !i_rst_n || !started_r || !u_alloc.spare_valid_r[c] ||
        (u_alloc.spare_unit_r[c] < unit_t'(UNITS) && in_domain(
                   spare_unit
                   ) && (spare_unit != sym_unit_r || (
                         !unit_record_r && unit_chunks_r[{1'(c), 1'b1} : {1'(c), 1'b0}] == 2'b00))))
  end

  // A spare and a half of the same class are different units
  `FORMAL_ASSERT(
      h_spare_apart,
      !i_rst_n || !started_r || ((!u_alloc.spare_valid_r[0] || u_alloc.half_left_r[0] == '0 || u_alloc.spare_unit_r[0] != u_alloc.half_unit_r[0]) && (!u_alloc.spare_valid_r[1] || u_alloc.half_left_r[1] == '0 || u_alloc.spare_unit_r[1] != u_alloc.half_unit_r[1])))

  // Reachability of the interesting cases
  `FORMAL_COVER(
      c_unit_reused,
      i_rst_n && chunk_out[0] && small_unit_t'(chunk[0] >> 2) == sym_unit_r && u_alloc.release_ptr_r != '0 && ring(
      sym_unit_r, '0) < ring(release_unit, '0))
  `FORMAL_COVER(
      c_spare_taken,
      i_rst_n && chunk_out[1] && u_alloc.spare_valid_r[i_chunk_class[1]] && u_alloc.half_left_r[i_chunk_class[1]] == '0)

endmodule

`undef FORMAL_ASSERT
`undef FORMAL_ASSUME
`undef FORMAL_COVER
