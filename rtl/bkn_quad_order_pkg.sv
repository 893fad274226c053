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
    logic        independent;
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

  // Tickets after the retire ticket that can retire ahead of it
  localparam int unsigned AHEAD_TICKETS = ORDER_WINDOW;

  typedef logic [AHEAD_TICKETS-1:0] ahead_t;

  // Retire state of a quad position: the retire ticket, the tickets after it that have retired
  // (bit i for ticket + 1 + i), and a dependent quad that waits for the ticket to reach it
  typedef struct packed {
    ticket_t ticket;
    ahead_t  ahead;
    logic    waiting;
    tag_t    waiter_tag;
    ticket_t waiter_ticket;
  } position_state_t;

  // A dependent quad whose predecessor had retired when it was issued, registered at its position
  typedef struct packed {
    tag_t    tag;
    ticket_t ticket;
  } detached_t;

  // Retire of a quad's last beat: in its turn the ticket passes it and the run of retired tickets
  // after it, otherwise its ticket is marked
  function automatic position_state_t retire_advance(position_state_t state, ticket_t ticket);
    position_state_t result;
    logic [$clog2(ORDER_WINDOW+1)-1:0] run;
    logic running;
    logic [$clog2(AHEAD_TICKETS)-1:0] offset;
    result = state;
    if (ticket == state.ticket) begin
      run = 1;
      running = 1'b1;
      for (int index = 0; index < AHEAD_TICKETS; index++) begin
        running = running && state.ahead[index];
        if (running) run = run + 1'b1;
      end
      result.ticket = state.ticket + ticket_t'(run);
      result.ahead = ahead_t'({1'b0, state.ahead} >> run);
    end else begin
      // Dispatch keeps every early retire inside the window
      offset = $bits(offset)'(ticket - state.ticket - 1'b1);
      result.ahead[offset] = 1'b1;
    end
    return result;
  endfunction

endpackage
