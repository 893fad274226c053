// Tile scheduler types

package bkn_tile_sched_pkg;

  // Tile headers in one 32-byte beat of a header area
  localparam int unsigned HEADER_LANES = 4;

  // Layout of a slot kind in a bank: log2 of its slots
  typedef logic [2:0] slot_layout_t;

  // Colour slots and depth-stencil slots are allocated apart
  localparam int unsigned SLOT_KINDS = 2;
  localparam int unsigned KIND_COLOR = 0;
  localparam int unsigned KIND_ZS = 1;

  // Place of a job in its domain and pass, sent beside the job
  typedef struct packed {
    logic domain_last;
    logic pass_last;
  } job_mark_t;

endpackage
