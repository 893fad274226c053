// Load, blend, tile buffer and store of whole tiles against a reference image

`timescale 1ns / 1ps

module tb_resolve_store;

  import bkn_pkg::*;
  import tb_blend_pkg::*;
  import tb_buffer_pkg::*;
  import bkn_tb_model_pkg::bkn_dpi_resolve;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int LATENCY = 5;
  localparam int PROGRESS_CYCLES = 20_000;

  logic     clk = 1'b0;
  logic     rst_n = 1'b0;
  longint   cycle = 0;
  string    seed_name;
  string    mode;
  int       passes_to_run;
  int       burst_samples;
  int       load_percent;
  int       load_beats = 0;
  bit       fp_samples;
  bit       segments;
  int       scratch_bytes = 0;
  int       scratch_waits = 0;
  int       fp_pixels = 0;
  int       errors = 0;
  tb_random random;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void report_error(string what);
    errors++;
    if (errors <= 20) $display("ERROR: [%0d] %s", cycle, what);
    if (errors >= 40) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
  endfunction

  // Devices under test and their connections
  logic          [PASS_COPIES-1:0]       rnd_valid = '0;
  pass_t         [PASS_COPIES-1:0]       rnd_pass = '0;
  logic                                  state_write_valid = 1'b0;
  state_write_t                          state_write = '0;
  logic          [      LANES-1:0]       beat_valid = '0;
  retire_beat_t  [      LANES-1:0]       beat = '0;
  logic                                  prep_valid = 1'b0;
  logic                                  prep_ready;
  tile_job_t                             prep = '0;
  logic                                  store_job_valid = 1'b0;
  logic                                  store_job_ready;
  tile_job_t                             store_job = '0;
  logic                                  store_end_valid = 1'b0;
  copy_t                                 store_end = '0;
  logic                                  slot_done_valid = 1'b0;
  tile_slot_t                            slot_done = '0;
  logic                                  slot_free_valid;
  tile_slot_t                            slot_free;
  logic                                  pass_stored_valid;
  copy_t                                 pass_stored;
  logic          [ TILE_SLOTS-1:0]       slot_ready;
  tile_job_t                             scratch_query;
  logic                                  scratch_wait;
  logic                                  clear_valid;
  tile_slot_t                            clear_slot;
  tile_slot_t                            clear_zs_slot;
  copy_t                                 clear_copy;

  logic          [STORE_CHANNELS-1:0]       store_req_valid;
  logic          [STORE_CHANNELS-1:0]       store_req_ready = '0;
  mem_wreq_t     [STORE_CHANNELS-1:0]       store_req;
  logic          [STORE_CHANNELS-1:0]       store_data_valid;
  logic          [STORE_CHANNELS-1:0]       store_data_ready = '0;
  mem_wdata_t    [STORE_CHANNELS-1:0]       store_data;
  logic                                  store_ack_valid = 1'b0;
  logic          [            7:0]       store_ack_tag = '0;
  logic                                  load_req_valid;
  logic                                  load_req_ready = 1'b0;
  mem_req_t                              load_req;
  logic                                  load_data_valid = 1'b0;
  bit                                    load_data_held = 1'b0;
  logic                                  load_data_ready;
  mem_rdata_t                            load_data = '0;

  logic          [      LANES-1:0]       color_rd_en;
  color_addr_t   [      LANES-1:0]       color_rd_addr;
  ram_word_t     [      LANES-1:0]       color_rd_data;
  logic          [      LANES-1:0]       color_wr_en;
  color_addr_t   [      LANES-1:0]       color_wr_addr;
  ram_word_t     [      LANES-1:0]       color_wr_data;
  logic          [      LANES-1:0][31:0] color_wr_mask;
  logic          [      LANES-1:0]       zs_depth_rd_en = '0;
  logic          [      LANES-1:0]       zs_depth_rd_grant;
  depth_addr_t   [      LANES-1:0]       zs_depth_rd_addr = '0;
  ram_word_t     [      LANES-1:0]       zs_depth_rd_data;
  logic          [      LANES-1:0]       zs_depth_wr_en = '0;
  depth_addr_t   [      LANES-1:0]       zs_depth_wr_addr = '0;
  ram_word_t     [      LANES-1:0]       zs_depth_wr_data = '0;
  logic          [      LANES-1:0][31:0] zs_depth_wr_mask = '0;
  logic          [      LANES-1:0]       zs_stencil_rd_en = '0;
  logic          [      LANES-1:0]       zs_stencil_rd_grant;
  stencil_addr_t [      LANES-1:0]       zs_stencil_rd_addr = '0;
  ram_word_t     [      LANES-1:0]       zs_stencil_rd_data;
  logic          [      LANES-1:0]       zs_stencil_wr_en = '0;
  stencil_addr_t [      LANES-1:0]       zs_stencil_wr_addr = '0;
  ram_word_t     [      LANES-1:0]       zs_stencil_wr_data = '0;
  logic          [      LANES-1:0][31:0] zs_stencil_wr_mask = '0;
  logic          [      LANES-1:0]       store_color_rd_en;
  logic          [      LANES-1:0]       store_color_rd_grant;
  color_addr_t   [      LANES-1:0]       store_color_rd_addr;
  ram_word_t     [      LANES-1:0]       store_color_rd_data;
  logic          [      LANES-1:0]       store_color2_rd_en;
  logic          [      LANES-1:0]       store_color2_rd_grant;
  color_addr_t   [      LANES-1:0]       store_color2_rd_addr;
  ram_word_t     [      LANES-1:0]       store_color2_rd_data;
  logic          [      LANES-1:0]       store_depth_rd_en;
  logic          [      LANES-1:0]       store_depth_rd_grant;
  depth_addr_t   [      LANES-1:0]       store_depth_rd_addr;
  ram_word_t     [      LANES-1:0]       store_depth_rd_data;
  logic          [      LANES-1:0]       store_stencil_rd_en;
  logic          [      LANES-1:0]       store_stencil_rd_grant;
  stencil_addr_t [      LANES-1:0]       store_stencil_rd_addr;
  ram_word_t     [      LANES-1:0]       store_stencil_rd_data;
  logic          [      LANES-1:0]       load_color_wr_en;
  logic          [      LANES-1:0]       load_color_wr_grant;
  color_addr_t   [      LANES-1:0]       load_color_wr_addr;
  ram_word_t     [      LANES-1:0]       load_color_wr_data;
  logic          [      LANES-1:0][31:0] load_color_wr_mask;
  logic          [      LANES-1:0]       load_depth_wr_en;
  logic          [      LANES-1:0]       load_depth_wr_grant;
  depth_addr_t   [      LANES-1:0]       load_depth_wr_addr;
  ram_word_t     [      LANES-1:0]       load_depth_wr_data;
  logic          [      LANES-1:0][31:0] load_depth_wr_mask;
  logic          [      LANES-1:0]       load_stencil_wr_en;
  logic          [      LANES-1:0]       load_stencil_wr_grant;
  stencil_addr_t [      LANES-1:0]       load_stencil_wr_addr;
  ram_word_t     [      LANES-1:0]       load_stencil_wr_data;
  logic          [      LANES-1:0][31:0] load_stencil_wr_mask;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_blend
    bkn_blend u_blend (
        .i_clk              (clk),
        .i_rst_n            (rst_n),
        .i_retire_beat_valid(beat_valid[lane]),
        .i_retire_beat      (beat[lane]),
        .i_survivors        ('1),
        .i_rnd_valid        (rnd_valid),
        .i_rnd_pass         (rnd_pass),
        .i_state_write_valid(state_write_valid),
        .i_state_write      (state_write),
        .o_color_rd_en      (color_rd_en[lane]),
        .o_color_rd_addr    (color_rd_addr[lane]),
        .i_color_rd_data    (color_rd_data[lane]),
        .o_color_wr_en      (color_wr_en[lane]),
        .o_color_wr_addr    (color_wr_addr[lane]),
        .o_color_wr_data    (color_wr_data[lane]),
        .o_color_wr_mask    (color_wr_mask[lane])
    );
  end

  bkn_tile_buffer u_buffer (
      .i_clk                   (clk),
      .i_rst_n                 (rst_n),
      .i_rnd_valid             (rnd_valid),
      .i_rnd_pass              (rnd_pass),
      .i_color_rd_en           (color_rd_en),
      .i_color_rd_addr         (color_rd_addr),
      .o_color_rd_data         (color_rd_data),
      .i_color_wr_en           (color_wr_en),
      .i_color_wr_addr         (color_wr_addr),
      .i_color_wr_data         (color_wr_data),
      .i_color_wr_mask         (color_wr_mask),
      .i_zs_depth_rd_en        (zs_depth_rd_en),
      .o_zs_depth_rd_grant     (zs_depth_rd_grant),
      .i_zs_depth_rd_addr      (zs_depth_rd_addr),
      .o_zs_depth_rd_data      (zs_depth_rd_data),
      .i_zs_depth_wr_en        (zs_depth_wr_en),
      .i_zs_depth_wr_addr      (zs_depth_wr_addr),
      .i_zs_depth_wr_data      (zs_depth_wr_data),
      .i_zs_depth_wr_mask      (zs_depth_wr_mask),
      .i_zs_stencil_rd_en      (zs_stencil_rd_en),
      .o_zs_stencil_rd_grant   (zs_stencil_rd_grant),
      .i_zs_stencil_rd_addr    (zs_stencil_rd_addr),
      .o_zs_stencil_rd_data    (zs_stencil_rd_data),
      .i_zs_stencil_wr_en      (zs_stencil_wr_en),
      .i_zs_stencil_wr_addr    (zs_stencil_wr_addr),
      .i_zs_stencil_wr_data    (zs_stencil_wr_data),
      .i_zs_stencil_wr_mask    (zs_stencil_wr_mask),
      .i_store_color_rd_en     (store_color_rd_en),
      .o_store_color_rd_grant  (store_color_rd_grant),
      .i_store_color_rd_addr   (store_color_rd_addr),
      .o_store_color_rd_data   (store_color_rd_data),
      .i_store_color2_rd_en    (store_color2_rd_en),
      .o_store_color2_rd_grant (store_color2_rd_grant),
      .i_store_color2_rd_addr  (store_color2_rd_addr),
      .o_store_color2_rd_data  (store_color2_rd_data),
      .i_store_depth_rd_en     (store_depth_rd_en),
      .o_store_depth_rd_grant  (store_depth_rd_grant),
      .i_store_depth_rd_addr   (store_depth_rd_addr),
      .o_store_depth_rd_data   (store_depth_rd_data),
      .i_store_stencil_rd_en   (store_stencil_rd_en),
      .o_store_stencil_rd_grant(store_stencil_rd_grant),
      .i_store_stencil_rd_addr (store_stencil_rd_addr),
      .o_store_stencil_rd_data (store_stencil_rd_data),
      .i_load_color_wr_en      (load_color_wr_en),
      .o_load_color_wr_grant   (load_color_wr_grant),
      .i_load_color_wr_addr    (load_color_wr_addr),
      .i_load_color_wr_data    (load_color_wr_data),
      .i_load_color_wr_mask    (load_color_wr_mask),
      .i_load_depth_wr_en      (load_depth_wr_en),
      .o_load_depth_wr_grant   (load_depth_wr_grant),
      .i_load_depth_wr_addr    (load_depth_wr_addr),
      .i_load_depth_wr_data    (load_depth_wr_data),
      .i_load_depth_wr_mask    (load_depth_wr_mask),
      .i_load_stencil_wr_en    (load_stencil_wr_en),
      .o_load_stencil_wr_grant (load_stencil_wr_grant),
      .i_load_stencil_wr_addr  (load_stencil_wr_addr),
      .i_load_stencil_wr_data  (load_stencil_wr_data),
      .i_load_stencil_wr_mask  (load_stencil_wr_mask),
      .i_clear_valid           (clear_valid),
      .i_clear_slot            (clear_slot),
      .i_clear_zs_slot         (clear_zs_slot),
      .i_clear_copy            (clear_copy)
  );

  bkn_resolve_store u_store (
      .i_clk                   (clk),
      .i_rst_n                 (rst_n),
      .i_rnd_valid             (rnd_valid),
      .i_rnd_pass              (rnd_pass),
      .i_store_job_valid       (store_job_valid),
      .o_store_job_ready       (store_job_ready),
      .i_store_job             (store_job),
      .i_store_end_valid       (store_end_valid),
      .i_store_end             (store_end),
      .i_slot_done_valid       (slot_done_valid),
      .i_slot_done             (slot_done),
      .i_slot_ready            ('1),
      .o_slot_free_valid       (slot_free_valid),
      .o_slot_free             (slot_free),
      .o_pass_stored_valid     (pass_stored_valid),
      .o_pass_stored           (pass_stored),
      .o_store_wr_req_valid    (store_req_valid),
      .i_store_wr_req_ready    (store_req_ready),
      .o_store_wr_req          (store_req),
      .o_store_wr_data_valid   (store_data_valid),
      .i_store_wr_data_ready   (store_data_ready),
      .o_store_wr_data         (store_data),
      .i_store_wr_ack_valid    (store_ack_valid),
      .i_store_wr_ack_tag      (store_ack_tag),
      .o_store_color_rd_en     (store_color_rd_en),
      .i_store_color_rd_grant  (store_color_rd_grant),
      .o_store_color_rd_addr   (store_color_rd_addr),
      .i_store_color_rd_data   (store_color_rd_data),
      .o_store_color2_rd_en    (store_color2_rd_en),
      .i_store_color2_rd_grant (store_color2_rd_grant),
      .o_store_color2_rd_addr  (store_color2_rd_addr),
      .i_store_color2_rd_data  (store_color2_rd_data),
      .o_store_depth_rd_en     (store_depth_rd_en),
      .i_store_depth_rd_grant  (store_depth_rd_grant),
      .o_store_depth_rd_addr   (store_depth_rd_addr),
      .i_store_depth_rd_data   (store_depth_rd_data),
      .i_scratch_query         (scratch_query),
      .o_scratch_wait          (scratch_wait),
      .o_store_stencil_rd_en   (store_stencil_rd_en),
      .i_store_stencil_rd_grant(store_stencil_rd_grant),
      .o_store_stencil_rd_addr (store_stencil_rd_addr),
      .i_store_stencil_rd_data (store_stencil_rd_data)
  );

  bkn_tile_load u_load (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_rnd_valid            (rnd_valid),
      .i_rnd_pass             (rnd_pass),
      .i_prep_valid           (prep_valid),
      .o_prep_ready           (prep_ready),
      .i_prep                 (prep),
      .o_load_rd_req_valid    (load_req_valid),
      .i_load_rd_req_ready    (load_req_ready),
      .o_load_rd_req          (load_req),
      .i_load_rd_data_valid   (load_data_valid),
      .o_load_rd_data_ready   (load_data_ready),
      .i_load_rd_data         (load_data),
      .o_load_color_wr_en     (load_color_wr_en),
      .i_load_color_wr_grant  (load_color_wr_grant),
      .o_load_color_wr_addr   (load_color_wr_addr),
      .o_load_color_wr_data   (load_color_wr_data),
      .o_load_color_wr_mask   (load_color_wr_mask),
      .o_load_depth_wr_en     (load_depth_wr_en),
      .i_load_depth_wr_grant  (load_depth_wr_grant),
      .o_load_depth_wr_addr   (load_depth_wr_addr),
      .o_load_depth_wr_data   (load_depth_wr_data),
      .o_load_depth_wr_mask   (load_depth_wr_mask),
      .o_load_stencil_wr_en   (load_stencil_wr_en),
      .i_load_stencil_wr_grant(load_stencil_wr_grant),
      .o_load_stencil_wr_addr (load_stencil_wr_addr),
      .o_load_stencil_wr_data (load_stencil_wr_data),
      .o_load_stencil_wr_mask (load_stencil_wr_mask),
      .o_clear_valid          (clear_valid),
      .o_clear_slot           (clear_slot),
      .o_clear_zs_slot        (clear_zs_slot),
      .o_clear_copy           (clear_copy),
      .o_slot_ready           (slot_ready),
      .o_scratch_query        (scratch_query),
      .i_scratch_wait         (scratch_wait),
      .i_slot_free_valid      (slot_free_valid),
      .i_slot_free            (slot_free)
  );

  bit debug = 0;
  always @(posedge clk) begin
    if (debug && rst_n) begin
      if (prep_valid && prep_ready) $display("DBG %0d prep slot %0d", cycle, prep.slot);
      if (clear_valid)
        $display(
            "DBG %0d clear slot %0d surface_r %0d surfaces %b",
            cycle,
            clear_slot,
            u_load.surface_r,
            u_load.surfaces_r
        );
      if (u_load.generate_burst)
        $display(
            "DBG %0d gen surface %0d row %0d last %0d",
            cycle,
            u_load.surface_r,
            u_load.row_r,
            u_load.last_burst
        );
      if (u_load.record_pop)
        $display(
            "DBG %0d record pop last %0d slot %0d", cycle, u_load.record.last, u_load.record.slot
        );
      if (slot_free_valid) $display("DBG %0d slot free %0d", cycle, slot_free);
    end
  end

  // Memory: bytes never written read as a hash of their address
  byte unsigned memory  [longint];
  byte unsigned expected[longint];
  bit           written [longint];
  bit           granule_start [longint];
  int           granules_stored = 0;
  // Formats stored blocked: the four colour formats, then D24S8 and D32F_S8X24
  bit     [5:0] blocked_kinds = '0;
  int           granules_loaded = 0;

  function automatic byte unsigned memory_byte(longint addr);
    if (memory.exists(addr)) return memory[addr];
    return byte'((addr * 64'h9E37_79B9_7F4A_7C15) >> 29);
  endfunction

  // Memory timing
  int ready_percent = 75;
  int ack_delay_max = 30;
  int ack_delay_min = 0;
  int load_delay_max = 40;

  // Store channels: requests, then data in request order per channel, acknowledgements later
  typedef struct {
    longint addr;
    int     beats;
    int     tag;
  } write_burst_t;

  write_burst_t write_queue           [STORE_CHANNELS][$];
  int           write_beat            [STORE_CHANNELS];
  longint       ack_times             [          $];
  int           ack_tags              [          $];
  write_burst_t ack_bursts            [          $];
  int           outstanding           [PASS_COPIES];
  int           outstanding_worst = 0;
  int           bursts_of_copy        [PASS_COPIES];
  int           store_beats = 0;
  int           store_pixels = 0;
  int           requests_accepted = 0;
  int           busy_cycles = 0;

  // Load client: requests answered in order after a delay, one beat per clock at most
  typedef struct {
    longint addr;
    int     beats;
    longint due;
  } read_burst_t;

  read_burst_t read_queue             [$];
  int          read_beat = 0;

  function automatic int writes_queued();
    int count;
    count = 0;
    for (int channel = 0; channel < STORE_CHANNELS; channel++) count += write_queue[channel].size();
    return count;
  endfunction

  function automatic bit overlaps(longint a, int a_beats, longint b, int b_beats);
    return (a < b + 32 * b_beats) && (b < a + 32 * a_beats);
  endfunction

  // Tiles known from their store bursts, for the store start figures
  int          tile_of_row            [longint];
  longint      tile_done_cycle        [int];
  longint      tile_last_beat         [int];
  bit          tile_started           [int];
  longint      start_worst_done = 0;
  longint      start_worst_retire = 0;
  int          tiles_measured = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < STORE_CHANNELS; channel++) begin
        write_queue[channel] = {};
        write_beat[channel] = 0;
      end
      ack_times = {};
      ack_tags = {};
      ack_bursts = {};
      read_queue = {};
      read_beat = 0;
      for (int copy = 0; copy < PASS_COPIES; copy++) outstanding[copy] = 0;
    end else begin
      // Clocks in which some finished slot still has data to store
      if (u_store.storing_r != '0 || store_data_valid != '0 || (writes_queued() > 0)) busy_cycles++;
      for (int channel = 0; channel < STORE_CHANNELS; channel++) begin
        // Store requests
        if (store_req_valid[channel] && store_req_ready[channel]) begin
          write_burst_t burst;
          burst.addr  = longint'(store_req[channel].addr);
          burst.beats = int'(store_req[channel].beats_m1) + 1;
          burst.tag   = int'(store_req[channel].tag);
          if ((burst.addr % 256) + 32 * burst.beats > 256)
            report_error("store burst crosses 256 bytes");
          write_queue[channel].push_back(burst);
          if (granule_start.exists(burst.addr)) begin
            if (burst.beats != 8) report_error($sformatf("blocked store at %h in %0d beats", burst.addr, burst.beats));
            granules_stored++;
          end
          outstanding[burst.tag%PASS_COPIES]++;
          bursts_of_copy[burst.tag%PASS_COPIES]++;
          if (outstanding[burst.tag%PASS_COPIES] > outstanding_worst)
            outstanding_worst = outstanding[burst.tag%PASS_COPIES];
          requests_accepted++;
          // A row of more than four beats is written as two bursts, the second from beat 4
          if (!tile_of_row.exists(burst.addr) && tile_of_row.exists(burst.addr - 128))
            burst.addr = burst.addr - 128;
          if (tile_of_row.exists(burst.addr)) begin
            int tile;
            tile = tile_of_row[burst.addr];
            if (!tile_started.exists(tile)) begin
              tile_started[tile] = 1;
              if (debug && tile_done_cycle.exists(tile)) begin
                $display("DBG tile %0d last beat %0d done %0d first request %0d", tile,
                         tile_last_beat[tile], tile_done_cycle[tile], cycle);
              end
              if (tile_done_cycle.exists(tile)) begin
                if (cycle - tile_done_cycle[tile] > start_worst_done)
                  start_worst_done = cycle - tile_done_cycle[tile];
                if (cycle - tile_last_beat[tile] > start_worst_retire)
                  start_worst_retire = cycle - tile_last_beat[tile];
                tiles_measured++;
              end
            end
          end else begin
            report_error($sformatf("store burst at %h starts no row of a stored tile", burst.addr));
          end
        end
        // Store data
        if (store_data_valid[channel] && store_data_ready[channel]) begin
          if (write_queue[channel].size() == 0) begin
            report_error("store data without a request");
          end else begin
            longint base;
            base = write_queue[channel][0].addr + 32 * write_beat[channel];
            for (int index = 0; index < 32; index++) begin
              if (store_data[channel].strb[index]) begin
                memory[base+index] = store_data[channel].data[8*index+:8];
                if (written.exists(base + index))
                  report_error($sformatf("byte %h stored twice", base + index));
                written[base+index] = 1;
              end
            end
            store_beats++;
            store_pixels += $countones(store_data[channel].strb);
            write_beat[channel]++;
            if (store_data[channel].last != (write_beat[channel] == write_queue[channel][0].beats))
              report_error("store last flag misplaced");
            if (write_beat[channel] == write_queue[channel][0].beats) begin
              ack_times.push_back(cycle + 1 + longint'(ack_delay_min)
                                  + longint'(random.below(ack_delay_max)));
              ack_tags.push_back(write_queue[channel][0].tag);
              ack_bursts.push_back(write_queue[channel][0]);
              void'(write_queue[channel].pop_front());
              write_beat[channel] = 0;
            end
          end
        end
      end
      // Load requests and data
      if (load_req_valid && load_req_ready) begin
        read_burst_t burst;
        burst.addr  = longint'(load_req.addr);
        burst.beats = int'(load_req.beats_m1) + 1;
        burst.due   = cycle + 3 + longint'(random.below(load_delay_max));
        if ((burst.addr % 256) + 32 * burst.beats > 256)
          report_error($sformatf(
                       "load burst at %h of %0d beats crosses 256 bytes", burst.addr, burst.beats));
        read_queue.push_back(burst);
        if (in_blocked_surface(burst.addr)) begin
          if ((burst.beats != 8) || (burst.addr % 256 != 0))
            report_error($sformatf("blocked load at %h in %0d beats", burst.addr, burst.beats));
          granules_loaded++;
        end
        // A load never overlaps a store that is not yet acknowledged
        foreach (write_queue[channel, index]) begin
          if (overlaps(burst.addr, burst.beats, write_queue[channel][index].addr,
                       write_queue[channel][index].beats))
            report_error($sformatf("load at %h issued before the store at %h was written",
                                   burst.addr, write_queue[channel][index].addr));
        end
        foreach (ack_bursts[index]) begin
          if (overlaps(burst.addr, burst.beats, ack_bursts[index].addr, ack_bursts[index].beats))
            report_error($sformatf("load at %h issued before the store at %h was acknowledged",
                                   burst.addr, ack_bursts[index].addr));
        end
      end
      if (u_load.job_valid_r && u_load.job_r.loaded && scratch_wait) scratch_waits++;
      load_data_held = load_data_valid && !load_data_ready;
      if (load_data_valid && load_data_ready) begin
        load_beats++;
        read_beat++;
        if (read_beat == read_queue[0].beats) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end
      end
    end
  end

  // Make early depth reads in random clocks, so that the depth and stencil reads of one D32F
  // store beat are granted in different clocks
  int       zs_read_percent;
  tb_random zs_random;
  tb_random channel_random;
  tb_random layout_random;
  int       blocked_percent;

  always @(negedge clk) begin
    if (zs_read_percent > 0) begin
      for (int lane = 0; lane < LANES; lane++) begin
        zs_depth_rd_en[lane] <= rst_n && zs_random.chance(zs_read_percent);
        zs_depth_rd_addr[lane] <= depth_addr_t'(zs_random.next());
      end
    end
  end

  // Drive the memory side at the falling edge
  always @(negedge clk) begin
    // The second channel draws from its own generator, so the scenes stay those of one channel
    store_req_ready[0]  <= rst_n && random.chance(ready_percent);
    store_data_ready[0] <= rst_n && random.chance(ready_percent);
    for (int channel = 1; channel < STORE_CHANNELS; channel++) begin
      store_req_ready[channel]  <= rst_n && channel_random.chance(ready_percent);
      store_data_ready[channel] <= rst_n && channel_random.chance(ready_percent);
    end
    store_ack_valid  <= 1'b0;
    if (rst_n && (ack_times.size() > 0)) begin
      // Acknowledge any due burst, oldest first
      if (ack_times[0] <= cycle) begin
        store_ack_valid <= 1'b1;
        store_ack_tag   <= 8'(ack_tags[0]);
        outstanding[ack_tags[0]%PASS_COPIES]--;
        void'(ack_times.pop_front());
        void'(ack_tags.pop_front());
        void'(ack_bursts.pop_front());
      end
    end
    load_req_ready  <= rst_n && random.chance(ready_percent);
    // Keep a beat that was not taken, as the memory port does
    if (!(rst_n && load_data_held)) load_data_valid <= 1'b0;
    if (rst_n && !load_data_held && (read_queue.size() > 0) && (read_queue[0].due <= cycle)
        && random.chance(ready_percent)) begin
      longint base;
      base = read_queue[0].addr + 32 * read_beat;
      load_data_valid <= 1'b1;
      for (int index = 0; index < 32; index++)
      load_data.data[8*index+:8] <= memory_byte(base + index);
      load_data.last  <= (read_beat + 1 == read_queue[0].beats);
      load_data.error <= 1'b0;
    end
  end

  // Reference image of the tile buffer, word by word per kind and lane
  localparam int COLOR = 0;
  localparam int DEPTH = 1;
  localparam int STENCIL = 2;

  ram_word_t image[3][LANES][COLOR_LANE_WORDS];
  layout_t   layout[PASS_COPIES];
  state_t    states[PASS_COPIES][STATES];

  function automatic int quad_index(int copy, int x, int y);
    int column;
    int row;
    column = x / 4;
    row = y / 4;
    return row * (layout[copy].tile_width / 4) + column;
  endfunction

  function automatic int lane_of(int x, int y);
    return ((x / 2) % 2) + 2 * ((y / 2) % 2);
  endfunction

  // Byte of a sample of a tile pixel in its lane's RAM
  function automatic int sample_byte(int kind, int copy, int slot, int target, int x, int y,
                                     int sample);
    int quad;
    int item;
    int samples;
    quad = quad_index(copy, x, y);
    samples = layout[copy].samples;
    item = ((y % 2) * 2 + (x % 2)) * samples + sample;
    case (kind)
      COLOR: begin
        return ((slot / 16) * 512 + (slot % 16) * layout[copy].slot_words + layout[copy].region_base[target]) * 32
            + quad * layout[copy].quad_bytes[target] + item * bytes_of(layout[copy].format[target]);
      end
      DEPTH:
      return ((slot / 16) * 128 + (slot % 16) * (128 / layout[copy].slots)) * 32 + quad * 16 * samples + item * 4;
      default:
      return ((slot / 16) * 32 + (slot % 16) * (32 / layout[copy].slots)) * 32 + quad * 4 * samples + item;
    endcase
  endfunction

  function automatic logic [63:0] read_sample(int kind, int lane, int position, int bytes);
    logic [63:0] value;
    value = '0;
    for (int index = 0; index < bytes; index++) begin
      value[8*index+:8] = image[kind][lane][(position+index)/32][8*((position+index)%32)+:8];
    end
    return value;
  endfunction

  function automatic void write_sample(int kind, int lane, int position, int bytes,
                                       logic [63:0] value);
    for (int index = 0; index < bytes; index++) begin
      image[kind][lane][(position+index)/32][8*((position+index)%32)+:8] = value[8*index+:8];
    end
  endfunction

  // Memory address of a pixel of a surface (targets 0-3, depth 4)
  function automatic bit surface_is_blocked(int copy, int surface);
    if (surface == 4) return rnd_pass[copy].desc.depth_layout == LAYOUT_BLOCKED;
    return rnd_pass[copy].desc.target[surface].layout == LAYOUT_BLOCKED;
  endfunction

  function automatic int surface_bytes(int copy, int surface);
    if (surface == 4) return (rnd_pass[copy].desc.depth_format == DEPTH_D32F_S8) ? 8 : 4;
    return bytes_of(rnd_pass[copy].desc.target[surface].format);
  endfunction

  // Whether an address lies in a blocked target or depth buffer of a live copy
  function automatic bit in_blocked_surface(longint addr);
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      if (!rnd_valid[copy]) continue;
      for (int surface = 0; surface < 5; surface++) begin
        longint base;
        longint pitch;
        if ((surface < 4) && (surface >= layout[copy].targets)) continue;
        if ((surface == 4) && (rnd_pass[copy].desc.depth_format == DEPTH_NONE)) continue;
        if (!surface_is_blocked(copy, surface)) continue;
        base = (surface == 4) ? longint'(rnd_pass[copy].desc.depth_base)
            : longint'(rnd_pass[copy].desc.target[surface].base);
        pitch = (surface == 4) ? longint'(rnd_pass[copy].desc.depth_pitch)
            : longint'(rnd_pass[copy].desc.target[surface].pitch);
        if ((addr >= base) && (addr < base + 16 * pitch * ((longint'(rnd_pass[copy].desc.height) + 15) / 16)))
          return 1;
      end
    end
    return 0;
  endfunction

  // A blocked surface holds 16x16-pixel blocks in raster order, each block's pixels in row-major
  // order, and a row of blocks takes 16 pitches
  function automatic longint pixel_addr(int copy, int surface, int x_abs, int y_abs);
    pass_t  pass;
    longint base;
    longint pitch;
    longint bytes;
    pass = rnd_pass[copy];
    base = (surface == 4) ? longint'(pass.desc.depth_base) : longint'(pass.desc.target[surface].base);
    pitch = (surface == 4) ? longint'(pass.desc.depth_pitch) : longint'(pass.desc.target[surface].pitch);
    bytes = longint'(surface_bytes(copy, surface));
    if (surface_is_blocked(copy, surface)) begin
      return base + longint'(y_abs / 16) * 16 * pitch + longint'(x_abs / 16) * 256 * bytes
          + longint'(y_abs % 16) * 16 * bytes + longint'(x_abs % 16) * bytes;
    end
    return base + longint'(y_abs) * pitch + longint'(x_abs) * bytes;
  endfunction

  // Scratch address of one sample of a tile pixel: the tile's area, the surface, then sample rows
  function automatic longint scratch_addr(int copy, int tile, int surface, int sample, int x, int y);
    pass_t pass;
    int bytes;
    longint offset;
    pass = rnd_pass[copy];
    offset = 0;
    if (surface == 4) begin
      offset = color_footprint(pass);
      bytes = (pass.desc.depth_format == DEPTH_D32F_S8) ? 8 : 4;
    end else begin
      for (int target = 0; target < surface; target++)
        offset += layout[copy].tile_width * layout[copy].tile_height * layout[copy].samples
            * bytes_of(layout[copy].format[target]);
      bytes = bytes_of(layout[copy].format[surface]);
    end
    return longint'(pass.desc.scratch_base) + longint'(tile) * longint'(pass.derived.scratch_tile_stride)
        + offset + longint'(((sample * layout[copy].tile_height + y) * layout[copy].tile_width + x) * bytes);
  endfunction

  // Prepare a slot: the clear value everywhere, then loaded pixels on every sample
  function automatic void prepare_image(int copy, int slot, int tile_x, int tile_y, bit loaded,
                                       int tile);
    pass_t pass;
    pass = rnd_pass[copy];
    for (int y = 0; y < layout[copy].tile_height; y++) begin
      for (int x = 0; x < layout[copy].tile_width; x++) begin
        int lane;
        int x_abs;
        int y_abs;
        bit in_area;
        lane = lane_of(x, y);
        x_abs = tile_x * layout[copy].tile_width + x;
        y_abs = tile_y * layout[copy].tile_height + y;
        in_area = (x_abs < int'(pass.desc.width)) && (y_abs < int'(pass.desc.height));
        for (int sample = 0; sample < layout[copy].samples; sample ++) begin
          for (int target = 0; target < layout[copy].targets; target++) begin
            int bytes;
            logic [63:0] value;
            bytes = bytes_of(layout[copy].format[target]);
            value = pass.desc.target[target].clear;
            if (in_area && loaded) begin
              // Take what the earlier segment stored
              longint addr;
              addr = scratch_addr(copy, tile, target, sample, x, y);
              if (!expected.exists(addr))
                report_error($sformatf("tile %0d ready before its scratch store", tile));
              for (int index = 0; index < bytes; index++) value[8*index+:8] = expected[addr+index];
            end else if (in_area && pass.desc.target[target].load) begin
              for (int index = 0; index < bytes; index++)
              value[8*index+:8] = memory_byte(pixel_addr(copy, target, x_abs, y_abs) + index);
            end
            write_sample(COLOR, lane, sample_byte(COLOR, copy, slot, target, x, y, sample), bytes,
                         value);
          end
          if (pass.desc.depth_format != DEPTH_NONE) begin
            logic [63:0] value;
            if (pass.desc.depth_format == DEPTH_D32F_S8)
              value = {24'd0, pass.desc.stencil_clear, clamp_depth(pass.desc.depth_clear)};
            else value = {32'd0, pass.desc.stencil_clear, depth_d24(pass.desc.depth_clear)};
            if (in_area && loaded) begin
              longint addr;
              addr = scratch_addr(copy, tile, 4, sample, x, y);
              if (!expected.exists(addr))
                report_error($sformatf("tile %0d ready before its scratch store", tile));
              value = '0;
              for (int index = 0; index < ((pass.desc.depth_format == DEPTH_D32F_S8) ? 8 : 4); index++)
              value[8*index+:8] = expected[addr+index];
            end else if (in_area && pass.desc.depth_load) begin
              for (int index = 0; index < 8; index++)
              value[8*index+:8] = memory_byte(pixel_addr(copy, 4, x_abs, y_abs) + index);
              if (pass.desc.depth_format == DEPTH_D24S8) value[63:32] = '0;
            end
            write_sample(DEPTH, lane, sample_byte(DEPTH, copy, slot, 0, x, y, sample), 4, value);
            if (pass.desc.depth_format == DEPTH_D32F_S8) begin
              write_sample(STENCIL, lane, sample_byte(STENCIL, copy, slot, 0, x, y, sample), 1,
                           value[39:32]);
            end
          end
        end
      end
    end
    // Words of the slot outside every pixel keep reading as the clear value
  endfunction

  function automatic bit is_unorm_format(color_format_e format);
    return (format == FORMAT_RGBA8) || (format == FORMAT_RGB10A2);
  endfunction

  // Expected scratch of a tile: every sample of every target and of depth-stencil, unresolved
  function automatic void expect_scratch(int copy, int slot, int tile_x, int tile_y, int tile,
                                         int tile_index);
    pass_t pass;
    pass = rnd_pass[copy];
    for (int surface = 0; surface < 5; surface++) begin
      if ((surface < 4) && (surface >= layout[copy].targets)) continue;
      if ((surface == 4) && (pass.desc.depth_format == DEPTH_NONE)) continue;
      for (int sample = 0; sample < layout[copy].samples; sample++) begin
        for (int y = 0; y < layout[copy].tile_height; y++) begin
          if (tile_y * layout[copy].tile_height + y >= int'(pass.desc.height)) continue;
          tile_of_row[scratch_addr(copy, tile_index, surface, sample, 0, y)] = tile;
          for (int x = 0; x < layout[copy].tile_width; x++) begin
            int lane;
            int bytes;
            logic [63:0] value;
            if (tile_x * layout[copy].tile_width + x >= int'(pass.desc.width)) continue;
            lane = lane_of(x, y);
            if (surface == 4) begin
              value = {32'd0, read_sample(DEPTH, lane, sample_byte(DEPTH, copy, slot, 0, x, y, sample), 4)};
              bytes = 4;
              if (pass.desc.depth_format == DEPTH_D32F_S8) begin
                value[39:32] = read_sample(STENCIL, lane,
                                           sample_byte(STENCIL, copy, slot, 0, x, y, sample), 1);
                bytes = 8;
              end
            end else begin
              bytes = bytes_of(layout[copy].format[surface]);
              value = read_sample(COLOR, lane,
                                  sample_byte(COLOR, copy, slot, surface, x, y, sample), bytes);
            end
            for (int index = 0; index < bytes; index++) begin
              expected[scratch_addr(copy, tile_index, surface, sample, x, y)+index] = value[8*index+:8];
            end
            scratch_bytes += bytes;
          end
        end
      end
    end
  endfunction

  // Expected memory of a stored tile: resolved targets and sample 0 of depth
  function automatic void expect_store(int copy, int slot, int tile_x, int tile_y, int tile,
                                      bit scratch, int tile_index);
    pass_t pass;
    pass = rnd_pass[copy];
    if (scratch) begin
      expect_scratch(copy, slot, tile_x, tile_y, tile, tile_index);
      return;
    end
    for (int surface = 0; surface < 5; surface++) begin
      bit stored;
      if (surface < 4)
        stored = (surface < layout[copy].targets) && !pass.desc.target[surface].discard;
      else stored = (pass.desc.depth_format != DEPTH_NONE) && !pass.desc.depth_discard;
      if (!stored) continue;
      for (int y = 0; y < layout[copy].tile_height; y++) begin
        int y_abs;
        y_abs = tile_y * layout[copy].tile_height + y;
        if (y_abs >= int'(pass.desc.height)) continue;
        if (!surface_is_blocked(copy, surface)) begin
          tile_of_row[pixel_addr(copy, surface, tile_x*layout[copy].tile_width, y_abs)] = tile;
        end else if (y % (256 / 16 / surface_bytes(copy, surface)) == 0) begin
          // One granule per block column: 256 bytes of whole block rows
          for (int x = 0; x < layout[copy].tile_width; x += 16) begin
            longint addr;
            if (tile_x * layout[copy].tile_width + x >= int'(pass.desc.width)) continue;
            addr = pixel_addr(copy, surface, tile_x * layout[copy].tile_width + x, y_abs);
            tile_of_row[addr] = tile;
            granule_start[addr] = 1;
            blocked_kinds[(surface == 4) ? 3 + int'(pass.desc.depth_format)
                          : int'(layout[copy].format[surface])] = 1;
          end
        end
        for (int x = 0; x < layout[copy].tile_width; x++) begin
          int x_abs;
          int lane;
          int bytes;
          logic [63:0] value;
          x_abs = tile_x * layout[copy].tile_width + x;
          if (x_abs >= int'(pass.desc.width)) continue;
          lane = lane_of(x, y);
          if (surface == 4) begin
            value = {
              32'd0, read_sample(DEPTH, lane, sample_byte(DEPTH, copy, slot, 0, x, y, 0), 4)
            };
            bytes = 4;
            if (pass.desc.depth_format == DEPTH_D32F_S8) begin
              value[39:32] =
                  read_sample(STENCIL, lane, sample_byte(STENCIL, copy, slot, 0, x, y, 0), 1);
              bytes = 8;
            end
          end else begin
            color_format_e format;
            format = layout[copy].format[surface];
            bytes = bytes_of(format);
            value =
                read_sample(COLOR, lane, sample_byte(COLOR, copy, slot, surface, x, y, 0), bytes);
            if ((layout[copy].samples > 1) && !is_unorm_format(format)) begin
              // Floating-point averages come from the reference model
              bit [255:0] samples;
              bit [ 63:0] average;
              samples = '0;
              for (int sample = 0; sample < layout[copy].samples; sample++) begin
                samples[64*sample+:64] = read_sample(
                    COLOR, lane, sample_byte(COLOR, copy, slot, surface, x, y, sample), bytes);
              end
              bkn_dpi_resolve(int'(format), layout[copy].samples, samples, average);
              value = average;
              fp_pixels++;
            end else if (layout[copy].samples > 1) begin
              // UNORM channels are averaged with rounding half up
              int widths[4];
              int shifts[4];
              widths = (format == FORMAT_RGBA8) ? '{8, 8, 8, 8} : '{10, 10, 10, 2};
              shifts = (format == FORMAT_RGBA8) ? '{0, 8, 16, 24} : '{0, 10, 20, 30};
              value  = '0;
              for (int channel = 0; channel < 4; channel++) begin
                int sum;
                sum = 0;
                for (int sample = 0; sample < layout[copy].samples; sample ++) begin
                  logic [63:0] stored_sample;
                  stored_sample = read_sample(
                      COLOR, lane, sample_byte(COLOR, copy, slot, surface, x, y, sample), 4);
                  sum += int'((stored_sample >> shifts[channel]) & ((64'd1 << widths[channel]) - 1));
                end
                sum = (sum + layout[copy].samples / 2) / layout[copy].samples;
                value |= 64'(sum) << shifts[channel];
              end
            end
          end
          for (int index = 0; index < bytes; index++) begin
            expected[pixel_addr(copy, surface, x_abs, y_abs)+index] = value[8*index+:8];
          end
        end
      end
    end
  endfunction

  // Apply a retire beat to the reference image
  function automatic void expect_beat(retire_beat_t value, int tile_x, int tile_y);
    int copy;
    int x0;
    int y0;
    int lane;
    int bytes;
    blend_state_t blend;
    fp32_t constant[4];
    copy = int'(value.copy);
    x0 = 2 * int'(value.qx) - tile_x * layout[copy].tile_width;
    y0 = 2 * int'(value.qy) - tile_y * layout[copy].tile_height;
    lane = lane_of(x0, y0);
    bytes = bytes_of(layout[copy].format[value.target]);
    blend = states[copy][value.state_id].blend[value.target];
    for (int channel = 0; channel < 4; channel++)
    constant[channel] = states[copy][value.state_id].blend_constant[channel];
    if ((layout[copy].format[value.target] == FORMAT_R32F) ? !blend.write_mask[0] : (blend.write_mask == 0))
      return;
    for (int pixel = 0; pixel < 4; pixel++) begin
      for (int sample = 0; sample < layout[copy].samples; sample ++) begin
        int position;
        if (!value.mask[4*pixel+sample]) continue;
        position = sample_byte(
            COLOR,
            copy,
            int'(value.slot),
            int'(value.target),
            x0 + (pixel % 2),
            y0 + (pixel / 2),
            sample
        );
        write_sample(COLOR, lane, position, bytes, blend_sample(
                     layout[copy].format[value.target],
                     blend,
                     constant,
                     value.color[pixel],
                     read_sample(
                         COLOR, lane, position, bytes)
                     ));
      end
    end
  endfunction

  // Tiles in flight
  typedef enum {
    TILE_PREP,
    TILE_WAIT,
    TILE_BEATS,
    TILE_DONE,
    TILE_STORE
  } tile_phase_e;

  typedef struct {
    int           id;
    int           copy;
    int           slot;
    int           tile_x;
    int           tile_y;
    tile_phase_e  phase;
    retire_beat_t beats[LANES][$];
    longint       last_beat;
    bit           prep_sent;
    bit           job_sent;
    bit           scratch;
    int           index;
  } tile_t;

  tile_t  tiles             [         $];
  bit     slot_busy         [TILE_SLOTS];
  int     tiles_done = 0;
  int     beats_sent = 0;
  int     loads_checked = 0;
  int     zs_writes = 0;
  longint lane_free         [     LANES];
  longint position_last     [string];
  longint last_progress = 0;

  function automatic string position_key(retire_beat_t value);
    return $sformatf("%0d/%0d/%0d/%0d", value.slot, value.qx, value.qy, value.target);
  endfunction

  function automatic int words_of(retire_beat_t value);
    int size;
    size = layout[value.copy].quad_bytes[value.target];
    return (size <= 32) ? 1 : size / 32;
  endfunction

  // Quads of a tile, each as one beat per target in target order
  function automatic void make_beats(inout tile_t tile, input int quads);
    pass_t pass;
    pass = rnd_pass[tile.copy];
    for (int quad = 0; quad < quads; quad++) begin
      int qx_local;
      int qy_local;
      int lane;
      int state_id;
      quad_mask_t mask;
      qx_local = int'(random.below(layout[tile.copy].tile_width / 2));
      qy_local = int'(random.below(layout[tile.copy].tile_height / 2));
      lane = (qx_local % 2) + 2 * (qy_local % 2);
      state_id = int'(random.below(STATES));
      mask = '0;
      for (int pixel = 0; pixel < 4; pixel++) begin
        for (int sample = 0; sample < layout[tile.copy].samples; sample ++)
        mask[4*pixel+sample] = random.chance(80);
      end
      if (mask == 0) mask[0] = 1'b1;
      for (int target = 0; target < layout[tile.copy].targets; target++) begin
        retire_beat_t value;
        value = '0;
        value.copy = copy_t'(tile.copy);
        value.slot = tile_slot_t'(tile.slot);
        value.qx = quad_coord_t'(tile.tile_x * layout[tile.copy].tile_width / 2 + qx_local);
        value.qy = quad_coord_t'(tile.tile_y * layout[tile.copy].tile_height / 2 + qy_local);
        value.target = 2'(target);
        value.mask = mask;
        value.state_id = state_id_t'(state_id);
        for (int pixel = 0; pixel < 4; pixel++) begin
          if (layout[tile.copy].format[target] == FORMAT_R32F) begin
            value.color[pixel] = {random_f32(random), random_f32(random)};
          end else begin
            for (int channel = 0; channel < 4; channel++)
            value.color[pixel][16*channel+:16] = random_f16(random);
          end
        end
        tile.beats[lane].push_back(value);
      end
    end
  endfunction

  // Write random depth and stencil words of a prepared slot as the depth unit would
  function automatic void depth_write(int lane, input tile_t tile);
    pass_t pass;
    int words;
    int addr;
    ram_word_t data;
    logic [31:0] mask;
    pass = rnd_pass[tile.copy];
    if (pass.desc.depth_format == DEPTH_NONE) return;
    words = 128 / layout[tile.copy].slots;
    addr  = (tile.slot / 16) * 128 + (tile.slot % 16) * words + int'(random.below(words));
    for (int part = 0; part < 8; part++) data[32*part+:32] = 32'(random.next());
    mask = 32'(random.next());
    zs_depth_wr_en[lane] = 1'b1;
    zs_depth_wr_addr[lane] = depth_addr_t'(addr);
    zs_depth_wr_data[lane] = data;
    zs_depth_wr_mask[lane] = mask;
    for (int index = 0; index < 32; index++) begin
      if (mask[index]) image[DEPTH][lane][addr][8*index+:8] = data[8*index+:8];
    end
    if (pass.desc.depth_format == DEPTH_D32F_S8) begin
      words = 32 / layout[tile.copy].slots;
      addr = (tile.slot / 16) * 32 + (tile.slot % 16) * words + int'(random.below(words));
      mask = 32'(random.next());
      zs_stencil_wr_en[lane] = 1'b1;
      zs_stencil_wr_addr[lane] = stencil_addr_t'(addr);
      zs_stencil_wr_data[lane] = data;
      zs_stencil_wr_mask[lane] = mask;
      for (int index = 0; index < 32; index++) begin
        if (mask[index]) image[STENCIL][lane][addr][8*index+:8] = data[8*index+:8];
      end
    end
    zs_writes++;
  endfunction

  // Write every state of a copy, one record per clock
  task automatic write_states(int copy);
    for (int index = 0; index < STATES; index++) begin
      states[copy][index] = '0;
      for (int target = 0; target < 4; target++) begin
        states[copy][index].blend[target] =
            random_blend(random, layout[copy].format[target] != FORMAT_R32F);
      end
      for (int channel = 0; channel < 4; channel++)
      states[copy][index].blend_constant[channel] = random_f32(random);
      state_write_valid = 1'b1;
      state_write.bin_copy = 1'b0;
      state_write.copy = copy_t'(copy);
      state_write.index = state_id_t'(index);
      state_write.state = states[copy][index];
      @(negedge clk);
    end
    state_write_valid = 1'b0;
  endtask

  function automatic void make_pass(int copy, int number);
    pass_t pass;
    bit landing;
    bit mixed;
    landing = (mode == "landing") || (mode == "burst") || (mode == "reset");
    mixed = (mode == "mixed");
    pass = '0;
    pass.desc.tile_size = landing ? TILE_32X32 : tile_size_e'(random.below(3));
    pass.desc.samples = (landing || (number % 3 == 0)) ? SAMPLES_1 : samples_e'(random.below(3));
    if (mode == "burst") pass.desc.samples = samples_e'(burst_samples);
    pass.desc.targets_m1 = landing ? 2'd0 : 2'(random.below(4));
    pass.desc.depth_format = landing ? DEPTH_D24S8 : depth_format_e'(random.below(3));
    pass.desc.width = 13'((mode == "burst") ? 128 : random.range(40, 150));
    pass.desc.height = 13'((mode == "burst") ? 64 : random.range(30, 100));
    for (int target = 0; target < 4; target++) begin
      color_format_e format;
      format = landing ? FORMAT_RGBA8 : color_format_e'(random.below(4));
      // Seeds that predate FP resolve keep their UNORM targets at 2x and 4x
      if (!fp_samples && (pass.desc.samples != SAMPLES_1)
          && (format inside {FORMAT_RGBA16F, FORMAT_R32F})) begin
        format = random.chance(50) ? FORMAT_RGBA8 : FORMAT_RGB10A2;
      end
      if (fp_samples && (target == 0) && (mode == "burst")) format = FORMAT_RGBA16F;
      pass.desc.target[target].format = format;
      pass.desc.target[target].base = addr_t'(64'h10_0000_0000 + 64'h100_0000 * (4 * copy + target)
          + 64'h1_0000 * number);
      pass.desc.target[target].pitch =
          24'(256 * ((int'(pass.desc.width) * bytes_of(format) + 255) / 256 + random.range(0, 2)));
      pass.desc.target[target].load = random.chance(load_percent);
      pass.desc.target[target].discard = random.chance(mixed ? 20 : 0);
      pass.desc.target[target].clear = {32'(random.next()), 32'(random.next())};
    end
    while (color_footprint(pass) > 65536) pass.desc.targets_m1 = pass.desc.targets_m1 - 2'd1;
    // D32F_S8X24 takes eight bytes per sample, too many for the largest tiles at 4x
    if (slots_for(pass) == 0) pass.desc.depth_format = DEPTH_D24S8;
    // Layouts come from their own generator, so seeds without blocked surfaces keep their scenes
    for (int target = 0; target < 4; target++) begin
      pass.desc.target[target].layout = surface_layout_e'(layout_random.chance(blocked_percent));
    end
    pass.desc.depth_layout = surface_layout_e'(layout_random.chance(blocked_percent));
    pass.desc.depth_base = addr_t'(64'h20_0000_0000 + 64'h100_0000 * copy + 64'h1_0000 * number);
    pass.desc.depth_pitch =
        24'(256 * ((int'(pass.desc.width) * 8 + 255) / 256 + random.range(0, 2)));
    pass.desc.depth_load = random.chance(load_percent);
    pass.desc.depth_discard = random.chance(mixed ? 20 : 0);
    pass.desc.depth_clear = depth_value(int'(random.below(8)), 32'(random.next()));
    pass.desc.stencil_clear = 8'(random.next());
    if (mode == "burst") begin
      pass.desc.target[0].load = 1'b0;
      pass.desc.depth_load = 1'b0;
    end
    pass.derived.slots_per_bank = 5'(slots_for(pass));
    pass.derived.zs_slots_per_bank = pass.derived.slots_per_bank;
    pass.derived.tile_slot_stride = 17'(65536 / slots_for(pass));
    pass.derived.color_footprint = 17'(color_footprint(pass));
    pass.desc.scratch_base = addr_t'(64'h30_0000_0000 + 64'h100_0000 * copy + 64'h10_0000 * number);
    pass.derived.scratch_tile_stride =
        32'((color_footprint(pass) + depth_footprint(pass) + 255) / 256 * 256);
    rnd_pass[copy] = pass;
    layout[copy] = layout_of(pass);
    $display(
        "[resolve_store] pass %0d on copy %0d: %0dx%0d area, %0dx%0d tiles, %0d samples, %0d targets (%s %s %s %s), %s, %0d slots per bank, blocked %b%b%b%b depth %b",
        number, copy, pass.desc.width, pass.desc.height, layout[copy].tile_width,
        layout[copy].tile_height, layout[copy].samples, layout[copy].targets,
        layout[copy].format[0].name(), layout[copy].format[1].name(), layout[copy].format[2].name(),
        layout[copy].format[3].name(), pass.desc.depth_format.name(), layout[copy].slots,
        pass.desc.target[0].layout, pass.desc.target[1].layout, pass.desc.target[2].layout,
        pass.desc.target[3].layout, pass.desc.depth_layout);
  endfunction

  // Run one pass: prepare, render and store every tile, then wait for the pass to be stored
  task automatic run_pass(int copy, int number, int in_flight, int quads);
    pass_t pass;
    int tiles_x;
    int tiles_y;
    int next_tile;
    int total;
    int stored_seen;
    int beat_gap;
    bit hold_last;
    bit end_sent;
    bit prep_taken;
    pass = rnd_pass[copy];
    tiles_x = (int'(pass.desc.width) + layout[copy].tile_width - 1) / layout[copy].tile_width;
    tiles_y = (int'(pass.desc.height) + layout[copy].tile_height - 1) / layout[copy].tile_height;
    total = tiles_x * tiles_y * (segments ? 2 : 1);
    next_tile = 0;
    stored_seen = 0;
    end_sent = 0;
    beat_gap = (mode == "burst") ? 0 : 20;
    last_progress = cycle;
    while ((tiles.size() > 0) || (next_tile < total) || !stored_seen) begin
      if (cycle - last_progress > PROGRESS_CYCLES) begin
        foreach (tiles[index]) begin
          $display("[resolve_store] tile %0d slot %0d phase %s, %0d %0d %0d %0d beats left",
                   tiles[index].id, tiles[index].slot, tiles[index].phase.name(),
                   tiles[index].beats[0].size(), tiles[index].beats[1].size(),
                   tiles[index].beats[2].size(), tiles[index].beats[3].size());
        end
        $display(
            "[resolve_store] load: job %0d clear %0d surface %0d row %0d records %0d, %0d reads queued, ready %h",
            u_load.job_valid_r, u_load.clear_r, u_load.surface_r, u_load.row_r,
            u_load.record_count, read_queue.size(), slot_ready);
        $display("TEST FAILED: no progress for %0d clocks in pass %0d", PROGRESS_CYCLES, number);
        $fatal(1, "stalled");
      end
      // Open a tile when a slot of the pass layout is free, alternating banks
      store_job_valid = 1'b0;
      store_end_valid = 1'b0;
      slot_done_valid = 1'b0;
      beat_valid = '0;
      zs_depth_wr_en = '0;
      zs_stencil_wr_en = '0;
      if ((next_tile < total) && (tiles.size() < in_flight) && !prep_valid
          && !((mode == "burst") && (tiles.size() > 0) && (tiles[0].phase == TILE_STORE))) begin
        int slot;
        slot = -1;
        for (int index = 0; index < 2 * layout[copy].slots && slot < 0; index++) begin
          int candidate;
          candidate = (index % 2) * 16 + index / 2;
          if (!slot_busy[candidate]) slot = candidate;
        end
        if (slot >= 0) begin
          tile_t tile;
          tile.id = number * 10000 + next_tile;
          tile.copy = copy;
          tile.slot = slot;
          tile.index = next_tile % (tiles_x * tiles_y);
          tile.tile_x = tile.index % tiles_x;
          tile.tile_y = tile.index / tiles_x;
          tile.scratch = segments && (next_tile < tiles_x * tiles_y);
          tile.phase = TILE_WAIT;
          make_beats(tile, quads);
          slot_busy[slot] = 1;
          prep_valid = 1'b1;
          prep = '0;
          prep.copy = copy_t'(copy);
          prep.slot = tile_slot_t'(slot);
          prep.zs_slot = tile_slot_t'(slot);
          prep.tile = tile_index_t'(tile.index);
          prep.tile_x = TILE_COORD_WIDTH'(tile.tile_x);
          prep.tile_y = TILE_COORD_WIDTH'(tile.tile_y);
          prep.segment_final = !tile.scratch;
          prep.loaded = segments && !tile.scratch;
          store_job_valid = 1'b1;
          store_job = prep;
          // A tile loaded from scratch is prepared once it is ready, when its scratch is known
          if (!prep.loaded) prepare_image(copy, slot, tile.tile_x, tile.tile_y, 0, tile.index);
          tiles.push_back(tile);
          next_tile++;
        end
      end
      if ((next_tile == total) && !end_sent && !store_job_valid) begin
        store_end_valid = 1'b1;
        store_end = copy_t'(copy);
        end_sent = 1;
      end

      // In burst mode the last beat of every tile waits until all tiles are at their last beat
      hold_last = 0;
      if (mode == "burst") begin
        int waiting;
        waiting = 0;
        foreach (tiles[index]) begin
          int left;
          left = tiles[index].beats[0].size() + tiles[index].beats[1].size() + tiles[index].beats[2].size()
              + tiles[index].beats[3].size();
          if ((tiles[index].phase != TILE_BEATS) || (left > 1)) waiting++;
        end
        hold_last = (waiting > 0) || ((tiles.size() < in_flight) && (next_tile < total));
      end

      // Beats: each lane takes the first beat that keeps the spacing rules
      foreach (tiles[index]) begin
        if ((tiles[index].phase == TILE_WAIT) && slot_ready[tiles[index].slot]) begin
          tiles[index].phase = TILE_BEATS;
          if (segments && !tiles[index].scratch)
            prepare_image(copy, tiles[index].slot, tiles[index].tile_x, tiles[index].tile_y, 1,
                          tiles[index].index);
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (cycle < lane_free[lane]) continue;
        if (random.chance(beat_gap)) continue;
        foreach (tiles[index]) begin
          if ((tiles[index].phase == TILE_BEATS) && (tiles[index].beats[lane].size() > 0)) begin
            retire_beat_t value;
            string key;
            value = tiles[index].beats[lane][0];
            key   = position_key(value);
            if (hold_last && (tiles[index].beats[0].size() + tiles[index].beats[1].size()
                + tiles[index].beats[2].size() + tiles[index].beats[3].size() == 1))
              continue;
            if (position_last.exists(key) && (cycle - position_last[key] < LATENCY)) continue;
            void'(tiles[index].beats[lane].pop_front());
            beat_valid[lane] = 1'b1;
            beat[lane] = value;
            position_last[key] = cycle;
            lane_free[lane] = cycle + words_of(value);
            tiles[index].last_beat = cycle;
            expect_beat(value, tiles[index].tile_x, tiles[index].tile_y);
            beats_sent++;
            break;
          end
        end
        // The depth unit writes a prepared slot now and then
        if (!beat_valid[lane] && random.chance(10)) begin
          foreach (tiles[index]) begin
            if (tiles[index].phase == TILE_BEATS) begin
              depth_write(lane, tiles[index]);
              break;
            end
          end
        end
      end

      // A tile whose beats are all out is done two clocks after its last beat, one tile per clock
      foreach (tiles[index]) begin
        if ((tiles[index].phase == TILE_BEATS) && (tiles[index].beats[0].size() == 0)
            && (tiles[index].beats[1].size() == 0) && (tiles[index].beats[2].size() == 0)
            && (tiles[index].beats[3].size() == 0) && (cycle >= tiles[index].last_beat + 2)) begin
          tiles[index].phase = TILE_DONE;
        end
      end
      foreach (tiles[index]) begin
        if (tiles[index].phase == TILE_DONE) begin
          slot_done_valid = 1'b1;
          slot_done = tile_slot_t'(tiles[index].slot);
          tiles[index].phase = TILE_STORE;
          tile_done_cycle[tiles[index].id] = cycle;
          tile_last_beat[tiles[index].id] = tiles[index].last_beat;
          expect_store(copy, tiles[index].slot, tiles[index].tile_x, tiles[index].tile_y,
                       tiles[index].id, tiles[index].scratch, tiles[index].index);
          break;
        end
      end

      @(posedge clk);
      prep_taken = prep_valid && prep_ready;
      // Slots come back with slot_free, and the pass with pass_stored
      if (slot_free_valid) begin
        int found;
        found = -1;
        foreach (tiles[index])
        if ((tiles[index].slot == int'(slot_free)) && (tiles[index].phase == TILE_STORE))
          found = index;
        if (found < 0) begin
          report_error($sformatf("slot %0d freed without a stored tile", slot_free));
        end else begin
          slot_busy[tiles[found].slot] = 0;
          tiles.delete(found);
          last_progress = cycle;
          tiles_done++;
        end
      end
      if (pass_stored_valid) begin
        if (int'(pass_stored) != copy) report_error($sformatf("copy %0d stored", pass_stored));
        if (tiles.size() != 0) report_error("pass stored with tiles left");
        if (outstanding[copy] != 0)
          report_error($sformatf("pass stored with %0d bursts unacknowledged", outstanding[copy]));
        if (writes_queued() != 0) report_error("pass stored with bursts unwritten");
        stored_seen = 1;
      end
      @(negedge clk);
      if (prep_taken) prep_valid = 1'b0;
    end
    prep_valid = 1'b0;
    beat_valid = '0;
    zs_depth_wr_en = '0;
    zs_stencil_wr_en = '0;
  endtask

  // Compare memory with the reference after each pass
  function automatic void check_memory(int number);
    int bytes;
    bytes = 0;
    foreach (expected[addr]) begin
      bytes++;
      if (!written.exists(addr)) begin
        report_error($sformatf("pass %0d: byte %h never stored", number, addr));
      end else if (memory[addr] !== expected[addr]) begin
        report_error(
            $sformatf(
            "pass %0d: byte %h is %h, expected %h", number, addr, memory[addr], expected[addr]));
      end
    end
    foreach (written[addr]) begin
      if (!expected.exists(addr))
        report_error($sformatf("pass %0d: byte %h stored outside the tiles", number, addr));
    end
    $display("[resolve_store] pass %0d: %0d stored bytes checked", number, bytes);
    expected.delete();
    written.delete();
    granule_start.delete();
  endfunction

  initial begin
    int in_flight;
    int quads;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "resolve_store";
    if (!$value$plusargs("mode=%s", mode)) mode = "landing";
    if (!$value$plusargs("passes=%d", passes_to_run)) passes_to_run = 4;
    if (!$value$plusargs("samples_log2=%d", burst_samples)) burst_samples = 0;
    fp_samples = $test$plusargs("fp_samples");
    segments = $test$plusargs("segments");
    if (!$value$plusargs("load_percent=%d", load_percent))
      load_percent = (mode == "mixed") ? 50 : 30;
    random = new(seed_name);
    if (!$value$plusargs("zs_read_percent=%d", zs_read_percent)) zs_read_percent = 0;
    zs_random = new({seed_name, "_early_depth"});
    channel_random = new({seed_name, "_second_channel"});
    layout_random = new({seed_name, "_layouts"});
    if (!$value$plusargs("blocked_percent=%d", blocked_percent)) blocked_percent = 0;
    debug  = $test$plusargs("debug");
    $display("[resolve_store] seed %s, mode %s, %0d passes", seed_name, mode, passes_to_run);
    for (int lane = 0; lane < LANES; lane++) lane_free[lane] = 0;
    if (mode == "burst") begin
      ready_percent = 100;
      ack_delay_max = 5;
    end
    for (int copy = 0; copy < PASS_COPIES; copy++) bursts_of_copy[copy] = 0;
    if ($value$plusargs("ack_delay_min=%d", ack_delay_min))
      $display("[resolve_store] every acknowledgement held back for at least %0d clocks", ack_delay_min);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int number = 0; number < passes_to_run; number++) begin
      int copy;
      copy = number % PASS_COPIES;
      make_pass(copy, number);
      rnd_valid[copy] = 1'b1;
      write_states(copy);
      in_flight = (mode == "burst") ? ((2 * layout[copy].slots < 8) ? 2 * layout[copy].slots : 8)
          : int'(random.range(1, 12));
      quads = (mode == "burst") ? 300 : int'(random.range(20, 120));
      if ((mode == "reset") && (number == 1)) begin
        // Reset while the tiles of this pass are storing, then start again with a prep in the first clock
        fork
          run_pass(copy, number, in_flight, quads);
          begin
            wait ((requests_accepted > 20) && (tiles.size() >= 2));
            @(negedge clk);
          end
        join_any
        disable fork;
        $display("[resolve_store] reset at cycle %0d with %0d tiles in flight", cycle,
                 tiles.size());
        rst_n = 1'b0;
        prep_valid = 1'b0;
        beat_valid = '0;
        store_job_valid = 1'b0;
        slot_done_valid = 1'b0;
        zs_depth_wr_en = '0;
        zs_stencil_wr_en = '0;
        repeat (3) @(negedge clk);
        tiles = {};
        for (int slot = 0; slot < TILE_SLOTS; slot++) slot_busy[slot] = 0;
        position_last.delete();
        expected.delete();
        written.delete();
        rst_n = 1'b1;
        make_pass(copy, number + 100);
        run_pass(copy, number + 100, in_flight, quads);
        check_memory(number + 100);
        continue;
      end
      run_pass(copy, number, in_flight, quads);
      check_memory(number);
      rnd_valid[copy] = 1'b0;
    end

    $display("[resolve_store] %0d tiles stored, %0d beats blended, %0d depth unit writes",
             tiles_done, beats_sent, zs_writes);
    $display(
        "[resolve_store] store start: worst %0d clocks after slot_done, %0d after the last retire beat (%0d tiles)",
        start_worst_done, start_worst_retire, tiles_measured);
    if (busy_cycles > 0) begin
      $display(
          "[resolve_store] store output: %0d beats, %0d bytes in %0d clocks with stores pending, %0.2f pixels of 4 bytes per clock",
          store_beats, store_pixels, busy_cycles, real'(store_pixels) / 4.0 / real'(busy_cycles));
    end
    $display("[resolve_store] %0d load beats written to the tile buffer", load_beats);
    if (blocked_percent > 0) begin
      $display("[resolve_store] blocked surfaces: %0d granules stored, %0d granules loaded",
               granules_stored, granules_loaded);
      $display("[resolve_store] blocked RGBA8 %b, RGB10A2 %b, RGBA16F %b, R32F %b, D24S8 %b, D32F_S8X24 %b",
               blocked_kinds[0], blocked_kinds[1], blocked_kinds[2], blocked_kinds[3], blocked_kinds[4],
               blocked_kinds[5]);
      if (granules_stored == 0) report_error("no blocked granule was stored");
      if ($test$plusargs("blocked_every_format") && (blocked_kinds != '1))
        report_error("a format was never stored blocked");
      if ((load_percent > 0) && (granules_loaded == 0)) report_error("no blocked granule was loaded");
    end
    $display("[resolve_store] store bursts of copy 0 / 1: %0d / %0d, at most %0d of one copy unacknowledged",
             bursts_of_copy[0], bursts_of_copy[1], outstanding_worst);
    // Held responses must offer more bursts of each copy than a 7-bit count holds
    if ((ack_delay_min > 0) && ((bursts_of_copy[0] <= 127) || (bursts_of_copy[1] <= 127)))
      report_error("too few store bursts of one copy to pass a 7-bit count");
    if (segments) begin
      $display("[resolve_store] %0d scratch bytes stored and loaded back, loads waited %0d clocks for scratch stores",
               scratch_bytes, scratch_waits);
      if ((scratch_bytes == 0) || (scratch_waits == 0))
        report_error("no scratch store was loaded back while it was still in flight");
    end
    if (fp_samples) begin
      $display("[resolve_store] %0d floating-point pixels resolved and checked against the model",
               fp_pixels);
      if (fp_pixels == 0) report_error("no floating-point pixel was resolved");
    end
    if (tiles_done == 0) report_error("no tile stored");
    if ((load_percent > 0) && (mode != "burst") && (load_beats == 0))
      report_error("no load happened");
    // Held responses stop the store once a copy has its most bursts unacknowledged, which the
    // start figure excludes
    if ((mode == "burst") && (ack_delay_min == 0) && (start_worst_retire > 40)) begin
      bkn_tb_pkg::target_miss("store_start", $sformatf(
                              "a tile started its store %0d clocks after its last retire", start_worst_retire
                              ));
    end
    if (errors == 0) begin
      bkn_tb_pkg::finish_test();
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "failed");
    end
  end

endmodule
