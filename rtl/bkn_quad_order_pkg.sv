// Quad order types

package bkn_quad_order_pkg;

  import bkn_pkg::*;

  // What a lane keeps of each quad in flight
  typedef struct packed {
    copy_t       copy;
    tile_slot_t  slot;
    quad_coord_t qx;
    quad_coord_t qy;
    quad_mask_t  mask;
    ticket_t     ticket;
    logic        parked;
    logic [1:0]  targets_m1;
    interval_t   interval;
    prim_slot_t  prim_slot;
    state_id_t   state_id;
    logic        front;
    logic        late;
    logic        may_discard;
  } order_entry_t;

  // A beat with its quad's fields, from intake or parking into the retire stage
  typedef struct packed {
    tag_t             tag;
    logic [1:0]       target;
    logic             last;
    interval_t        interval;
    quad_mask_t       mask;
    copy_t            copy;
    tile_slot_t       slot;
    quad_coord_t      qx;
    quad_coord_t      qy;
    ticket_t          ticket;
    logic             parked;
    logic [1:0]       targets_m1;
    prim_slot_t       prim_slot;
    state_id_t        state_id;
    logic             front;
    logic             late;
    logic [3:0][63:0] color;
    logic [3:0][31:0] depth;
    logic [3:0]       discard;
  } order_beat_t;

endpackage
