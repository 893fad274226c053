// Tile scheduler types

package bkn_tile_sched_pkg;

  // Tile headers in one 32-byte beat of a header area
  localparam int unsigned HEADER_LANES = 4;

  // Place of a job in its domain and pass, sent beside the job
  typedef struct packed {
    logic domain_last;
    logic pass_last;
  } job_mark_t;

endpackage
