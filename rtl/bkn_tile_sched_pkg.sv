// Tile scheduler types

package bkn_tile_sched_pkg;

  // Place of a job in its domain and pass, sent beside the job
  typedef struct packed {
    logic domain_last;
    logic pass_last;
  } job_mark_t;

endpackage
