// Store hold between passes

module bkn_tile_sched_hold
  import bkn_pkg::*;
#(
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic       [PASS_COPIES-1:0] i_rnd_valid,
    input  pass_t      [PASS_COPIES-1:0] i_rnd_pass,
    input  logic                         i_domain_fire,
    input  copy_t                        i_domain_copy,
    // Copy of each slot, written at allocation
    input  logic                         i_allocate,
    input  tile_slot_t                   i_allocate_slot,
    input  copy_t                        i_allocate_copy,
    // Finished slots from the order unit, and the same slots to the store
    input  logic                         i_slot_done_valid,
    input  tile_slot_t                   i_slot_done,
    output logic                         o_slot_done_valid,
    output tile_slot_t                   o_slot_done,
    // Copies whose loads and stores wait for the previous pass
    output logic       [PASS_COPIES-1:0] o_hold
);

  localparam int unsigned SLOT_WIDTH = $clog2(TILE_SLOT_COUNT);

  typedef logic [SLOT_WIDTH-1:0] slot_index_t;

  // Mark a pass whose first domain comes while the other copy's pass is open, until that pass
  // is stored. Domains come in pass order, so the other pass is the older one.
  logic [PASS_COPIES-1:0] opened_r;
  logic [PASS_COPIES-1:0] newer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_r <= '0;
      newer_r  <= '0;
    end else begin
      for (int copy = 0; copy < PASS_COPIES; copy++) begin
        if (!i_rnd_valid[copy]) opened_r[copy] <= 1'b0;
        else if (i_domain_fire && (i_domain_copy == copy_t'(copy))) opened_r[copy] <= 1'b1;
        if (i_domain_fire && (i_domain_copy == copy_t'(copy)) && !opened_r[copy]) begin
          newer_r[copy] <= opened_r[1-copy] && i_rnd_valid[1-copy];
        end else if (!i_rnd_valid[1-copy] || !i_rnd_valid[copy]) begin
          newer_r[copy] <= 1'b0;
        end
      end
    end
  end

  // Compare the target and depth regions of the two copies, one surface pair per clock, each
  // time a copy starts while the other is valid
  localparam int unsigned SURFACES = MAX_TARGETS + 1;
  localparam int unsigned PRODUCT_WIDTH = 24 + PIXEL_COORD_WIDTH + 1;

  typedef logic [$clog2(SURFACES)-1:0] surface_t;

  typedef struct packed {
    logic  used;
    addr_t base;
    logic [23:0] pitch;
  } region_t;

  // verilator lint_off UNUSEDSIGNAL
  // Only the surface fields of the pass are read
  function automatic region_t region_of(pass_t pass, surface_t surface);
    region_t region;
    if (32'(surface) < MAX_TARGETS) begin
      region.used  = (2'(surface) <= pass.desc.targets_m1);
      region.base  = pass.desc.target[surface[1:0]].base;
      region.pitch = pass.desc.target[surface[1:0]].pitch;
    end else begin
      region.used  = (pass.desc.depth_format != DEPTH_NONE);
      region.base  = pass.desc.depth_base;
      region.pitch = pass.desc.depth_pitch;
    end
    return region;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [PASS_COPIES-1:0] valid_r;
  logic [PASS_COPIES-1:0] valid_q_r;
  logic compare_r;
  logic compared_r;
  logic overlap_r;
  surface_t first_r;
  surface_t second_r;
  logic [2:0] stage_valid_r;
  logic stage_last_r;
  logic [1:0] stage_used_r;
  addr_t [1:0] stage_base_r;
  logic [1:0][PRODUCT_WIDTH-1:0] stage_size_r;
  addr_t [1:0] stage_end_r;
  logic [2:0] stage_done_r;
  region_t region_first;
  region_t region_second;
  logic compare_start;

  // Start the comparison from the registered valids, so that the hold and the slot done outputs
  // depend on flops only. A newer pass is marked one clock after its first domain at the
  // earliest, which is also when its compare start shows.
  assign compare_start = (valid_r == '1) && ((valid_r & ~valid_q_r) != '0);
  assign region_first = region_of(i_rnd_pass[0], first_r);
  assign region_second = region_of(i_rnd_pass[1], second_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      valid_q_r <= '0;
      compare_r <= 1'b0;
      compared_r <= 1'b0;
      overlap_r <= 1'b0;
      first_r <= '0;
      second_r <= '0;
      stage_valid_r <= '0;
      stage_done_r <= '0;
    end else begin
      valid_r   <= i_rnd_valid;
      valid_q_r <= valid_r;

      // Step the pair counters
      if (compare_start) begin
        compare_r  <= 1'b1;
        compared_r <= 1'b0;
        overlap_r  <= 1'b0;
        first_r    <= '0;
        second_r   <= '0;
      end else if (compare_r) begin
        if (32'(second_r) == SURFACES - 1) begin
          second_r <= '0;
          first_r  <= first_r + 1'b1;
          if (32'(first_r) == SURFACES - 1) compare_r <= 1'b0;
        end else begin
          second_r <= second_r + 1'b1;
        end
      end
      stage_valid_r <= {stage_valid_r[1:0], compare_r && !compare_start};
      stage_done_r <= {stage_done_r[1:0],
                       compare_r && !compare_start && (32'(first_r) == SURFACES - 1)
                       && (32'(second_r) == SURFACES - 1)};

      // Collect the result
      if (stage_valid_r[2] && !compare_start && stage_last_r) overlap_r <= 1'b1;
      if (stage_done_r[2] && !compare_start) compared_r <= 1'b1;
    end
  end

  // Size, end and overlap of the pair over three clocks
  always_ff @(posedge i_clk) begin
    stage_used_r[0] <= region_first.used && region_second.used;
    stage_base_r[0] <= region_first.base;
    stage_base_r[1] <= region_second.base;
    stage_size_r[0] <= PRODUCT_WIDTH'(region_first.pitch) * PRODUCT_WIDTH'(i_rnd_pass[0].desc.height);
    stage_size_r[1] <= PRODUCT_WIDTH'(region_second.pitch) * PRODUCT_WIDTH'(i_rnd_pass[1].desc.height);
    stage_used_r[1] <= stage_used_r[0];
    stage_end_r[0] <= stage_base_r[0] + addr_t'(stage_size_r[0]);
    stage_end_r[1] <= stage_base_r[1] + addr_t'(stage_size_r[1]);
    stage_last_r <= stage_used_r[1] && (stage_base_r[0] < stage_end_r[1])
        && (stage_base_r[1] < stage_end_r[0]);
  end

  // Hold the newer copy while the regions overlap or are still being compared
  always_comb begin
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      o_hold[copy] = newer_r[copy] && (overlap_r || !compared_r || compare_start);
    end
  end

  // Keep the copy of every slot
  copy_t [TILE_SLOT_COUNT-1:0] slot_copy_r;

  always_ff @(posedge i_clk) begin
    if (i_allocate) slot_copy_r[slot_index_t'(i_allocate_slot)] <= i_allocate_copy;
  end

  // Park finished slots of a held copy and release one per clock once the hold lifts
  logic [TILE_SLOT_COUNT-1:0] parked_r;
  logic [TILE_SLOT_COUNT-1:0] releasable;
  slot_index_t release_index;
  logic done_held;
  logic release_valid;

  assign done_held = i_slot_done_valid && o_hold[slot_copy_r[slot_index_t'(i_slot_done)]];

  always_comb begin
    for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
      releasable[slot] = parked_r[slot] && !o_hold[slot_copy_r[slot]];
    end
    release_index = slot_index_t'(lowest_slot(TILE_SLOTS'(releasable)));
    release_valid = (releasable != '0) && !(i_slot_done_valid && !done_held);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r <= '0;
    end else begin
      if (release_valid) parked_r[release_index] <= 1'b0;
      if (done_held) parked_r[slot_index_t'(i_slot_done)] <= 1'b1;
    end
  end

  // Pass a slot that is not held on through a register, so that no path runs from the order
  // unit to the store in one clock. The store settles one clock less for it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_slot_done_valid <= 1'b0;
    end else begin
      o_slot_done_valid <= (i_slot_done_valid && !done_held) || release_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_slot_done <= (i_slot_done_valid && !done_held) ? i_slot_done : tile_slot_t'(release_index);
  end

`ifdef BKN_ASSERT
  // A slot finishes once per allocation
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_done_valid |-> !parked_r[slot_index_t'(i_slot_done)]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_done_valid |-> 32'(i_slot_done) < TILE_SLOT_COUNT);

  // Only the newer of two passes in flight is held
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_hold[0] && o_hold[1]));
`endif

endmodule
