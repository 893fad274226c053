// Tile scheduler

module bkn_tile_sched
  import bkn_pkg::*;
  import bkn_tile_sched_pkg::*;
#(
    parameter int unsigned TILE_SLOT_COUNT = TILE_SLOTS
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Rendering copies of the pass state
    input  logic       [PASS_COPIES-1:0] i_rnd_valid,
    input  pass_t      [PASS_COPIES-1:0] i_rnd_pass,
    // Completed domains from the list writer
    input  logic                         i_domain_valid,
    output logic                         o_domain_ready,
    input  domain_t                      i_domain,
    // The same domains, ahead of their jobs, to the list reader
    output logic                         o_reader_domain_valid,
    input  logic                         i_reader_domain_ready,
    output domain_t                      o_reader_domain,
    // Tiles to the list reader
    output logic                         o_job_valid,
    input  logic                         i_job_ready,
    output tile_job_t                    o_job,
    output job_mark_t                    o_job_mark,
    // Clear or load of each slot
    output logic                         o_prep_valid,
    input  logic                         i_prep_ready,
    output tile_job_t                    o_prep,
    // Store work of each slot, and the end of each pass copy's store jobs
    output logic                         o_store_job_valid,
    input  logic                         i_store_job_ready,
    output tile_job_t                    o_store_job,
    output logic                         o_store_end_valid,
    output copy_t                        o_store_end,
    // Slots given back after their store
    input  logic                         i_slot_free_valid,
    input  tile_slot_t                   i_slot_free,
    // Finished slots on their way from the order unit to the store
    input  logic                         i_slot_done_valid,
    input  tile_slot_t                   i_slot_done,
    output logic                         o_slot_done_valid,
    output tile_slot_t                   o_slot_done
);

  localparam int unsigned BANK_SLOTS = TILE_SLOT_COUNT / BANKS;
  localparam int unsigned BANK_INDEX_WIDTH = $clog2(BANK_SLOTS);
  localparam int unsigned SLOT_WIDTH = $clog2(TILE_SLOT_COUNT);

  if (TILE_SLOT_COUNT < 2 || TILE_SLOT_COUNT > TILE_SLOTS || (TILE_SLOT_COUNT & (TILE_SLOT_COUNT - 1)) != 0)
  begin : g_slot_check
    $error("bkn_tile_sched: TILE_SLOT_COUNT must be a power of two from 2 to TILE_SLOTS");
  end

  typedef logic [BANK_SLOTS-1:0] bank_mask_t;
  typedef logic [2:0] layout_t;
  typedef logic [TILE_COORD_WIDTH:0] row_t;

  // Tile on its way from the walk to slot allocation
  typedef struct packed {
    logic [TILE_COORD_WIDTH-1:0] x;
    logic [TILE_COORD_WIDTH-1:0] y;
    row_t                        width;
    copy_t                       copy;
    row_t                        domain;
    logic                        segment_final;
    logic                        loaded;
    logic                        domain_last;
    logic                        pass_last;
    layout_t                     layout;
  } walk_tile_t;

  typedef struct packed {
    tile_job_t job;
    job_mark_t mark;
  } marked_job_t;

  typedef struct packed {
    tile_job_t job;
    logic      pass_last;
  } store_entry_t;

  // Slots of each layout in a bank: log2 of the slot count
  function automatic bank_mask_t layout_mask(layout_t layout);
    bank_mask_t mask;
    for (int i = 0; i < BANK_SLOTS; i++) mask[i] = 32'(i) < (32'd1 << layout);
    return mask;
  endfunction

  function automatic layout_t layout_of(logic [4:0] slots_per_bank);
    layout_t layout;
    layout = '0;
    for (int i = 1; i <= 4; i++) begin
      if (slots_per_bank >= 5'(1 << i) && (1 << i) <= BANK_SLOTS) layout = layout_t'(i);
    end
    return layout;
  endfunction

  // -------------------------------------------------------------------------
  // Domain intake and walk setup

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_ROWS,
    SETUP_END,
    SETUP_COUNT,
    SETUP_WALK
  } setup_e;

  setup_e setup_r;
  copy_t  domain_copy_r;
  row_t   domain_index_r;
  logic domain_strip_r, domain_final_r;
  tile_order_e order_r;
  row_t tiles_x_r, tiles_y_r;
  logic [7:0] strip_rows_r;
  layout_t domain_layout_r;
  logic [PASS_COPIES-1:0] continuing_r;
  logic loaded_r;
  row_t row_first_r, row_end_r;
  logic walk_busy, walk_start;
  logic reader_push_ready;
  logic domain_fire;

  assign o_domain_ready = i_rst_n && setup_r == SETUP_IDLE && reader_push_ready && i_rnd_valid[i_domain.copy];
  assign domain_fire = i_domain_valid && o_domain_ready;
  assign walk_start = setup_r == SETUP_COUNT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r      <= SETUP_IDLE;
      continuing_r <= '0;
    end else begin
      case (setup_r)
        SETUP_IDLE: begin
          if (domain_fire) begin
            setup_r <= SETUP_ROWS;
            // Only a frame pass has segments, and every one after the first loads its tiles
            if (!i_domain.strip) continuing_r[i_domain.copy] <= !i_domain.final_segment;
          end
        end
        SETUP_ROWS:  setup_r <= SETUP_END;
        SETUP_END:   setup_r <= SETUP_COUNT;
        SETUP_COUNT: setup_r <= SETUP_WALK;
        default:     if (!walk_busy) setup_r <= SETUP_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    logic [8:0] strip_end;
    case (setup_r)
      SETUP_IDLE: begin
        if (domain_fire) begin
          domain_copy_r <= i_domain.copy;
          domain_index_r <= i_domain.index;
          domain_strip_r <= i_domain.strip;
          domain_final_r <= i_domain.final_segment;
          order_r <= i_rnd_pass[i_domain.copy].desc.tile_order;
          tiles_x_r <= i_rnd_pass[i_domain.copy].derived.tiles_x;
          tiles_y_r <= i_rnd_pass[i_domain.copy].derived.tiles_y;
          strip_rows_r <= i_rnd_pass[i_domain.copy].desc.strip_rows;
          domain_layout_r <= layout_of(i_rnd_pass[i_domain.copy].derived.slots_per_bank);
          loaded_r <= !i_domain.strip && continuing_r[i_domain.copy];
        end
      end
      SETUP_ROWS: begin
        // A strip's first row lies inside the grid, so the product fits a row number
        row_first_r <= domain_strip_r ? row_t'(domain_index_r * row_t'(strip_rows_r)) : '0;
      end
      SETUP_END: begin
        strip_end = 9'(row_first_r) + 9'(strip_rows_r);
        row_end_r <= (domain_strip_r && strip_end < 9'(tiles_y_r)) ? row_t'(strip_end) : tiles_y_r;
      end
      default: ;
    endcase
  end

  // Forward the domain to the list reader
  bkn_fifo #(
      .WIDTH($bits(domain_t)),
      .DEPTH(2)
  ) u_reader_domain (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(domain_fire),
      .o_push_ready(reader_push_ready),
      .i_push_data (i_domain),
      .o_pop_valid (o_reader_domain_valid),
      .i_pop_ready (i_reader_domain_ready),
      .o_pop_data  (o_reader_domain),
      // verilator lint_off PINCONNECTEMPTY
      // Ready alone paces this queue
      .o_count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // -------------------------------------------------------------------------
  // Walk

  logic walk_valid, walk_ready, walk_last;
  logic [TILE_COORD_WIDTH-1:0] walk_x, walk_y;
  logic [TILE_INDEX_WIDTH:0] walk_tiles;
  logic [TILE_INDEX_WIDTH:0] walk_left;

  // Tile count of the domain, taken by the walk at its start
  always_comb begin
    logic [TILE_COORD_WIDTH:0] rows;
    rows       = row_end_r - row_first_r;
    walk_tiles = (TILE_INDEX_WIDTH + 1)'(rows) * (TILE_INDEX_WIDTH + 1)'(tiles_x_r);
  end

  bkn_tile_sched_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (walk_start),
      .i_order     (order_r),
      .i_width     (tiles_x_r),
      .i_row_first (row_first_r),
      .i_row_end   (row_end_r),
      .i_strip_rows(strip_rows_r),
      .i_tiles     (walk_tiles),
      .o_busy      (walk_busy),
      .o_left      (walk_left),
      .o_tile_valid(walk_valid),
      .i_tile_ready(walk_ready),
      .o_tile_x    (walk_x),
      .o_tile_y    (walk_y),
      .o_tile_last (walk_last)
  );

  walk_tile_t walk_tile;

  always_comb begin
    walk_tile               = '0;
    walk_tile.x             = walk_x;
    walk_tile.y             = walk_y;
    walk_tile.width         = tiles_x_r;
    walk_tile.copy          = domain_copy_r;
    walk_tile.domain        = domain_index_r;
    walk_tile.segment_final = domain_strip_r || domain_final_r;
    walk_tile.loaded        = loaded_r;
    walk_tile.domain_last   = walk_last;
    walk_tile.pass_last     = walk_last && domain_final_r;
    walk_tile.layout        = domain_layout_r;
  end

  logic tile_valid, tile_pop;
  walk_tile_t tile;

  bkn_fifo #(
      .WIDTH($bits(walk_tile_t)),
      .DEPTH(2)
  ) u_tiles (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(walk_valid),
      .o_push_ready(walk_ready),
      .i_push_data (walk_tile),
      .o_pop_valid (tile_valid),
      .i_pop_ready (tile_pop),
      .o_pop_data  (tile),
      // verilator lint_off PINCONNECTEMPTY
      // Ready alone paces this queue
      .o_count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // -------------------------------------------------------------------------
  // Slot allocation

  bank_mask_t [BANKS-1:0] used_r;
  layout_t [BANKS-1:0] layout_r;
  logic last_bank_r;
  logic drain_r;
  logic keep_bank_r;
  logic switch_ahead;
  logic few_left;
  logic draining;
  logic keep_bank;
  layout_t pending_layout;

  // Steer the last tiles of a layout into one bank when a domain of another layout waits,
  // so that the other bank empties and the next pass can start while these tiles finish.
  assign pending_layout = layout_of(i_rnd_pass[i_domain.copy].derived.slots_per_bank);
  assign switch_ahead = (i_domain_valid && (pending_layout != tile.layout))
      || ((setup_r != SETUP_IDLE) && (domain_layout_r != tile.layout));
  assign few_left = (domain_layout_r != tile.layout)
      || (walk_left <= (TILE_INDEX_WIDTH + 1)'(1 << tile.layout));
  assign draining = tile_valid && switch_ahead && few_left;
  assign keep_bank = drain_r ? keep_bank_r : last_bank_r;

  bank_mask_t [BANKS-1:0] open_slots;
  logic [BANKS-1:0] bank_ok;
  logic bank;
  bank_mask_t pick;
  logic [BANK_INDEX_WIDTH-1:0] pick_index;
  logic slot_found;

  // A bank takes a new layout only once it is empty
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      open_slots[b] = ~used_r[b] & layout_mask(tile.layout);
      bank_ok[b]    = (used_r[b] == '0 || layout_r[b] == tile.layout) && open_slots[b] != '0
          && !(draining && (b[0] != keep_bank));
    end
    bank = bank_ok[!last_bank_r] ? !last_bank_r : last_bank_r;
    slot_found = bank_ok != '0;
    pick = open_slots[bank] & (~open_slots[bank] + 1'b1);
    pick_index = '0;
    for (int i = 0; i < BANK_SLOTS; i++) begin
      if (pick[i]) pick_index = pick_index | BANK_INDEX_WIDTH'(i);
    end
  end

  logic job_push_ready, prep_push_ready, store_push_ready;
  logic allocate;
  tile_slot_t slot;
  tile_job_t job;
  marked_job_t marked_job;
  store_entry_t store_entry;

  assign allocate = tile_valid && slot_found && job_push_ready && prep_push_ready && store_push_ready;
  assign tile_pop = allocate;
  assign slot = tile_slot_t'({bank, pick_index});

  always_comb begin
    job = '0;
    job.copy = tile.copy;
    job.slot = slot;
    job.tile = tile_index_t'(tile.y) * tile_index_t'(tile.width) + tile_index_t'(tile.x);
    job.tile_x = tile.x;
    job.tile_y = tile.y;
    job.domain = tile.domain;
    job.segment_final = tile.segment_final;
    job.loaded = tile.loaded;
    marked_job.job = job;
    marked_job.mark.domain_last = tile.domain_last;
    marked_job.mark.pass_last = tile.pass_last;
    store_entry.job = job;
    store_entry.pass_last = tile.pass_last;
  end

  // Free bank and slot of a store that is done
  logic free_bank;
  logic [BANK_INDEX_WIDTH-1:0] free_index;
  assign free_bank  = i_slot_free[SLOT_WIDTH-1];
  assign free_index = i_slot_free[BANK_INDEX_WIDTH-1:0];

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
          if (i_slot_free_valid && free_bank == b[0] && free_index == BANK_INDEX_WIDTH'(i))
            used_r[b][i] <= 1'b0;
          if (allocate && bank == b[0] && pick_index == BANK_INDEX_WIDTH'(i)) used_r[b][i] <= 1'b1;
        end
      end
      if (allocate) begin
        layout_r[bank] <= tile.layout;
        last_bank_r    <= bank;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Jobs out

  marked_job_t  job_out;
  store_entry_t store_out;

  bkn_fifo #(
      .WIDTH($bits(marked_job_t)),
      .DEPTH(2)
  ) u_job (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(allocate),
      .o_push_ready(job_push_ready),
      .i_push_data (marked_job),
      .o_pop_valid (o_job_valid),
      .i_pop_ready (i_job_ready),
      .o_pop_data  (job_out),
      // verilator lint_off PINCONNECTEMPTY
      // Ready alone paces this queue
      .o_count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign o_job      = job_out.job;
  assign o_job_mark = job_out.mark;

  // Hold loads and stores of a pass until the previous pass is stored when the two share a
  // target or depth region
  logic [PASS_COPIES-1:0] hold;
  logic prep_valid;
  logic prep_loads;
  logic prep_held;

  bkn_tile_sched_hold #(
      .TILE_SLOT_COUNT(TILE_SLOT_COUNT)
  ) u_hold (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rnd_valid      (i_rnd_valid),
      .i_rnd_pass       (i_rnd_pass),
      .i_domain_fire    (domain_fire),
      .i_domain_copy    (i_domain.copy),
      .i_allocate       (allocate),
      .i_allocate_slot  (slot),
      .i_allocate_copy  (tile.copy),
      .i_slot_done_valid(i_slot_done_valid),
      .i_slot_done      (i_slot_done),
      .o_slot_done_valid(o_slot_done_valid),
      .o_slot_done      (o_slot_done),
      .o_hold           (hold)
  );

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // Only the load actions of the pass are read here
    pass_t pass;
    // verilator lint_on UNUSEDSIGNAL
    pass = i_rnd_pass[o_prep.copy];
    prep_loads = o_prep.loaded
        || ((pass.desc.depth_format != DEPTH_NONE) && pass.desc.depth_load);
    for (int target = 0; target < MAX_TARGETS; target++) begin
      if ((2'(target) <= pass.desc.targets_m1) && pass.desc.target[target].load) prep_loads = 1'b1;
    end
  end

  assign prep_held = prep_loads && hold[o_prep.copy];
  assign o_prep_valid = prep_valid && !prep_held;

  bkn_fifo #(
      .WIDTH($bits(tile_job_t)),
      .DEPTH(2)
  ) u_prep (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(allocate),
      .o_push_ready(prep_push_ready),
      .i_push_data (job),
      .o_pop_valid (prep_valid),
      .i_pop_ready (i_prep_ready && !prep_held),
      .o_pop_data  (o_prep),
      // verilator lint_off PINCONNECTEMPTY
      // Ready alone paces this queue
      .o_count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  bkn_fifo #(
      .WIDTH($bits(store_entry_t)),
      .DEPTH(2)
  ) u_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(allocate),
      .o_push_ready(store_push_ready),
      .i_push_data (store_entry),
      .o_pop_valid (o_store_job_valid),
      .i_pop_ready (i_store_job_ready),
      .o_pop_data  (store_out),
      // verilator lint_off PINCONNECTEMPTY
      // Ready alone paces this queue
      .o_count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign o_store_job       = store_out.job;
  assign o_store_end_valid = o_store_job_valid && i_store_job_ready && store_out.pass_last;
  assign o_store_end       = store_out.job.copy;

`ifdef BKN_ASSERT
  // Domains arrive for live copies
  a_domain_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) domain_fire |-> i_rnd_valid[i_domain.copy]);

  // Only slots in use are freed, and only existing ones
  a_free_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_free_valid |-> used_r[free_bank][free_index]);
  a_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_free_valid |-> 32'(i_slot_free) < TILE_SLOT_COUNT);

  // Every slot in use belongs to its bank's layout
  a_layout_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (used_r[0] & ~layout_mask(
      layout_r[0]
  )) == '0 && (used_r[1] & ~layout_mask(
      layout_r[1]
  )) == '0);

  // Outputs hold until taken
  a_job_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      {o_job, o_job_mark}
  ));
  a_prep_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prep_valid && !i_prep_ready |=> o_prep_valid && $stable(
      o_prep
  ));
  a_store_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_store_job_valid && !i_store_job_ready |=> o_store_job_valid && $stable(
      o_store_job
  ));
  a_reader_domain_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reader_domain_valid && !i_reader_domain_ready |=> o_reader_domain_valid && $stable(
      o_reader_domain
  ));

  // A strip domain lies inside the grid
  a_strip_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup_r == SETUP_COUNT |-> row_first_r < row_end_r && row_end_r <= tiles_y_r);
`endif

endmodule
