// Tile slots of one kind

module bkn_tile_sched_slots
  import bkn_pkg::*;
  import bkn_tile_sched_pkg::*;
#(
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Layout of the next tile, and whether it is among the last of its layout before another
    input  logic                       i_tile_valid,
    input  slot_layout_t               i_layout,
    input  logic                       i_switch_ahead,
    input  logic                       i_few_left,
    output logic                       o_found,
    output tile_slot_t                 o_slot,
    input  logic                       i_allocate,
    input  logic                       i_free_valid,
    input  tile_slot_t                 i_free,
    output logic [TILE_SLOT_COUNT-1:0] o_used
);

  localparam int unsigned BANK_SLOTS = TILE_SLOT_COUNT / BANKS;
  localparam int unsigned BANK_INDEX_WIDTH = $clog2(BANK_SLOTS);
  localparam int unsigned SLOT_WIDTH = $clog2(TILE_SLOT_COUNT);

  typedef logic [BANK_SLOTS-1:0] bank_mask_t;

  // Slots of each layout in a bank: log2 of the slot count
  function automatic bank_mask_t layout_mask(slot_layout_t layout);
    bank_mask_t mask;
    for (int i = 0; i < BANK_SLOTS; i++) mask[i] = 32'(i) < (32'd1 << layout);
    return mask;
  endfunction

  bank_mask_t [BANKS-1:0] used_r;
  slot_layout_t [BANKS-1:0] layout_r;
  logic last_bank_r;
  logic drain_r;
  logic keep_bank_r;
  logic draining;
  logic keep_bank;

  // Steer the last tiles of a layout into one bank when a domain of another layout waits,
  // so that the other bank empties and the next pass can start while these tiles finish.
  assign draining  = i_tile_valid && i_switch_ahead && i_few_left;
  assign keep_bank = drain_r ? keep_bank_r : last_bank_r;

  bank_mask_t [BANKS-1:0] open_slots;
  logic [BANKS-1:0] bank_ok;
  logic bank;
  bank_mask_t pick;
  logic [BANK_INDEX_WIDTH-1:0] pick_index;

  // Take a slot only in a bank that is empty or already has the tile's layout
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      open_slots[b] = ~used_r[b] & layout_mask(i_layout);
      bank_ok[b]    = (used_r[b] == '0 || layout_r[b] == i_layout) && open_slots[b] != '0
          && !(draining && (b[0] != keep_bank));
    end
    bank = bank_ok[!last_bank_r] ? !last_bank_r : last_bank_r;
    o_found = bank_ok != '0;
    pick = open_slots[bank] & (~open_slots[bank] + 1'b1);
    pick_index = '0;
    for (int i = 0; i < BANK_SLOTS; i++) begin
      if (pick[i]) pick_index = pick_index | BANK_INDEX_WIDTH'(i);
    end
  end

  assign o_slot = tile_slot_t'({bank, pick_index});
  assign o_used = used_r;

  // Free bank and slot
  logic free_bank;
  logic [BANK_INDEX_WIDTH-1:0] free_index;

  assign free_bank  = i_free[SLOT_WIDTH-1];
  assign free_index = i_free[BANK_INDEX_WIDTH-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r      <= '0;
      layout_r    <= '0;
      last_bank_r <= 1'b1;
      drain_r     <= 1'b0;
      keep_bank_r <= 1'b0;
    end else begin
      drain_r <= draining;
      if (draining && !drain_r) keep_bank_r <= last_bank_r;
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < BANK_SLOTS; i++) begin
          if (i_free_valid && free_bank == b[0] && free_index == BANK_INDEX_WIDTH'(i))
            used_r[b][i] <= 1'b0;
          if (i_allocate && bank == b[0] && pick_index == BANK_INDEX_WIDTH'(i)) used_r[b][i] <= 1'b1;
        end
      end
      if (i_allocate) begin
        layout_r[bank] <= i_layout;
        last_bank_r    <= bank;
      end
    end
  end

`ifdef BKN_ASSERT
  // Only slots in use are freed, and only existing ones
  a_free_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> used_r[free_bank][free_index]);
  a_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> 32'(i_free) < TILE_SLOT_COUNT);

  // A slot is taken only when one is found
  a_allocate_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_allocate |-> o_found);

  // Every slot in use belongs to its bank's layout
  a_layout_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (used_r[0] & ~layout_mask(
      layout_r[0]
  )) == '0 && (used_r[1] & ~layout_mask(
      layout_r[1]
  )) == '0);
`endif

endmodule
