// List writer pool allocator

module bkn_list_writer_alloc
  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Pass start
    input  logic                   i_start,
    input  unit_t                  i_units,
    // Allocation of one update step
    input  logic                   i_commit,
    input  logic                   i_record_need,
    input  logic   [HIT_LANES-1:0] i_chunk_need,
    input  logic   [HIT_LANES-1:0] i_chunk_class,
    output unit_t                  o_record_unit,
    output chunk_t [HIT_LANES-1:0] o_chunk,
    // Domain boundary
    input  logic                   i_domain_end,
    output unit_t                  o_bump,
    // Units given back by the renderer
    input  logic                   i_release_valid,
    input  unit_t                  i_release_end,
    // Units that the slices in the update pipeline and the next slice may take
    input  logic   [RESERVE_WIDTH-1:0] i_reserve,
    input  logic   [RESERVE_WIDTH-1:0] i_need,
    output logic                   o_room,
    // Status
    output logic                   o_ok,
    output logic                   o_waiting
);

  // One step takes at most a record unit and two chunk units. Keeping one
  // unit free at all times makes every ring distance unambiguous.
  localparam int unsigned STEP_UNITS = 3;
  localparam int unsigned FRESH = STEP_UNITS + 1;
  localparam int unsigned FREE_WIDTH = UNIT_WIDTH + 1;

  typedef logic [FREE_WIDTH-1:0] free_t;

  unit_t [FRESH-1:0] fresh_r, fresh_nxt;
  unit_t units_r;
  free_t free_r, free_nxt, domain_units_r, domain_units_nxt;
  unit_t release_ptr_r;

  // Each class fills its own half of a unit: class 0 the chunks with
  // address bit 8 clear, class 1 those with it set.
  unit_t [1:0] half_unit_r, half_unit_nxt;
  logic [1:0][1:0] half_left_r, half_left_nxt;
  logic [1:0] spare_valid_r, spare_valid_nxt;
  unit_t [1:0] spare_unit_r, spare_unit_nxt;

  logic [$clog2(FRESH)-1:0] taken;
  unit_t bump_nxt;
  free_t released;
  unit_t release_distance;

  function automatic unit_t wrap_add(unit_t base, logic [1:0] step, unit_t pool_units);
    logic [UNIT_WIDTH:0] sum;
    sum = {1'b0, base} + (UNIT_WIDTH + 1)'(step);
    if (sum >= {1'b0, pool_units}) sum = sum - {1'b0, pool_units};
    return sum[UNIT_WIDTH-1:0];
  endfunction

  // Hand out fresh units in order: record first, then lane 0, then lane 1
  always_comb begin
    logic c;
    taken           = '0;
    half_unit_nxt   = half_unit_r;
    half_left_nxt   = half_left_r;
    spare_valid_nxt = spare_valid_r;
    spare_unit_nxt  = spare_unit_r;
    o_record_unit   = fresh_r[0];
    o_chunk         = '0;
    if (i_record_need) taken = 1;
    for (int k = 0; k < HIT_LANES; k++) begin
      c = i_chunk_class[k];
      if (i_chunk_need[k]) begin
        if (half_left_nxt[c] == 2'd0) begin
          if (spare_valid_nxt[c]) begin
            half_unit_nxt[c]   = spare_unit_nxt[c];
            spare_valid_nxt[c] = 1'b0;
          end else begin
            half_unit_nxt[c] = fresh_r[taken];
            taken            = taken + 1'b1;
            if (!spare_valid_nxt[!c]) begin
              spare_valid_nxt[!c] = 1'b1;
              spare_unit_nxt[!c]  = half_unit_nxt[c];
            end
          end
          half_left_nxt[c] = 2'd2;
        end
        o_chunk[k]       = {half_unit_nxt[c], c, half_left_nxt[c] == 2'd1};
        half_left_nxt[c] = half_left_nxt[c] - 1'b1;
      end
    end
    if (i_domain_end) begin
      half_left_nxt   = '0;
      spare_valid_nxt = '0;
    end
  end

  // Measure a release as a ring distance
  always_comb begin
    release_distance = i_release_end - release_ptr_r;
    if (i_release_end < release_ptr_r) release_distance = release_distance + units_r;
    released = i_release_valid ? {1'b0, release_distance} : '0;
  end

  always_comb begin
    bump_nxt         = fresh_r[taken];
    free_nxt         = free_r + released;
    domain_units_nxt = domain_units_r;
    if (i_commit) begin
      free_nxt         = free_nxt - FREE_WIDTH'(taken);
      domain_units_nxt = domain_units_r + FREE_WIDTH'(taken);
    end else begin
      bump_nxt = fresh_r[0];
    end
    if (i_domain_end) domain_units_nxt = '0;
    for (int j = 0; j < FRESH; j++) fresh_nxt[j] = wrap_add(bump_nxt, 2'(j), units_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      units_r        <= '0;
      fresh_r        <= '0;
      free_r         <= '0;
      domain_units_r <= '0;
      release_ptr_r  <= '0;
      half_left_r    <= '0;
      spare_valid_r  <= '0;
    end else if (i_start) begin
      units_r <= i_units;
      for (int j = 0; j < FRESH; j++) fresh_r[j] <= unit_t'(j);
      free_r         <= {1'b0, i_units};
      domain_units_r <= '0;
      release_ptr_r  <= '0;
      half_left_r    <= '0;
      spare_valid_r  <= '0;
    end else begin
      fresh_r        <= fresh_nxt;
      free_r         <= free_nxt;
      domain_units_r <= domain_units_nxt;
      if (i_release_valid) release_ptr_r <= i_release_end;
      if (i_commit || i_domain_end) begin
        half_left_r   <= half_left_nxt;
        spare_valid_r <= spare_valid_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      half_unit_r  <= half_unit_nxt;
      spare_unit_r <= spare_unit_nxt;
    end
  end

  assign o_bump    = fresh_r[0];
  // Admit a slice only if every slice ahead of it and itself can take its most
  // units and still leave one free, so a step never waits for units once admitted
  assign o_ok      = free_r > FREE_WIDTH'(i_reserve);
  assign o_room    = free_r > FREE_WIDTH'(i_reserve) + FREE_WIDTH'(i_need);
  assign o_waiting = ({1'b0, units_r} - free_r) != domain_units_r;

`ifdef BKN_ASSERT
  // A domain ends only between update steps
  a_end_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_commit && i_domain_end));

  // An update step runs only with enough units free
  a_step_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit && !i_start |-> FREE_WIDTH'(taken) <= free_r);

  // A release never frees more than is in use
  a_release_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid && !i_start |-> released <= ({1'b0, units_r} - free_r));

  // One unit always stays free
  a_free_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) units_r != '0 |-> free_r != '0);

  // The fresh units follow the bump pointer around the ring
  a_fresh_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    units_r != '0 |-> fresh_r[0] < units_r && fresh_r[STEP_UNITS] < units_r);
`endif

endmodule
