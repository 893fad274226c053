// Store hold between passes

module bkn_tile_sched_hold
  import bkn_pkg::*;
#(
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic       [PASS_COPIES-1:0] i_rnd_valid,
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

  assign o_hold = newer_r;

  // Keep the copy of every slot
  copy_t [TILE_SLOT_COUNT-1:0] slot_copy_r;

  always_ff @(posedge i_clk) begin
    if (i_allocate) slot_copy_r[slot_index_t'(i_allocate_slot)] <= i_allocate_copy;
  end

  // Park finished slots of a held copy and release one per clock once the hold lifts
  logic [TILE_SLOT_COUNT-1:0] parked_r;
  logic [TILE_SLOT_COUNT-1:0] releasable;
  logic [TILE_SLOT_COUNT-1:0] release_pick;
  slot_index_t release_index;
  logic done_held;
  logic release_valid;

  assign done_held = i_slot_done_valid && o_hold[slot_copy_r[slot_index_t'(i_slot_done)]];

  always_comb begin
    for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
      releasable[slot] = parked_r[slot] && !o_hold[slot_copy_r[slot]];
    end
    release_pick = releasable & (~releasable + 1'b1);
    release_index = '0;
    for (int slot = 0; slot < TILE_SLOT_COUNT; slot++) begin
      if (release_pick[slot]) release_index = release_index | slot_index_t'(slot);
    end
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

  // Pass a slot that is not held straight through
  assign o_slot_done_valid = (i_slot_done_valid && !done_held) || release_valid;
  assign o_slot_done = (i_slot_done_valid && !done_held) ? i_slot_done : tile_slot_t'(release_index);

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
