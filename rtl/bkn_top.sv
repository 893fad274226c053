// Baikonur-TBR top level

module bkn_top
  import bkn_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,

    // APB4 registers
    input  logic                                i_psel,
    input  logic                                i_penable,
    input  logic                                i_pwrite,
    input  logic           [APB_ADDR_WIDTH-1:0] i_paddr,
    input  logic           [              31:0] i_pwdata,
    input  logic           [               3:0] i_pstrb,
    input  logic           [               2:0] i_pprot,
    output logic           [              31:0] o_prdata,
    output logic                                o_pready,
    output logic                                o_pslverr,
    output logic                                o_irq,

    // Triangle stream
    input  logic                                i_tri_tvalid,
    output logic                                o_tri_tready,
    input  logic           [TRI_TDATA_WIDTH-1:0] i_tri_tdata,
    input  logic           [TRI_TUSER_WIDTH-1:0] i_tri_tuser,
    input  logic                                i_tri_tlast,

    // AXI4 manager 0
    output logic                                o_m0_axi_awvalid,
    input  logic                                i_m0_axi_awready,
    output axi_id_t                             o_m0_axi_awid,
    output addr_t                               o_m0_axi_awaddr,
    output logic           [               7:0] o_m0_axi_awlen,
    output logic           [               2:0] o_m0_axi_awsize,
    output logic           [               1:0] o_m0_axi_awburst,
    output logic                                o_m0_axi_awlock,
    output logic           [               3:0] o_m0_axi_awcache,
    output logic           [               2:0] o_m0_axi_awprot,
    output logic           [               3:0] o_m0_axi_awqos,
    output logic                                o_m0_axi_wvalid,
    input  logic                                i_m0_axi_wready,
    output axi_data_t                           o_m0_axi_wdata,
    output axi_strb_t                           o_m0_axi_wstrb,
    output logic                                o_m0_axi_wlast,
    input  logic                                i_m0_axi_bvalid,
    output logic                                o_m0_axi_bready,
    input  axi_id_t                             i_m0_axi_bid,
    input  logic           [               1:0] i_m0_axi_bresp,
    output logic                                o_m0_axi_arvalid,
    input  logic                                i_m0_axi_arready,
    output axi_id_t                             o_m0_axi_arid,
    output addr_t                               o_m0_axi_araddr,
    output logic           [               7:0] o_m0_axi_arlen,
    output logic           [               2:0] o_m0_axi_arsize,
    output logic           [               1:0] o_m0_axi_arburst,
    output logic                                o_m0_axi_arlock,
    output logic           [               3:0] o_m0_axi_arcache,
    output logic           [               2:0] o_m0_axi_arprot,
    output logic           [               3:0] o_m0_axi_arqos,
    input  logic                                i_m0_axi_rvalid,
    output logic                                o_m0_axi_rready,
    input  axi_id_t                             i_m0_axi_rid,
    input  axi_data_t                           i_m0_axi_rdata,
    input  logic           [               1:0] i_m0_axi_rresp,
    input  logic                                i_m0_axi_rlast,

    // AXI4 manager 1
    output logic                                o_m1_axi_awvalid,
    input  logic                                i_m1_axi_awready,
    output axi_id_t                             o_m1_axi_awid,
    output addr_t                               o_m1_axi_awaddr,
    output logic           [               7:0] o_m1_axi_awlen,
    output logic           [               2:0] o_m1_axi_awsize,
    output logic           [               1:0] o_m1_axi_awburst,
    output logic                                o_m1_axi_awlock,
    output logic           [               3:0] o_m1_axi_awcache,
    output logic           [               2:0] o_m1_axi_awprot,
    output logic           [               3:0] o_m1_axi_awqos,
    output logic                                o_m1_axi_wvalid,
    input  logic                                i_m1_axi_wready,
    output axi_data_t                           o_m1_axi_wdata,
    output axi_strb_t                           o_m1_axi_wstrb,
    output logic                                o_m1_axi_wlast,
    input  logic                                i_m1_axi_bvalid,
    output logic                                o_m1_axi_bready,
    input  axi_id_t                             i_m1_axi_bid,
    input  logic           [               1:0] i_m1_axi_bresp,
    output logic                                o_m1_axi_arvalid,
    input  logic                                i_m1_axi_arready,
    output axi_id_t                             o_m1_axi_arid,
    output addr_t                               o_m1_axi_araddr,
    output logic           [               7:0] o_m1_axi_arlen,
    output logic           [               2:0] o_m1_axi_arsize,
    output logic           [               1:0] o_m1_axi_arburst,
    output logic                                o_m1_axi_arlock,
    output logic           [               3:0] o_m1_axi_arcache,
    output logic           [               2:0] o_m1_axi_arprot,
    output logic           [               3:0] o_m1_axi_arqos,
    input  logic                                i_m1_axi_rvalid,
    output logic                                o_m1_axi_rready,
    input  axi_id_t                             i_m1_axi_rid,
    input  axi_data_t                           i_m1_axi_rdata,
    input  logic           [               1:0] i_m1_axi_rresp,
    input  logic                                i_m1_axi_rlast,

    // Quad dispatch, primitive side channel and quad return
    output logic           [         LANES-1:0] o_quad_valid,
    input  logic           [         LANES-1:0] i_quad_ready,
    output quad_dispatch_t [         LANES-1:0] o_quad,
    output logic                                o_prim_valid,
    input  logic                                i_prim_ready,
    output prim_planes_t                        o_prim,
    input  logic           [         LANES-1:0] i_ret_valid,
    input  quad_return_t   [         LANES-1:0] i_ret
);

  localparam int unsigned WORD_BYTES = RAM_WORD_WIDTH / 8;
  localparam int unsigned STATUS_ABORTING_BIT = 3;

  typedef logic [WORD_BYTES-1:0] byte_enable_t;

  // Registers and command queue
  logic enable;
  logic abort;
  abort_t abort_seq;
  logic abort_done;
  logic aborting;
  logic [1:0] abort_cancelled;
  logic fetch_quiet;
  logic mem_quiet;
  // Unit resets, one flop each. The units from tile overlap on also take the abort clear.
  localparam int unsigned RESET_REGS = 0;
  localparam int unsigned RESET_CMDQ = 1;
  localparam int unsigned RESET_CMDQ_ABORT = 2;
  localparam int unsigned RESET_BIN_SETUP = 3;
  localparam int unsigned RESET_MEM_PORT = 4;
  localparam int unsigned RESET_QUAD_DISPATCH = 5;
  localparam int unsigned RESET_QUAD_ORDER = 6;
  localparam int unsigned RESET_TILE_OVERLAP = 7;
  localparam int unsigned RESET_LIST_WRITER = 8;
  localparam int unsigned RESET_TILE_SCHED = 9;
  localparam int unsigned RESET_LIST_READER = 10;
  localparam int unsigned RESET_TRI_SETUP = 11;
  localparam int unsigned RESET_RASTER = 12;
  localparam int unsigned RESET_ZS = 13;
  localparam int unsigned RESET_HIZ = 14;
  localparam int unsigned RESET_TILE_BUFFER = 15;
  localparam int unsigned RESET_RESOLVE_STORE = 16;
  localparam int unsigned RESET_TILE_LOAD = 17;
  localparam int unsigned RESET_BLEND = 18;
  localparam int unsigned UNIT_RESETS = RESET_BLEND + LANES;
  localparam logic [UNIT_RESETS-1:0] CLEARED_UNITS = {UNIT_RESETS{1'b1}} << RESET_TILE_OVERLAP;
  logic [UNIT_RESETS-1:0] unit_rst_n_r;
  logic unit_clear;
  addr_t ring_base;
  logic [15:0] ring_size;
  logic [15:0] ring_tail;
  logic [15:0] ring_head;
  logic [23:0] qos;
  logic [5:0] qos_override;
  status_events_t cmdq_events;
  status_events_t events;
  logic [4:0] cmdq_status;
  logic [4:0] status;
  logic [31:0] last_pass_id;
  logic [31:0] error_info;
  logic bus_error;
  logic protocol_error;
  perf_inc_t perf;

  // Pass state
  logic bin_valid;
  copy_t bin_copy;
  pass_t bin_pass;
  logic bin_drop;
  logic bin_pass_end;
  logic bin_done;
  slot_count_t slots_idle;
  logic strip_opened;
  logic [PASS_COPIES-1:0] rnd_valid;
  pass_t [PASS_COPIES-1:0] rnd_pass;
  logic state_write_valid;
  state_write_t state_write;

  // Memory clients
  logic cmd_rd_req_valid;
  logic cmd_rd_req_ready;
  mem_req_t cmd_rd_req;
  logic cmd_rd_data_valid;
  logic cmd_rd_data_ready;
  mem_rdata_t cmd_rd_data;
  logic list_rd_req_valid;
  logic list_rd_req_ready;
  mem_req_t list_rd_req;
  logic list_rd_data_valid;
  logic list_rd_data_ready;
  mem_rdata_t list_rd_data;
  logic load_rd_req_valid;
  logic load_rd_req_ready;
  mem_req_t load_rd_req;
  logic load_rd_data_valid;
  logic load_rd_data_ready;
  mem_rdata_t load_rd_data;
  logic [1:0] bin_wr_req_valid;
  logic [1:0] bin_wr_req_ready;
  mem_wreq_t [1:0] bin_wr_req;
  logic [1:0] bin_wr_data_valid;
  logic [1:0] bin_wr_data_ready;
  mem_wdata_t [1:0] bin_wr_data;
  logic strip_binning;
  logic bin_wr_ack_valid;
  logic [7:0] bin_wr_ack_tag;
  logic [STORE_CHANNELS-1:0] store_wr_req_valid;
  logic [STORE_CHANNELS-1:0] store_wr_req_ready;
  mem_wreq_t [STORE_CHANNELS-1:0] store_wr_req;
  logic [STORE_CHANNELS-1:0] store_wr_data_valid;
  logic [STORE_CHANNELS-1:0] store_wr_data_ready;
  mem_wdata_t [STORE_CHANNELS-1:0] store_wr_data;
  logic store_wr_ack_valid;
  logic [7:0] store_wr_ack_tag;

  // Binning path
  logic bin_tri_valid;
  logic bin_tri_ready;
  bin_tri_t bin_tri;
  logic bin_hits_valid;
  logic bin_hits_ready;
  bin_hits_t bin_hits;
  logic domain_valid;
  logic domain_ready;
  domain_t domain;
  logic release_valid;
  release_t release_pool;
  // SEGMENT_DONE is raised at the segment's domain handshake, once its lists are
  // complete, so the list writer's pulse at the segment end is left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic pool_exhausted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic perf_triangle;
  logic perf_culled;
  logic [2:0] perf_hits;
  logic [2:0] perf_parked;
  logic perf_credit_stall;

  // Tile scheduling and lists
  logic reader_domain_valid;
  logic reader_domain_ready;
  domain_t reader_domain;
  logic job_valid;
  logic scan_req_valid;
  logic scan_req_ready;
  mem_req_t scan_req;
  logic scan_data_valid;
  logic [bkn_tile_sched_pkg::HEADER_LANES-1:0] scan_entries;
  logic job_ready;
  tile_job_t job;
  bkn_tile_sched_pkg::job_mark_t job_mark;
  logic prep_valid;
  logic prep_ready;
  tile_job_t prep;
  logic store_job_valid;
  logic store_job_ready;
  tile_job_t store_job;
  logic store_end_valid;
  copy_t store_end;
  logic pair_valid;
  logic pair_ready;
  pair_t pair;

  // Setup, raster and depth
  logic setup_valid;
  logic setup_ready;
  setup_t setup;
  logic [LANES-1:0] raster_quad_valid;
  logic [LANES-1:0] raster_quad_ready;
  raster_quad_t [LANES-1:0] raster_quad;
  logic prim_token_valid;
  logic prim_token_ready;
  prim_token_t prim_token;
  logic hiz_query_valid;
  bkn_raster_pkg::hiz_query_t hiz_query;
  logic [LANES-1:0] hiz_deal_valid;
  bkn_raster_pkg::hiz_deal_t [LANES-1:0] hiz_deal;
  bkn_raster_pkg::hiz_blocks_t hiz_reject;
  logic [LANES-1:0] hiz_update_valid;
  bkn_hiz_pkg::update_t [LANES-1:0] hiz_update;
  logic [LANES-1:0] hiz_release_valid;
  bkn_hiz_pkg::block_t [LANES-1:0] hiz_release_block;
  logic [LANES-1:0] hiz_raise_valid;
  bkn_hiz_pkg::block_t [LANES-1:0] hiz_raise_block;
  logic [LANES-1:0] hiz_lower_valid;
  bkn_hiz_pkg::block_t [LANES-1:0] hiz_lower_block;
  logic [2:0] perf_hiz_rejects;
  logic [LANES-1:0] zs_quad_valid;
  logic [LANES-1:0] zs_quad_ready;
  zs_quad_t [LANES-1:0] zs_quad;

  // Dispatch and order
  logic [LANES-1:0] issue_valid;
  issue_t [LANES-1:0] issue;
  logic [LANES-1:0] retire_valid;
  retire_t [LANES-1:0] retire;
  credit_count_t [LANES-1:0] credit_return;
  logic order_quiet;
  logic [LANES-1:0] retire_beat_valid;
  retire_beat_t [LANES-1:0] retire_beat;
  logic slot_done_valid;
  tile_slot_t slot_done;
  logic store_slot_done_valid;
  tile_slot_t store_slot_done;
  logic slot_free_valid;
  tile_slot_t slot_free;
  logic pass_stored_valid;
  copy_t pass_stored;
  logic [TILE_SLOTS-1:0] slot_ready;

  // Tile buffer ports
  logic [LANES-1:0] color_rd_en;
  color_addr_t [LANES-1:0] color_rd_addr;
  ram_word_t [LANES-1:0] color_rd_data;
  logic [LANES-1:0] color_wr_en;
  color_addr_t [LANES-1:0] color_wr_addr;
  ram_word_t [LANES-1:0] color_wr_data;
  byte_enable_t [LANES-1:0] color_wr_mask;
  logic [LANES-1:0] zs_depth_rd_en;
  logic [LANES-1:0] zs_depth_rd_grant;
  depth_addr_t [LANES-1:0] zs_depth_rd_addr;
  ram_word_t [LANES-1:0] zs_depth_rd_data;
  logic [LANES-1:0] zs_depth_wr_en;
  depth_addr_t [LANES-1:0] zs_depth_wr_addr;
  ram_word_t [LANES-1:0] zs_depth_wr_data;
  byte_enable_t [LANES-1:0] zs_depth_wr_mask;
  logic [LANES-1:0] zs_stencil_rd_en;
  quad_mask_t [LANES-1:0] survivors;
  logic [LANES-1:0] zs_stencil_rd_grant;
  stencil_addr_t [LANES-1:0] zs_stencil_rd_addr;
  ram_word_t [LANES-1:0] zs_stencil_rd_data;
  logic [LANES-1:0] zs_stencil_wr_en;
  stencil_addr_t [LANES-1:0] zs_stencil_wr_addr;
  ram_word_t [LANES-1:0] zs_stencil_wr_data;
  byte_enable_t [LANES-1:0] zs_stencil_wr_mask;
  logic [LANES-1:0] store_color_rd_en;
  logic [LANES-1:0] store_color_rd_grant;
  color_addr_t [LANES-1:0] store_color_rd_addr;
  ram_word_t [LANES-1:0] store_color_rd_data;
  logic [LANES-1:0] store_color2_rd_en;
  logic [LANES-1:0] store_color2_rd_grant;
  color_addr_t [LANES-1:0] store_color2_rd_addr;
  ram_word_t [LANES-1:0] store_color2_rd_data;
  logic [LANES-1:0] store_depth_rd_en;
  logic [LANES-1:0] store_depth_rd_grant;
  depth_addr_t [LANES-1:0] store_depth_rd_addr;
  ram_word_t [LANES-1:0] store_depth_rd_data;
  logic [LANES-1:0] store_stencil_rd_en;
  logic [LANES-1:0] store_stencil_rd_grant;
  stencil_addr_t [LANES-1:0] store_stencil_rd_addr;
  ram_word_t [LANES-1:0] store_stencil_rd_data;
  logic [LANES-1:0] load_color_wr_en;
  logic [LANES-1:0] load_color_wr_grant;
  color_addr_t [LANES-1:0] load_color_wr_addr;
  ram_word_t [LANES-1:0] load_color_wr_data;
  byte_enable_t [LANES-1:0] load_color_wr_mask;
  logic [LANES-1:0] load_depth_wr_en;
  logic [LANES-1:0] load_depth_wr_grant;
  depth_addr_t [LANES-1:0] load_depth_wr_addr;
  ram_word_t [LANES-1:0] load_depth_wr_data;
  byte_enable_t [LANES-1:0] load_depth_wr_mask;
  logic [LANES-1:0] load_stencil_wr_en;
  logic [LANES-1:0] load_stencil_wr_grant;
  stencil_addr_t [LANES-1:0] load_stencil_wr_addr;
  ram_word_t [LANES-1:0] load_stencil_wr_data;
  byte_enable_t [LANES-1:0] load_stencil_wr_mask;
  logic clear_valid;
  tile_slot_t clear_slot;
  tile_slot_t clear_zs_slot;
  copy_t clear_copy;
  logic zs_end_valid;
  tile_slot_t zs_end;
  logic zs_free_valid;
  tile_slot_t zs_free;

  // Collect status events
  always_comb begin
    events = cmdq_events;
    events.abort_done = abort_done;
    events.bus_error = bus_error;
    events.protocol_error = protocol_error;
    events.strip_done = domain_valid && domain_ready && domain.strip;
    events.segment_done = domain_valid && domain_ready && domain.segment;
  end

  // Count performance events
  always_comb begin
    perf = '0;
    perf.triangle = perf_triangle;
    perf.culled = perf_culled;
    perf.hits = perf_hits;
    for (int lane = 0; lane < LANES; lane++) begin
      perf.quads = perf.quads + 3'(o_quad_valid[lane] && i_quad_ready[lane]);
    end
    perf.tile = slot_free_valid;
    perf.hiz_rejects = perf_hiz_rejects;
    perf.parked = perf_parked;
    perf.credit_stall = perf_credit_stall;
    perf.shader_stall = |(o_quad_valid & ~i_quad_ready);
    perf.stream_stall = i_tri_tvalid && !o_tri_tready;
    perf.read_beats = 2'(i_m0_axi_rvalid && o_m0_axi_rready) + 2'(i_m1_axi_rvalid && o_m1_axi_rready);
    perf.write_beats = 2'(o_m0_axi_wvalid && i_m0_axi_wready) + 2'(o_m1_axi_wvalid && i_m1_axi_wready);
  end

  // Sequence aborts, and clear the binning and rendering units with a one-clock reset
  bkn_cmdq_abort u_cmdq_abort (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n_r[RESET_CMDQ_ABORT]),
      .i_abort_write   (abort),
      .i_bus_error     (bus_error),
      .i_protocol_error(protocol_error),
      .i_busy          (cmdq_status[0]),
      .i_fetch_quiet   (fetch_quiet),
      .i_mem_quiet     (mem_quiet),
      .i_order_quiet   (order_quiet),
      .i_quad_valid    (o_quad_valid),
      .i_prim_valid    (o_prim_valid),
      .o_abort         (abort_seq),
      .o_aborting      (aborting),
      .o_abort_done    (abort_done)
  );

  // Take STATUS.ABORTING from the sequencer
  always_comb begin
    status = cmdq_status;
    status[STATUS_ABORTING_BIT] = aborting;
  end

  // Give every unit its reset from a flop of its own, placed at the unit, so that the reset net
  // inside the unit starts at a flop as its port delay assumes. All units enter and leave reset
  // one edge after i_rst_n, and each masks its valid and ready outputs with its own reset. A clear
  // that the sequencer shows in its reset clock is dropped, because after a reset of one edge it
  // would hold the cleared units in reset one clock longer than the others.
  assign unit_clear = abort_seq.clear && unit_rst_n_r[RESET_CMDQ_ABORT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_rst_n_r <= '0;
    end else begin
      unit_rst_n_r <= ~({UNIT_RESETS{unit_clear}} & CLEARED_UNITS);
    end
  end

  bkn_regs u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (unit_rst_n_r[RESET_REGS]),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_irq         (o_irq),
      .o_enable      (enable),
      .o_abort       (abort),
      .o_ring_base   (ring_base),
      .o_ring_size   (ring_size),
      .o_ring_tail   (ring_tail),
      .o_qos         (qos),
      .o_qos_override(qos_override),
      .i_ring_head   (ring_head),
      .i_events      (events),
      .i_status      (status),
      .i_last_pass_id(last_pass_id),
      .i_abort_cancel(abort_cancelled),
      .i_error_info  (error_info),
      .i_perf        (perf)
  );

  bkn_cmdq u_cmdq (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n_r[RESET_CMDQ]),
      .i_enable           (enable),
      .i_abort            (abort_seq),
      .i_ring_base        (ring_base),
      .i_ring_size        (ring_size),
      .i_ring_tail        (ring_tail),
      .o_ring_head        (ring_head),
      .o_abort_cancelled  (abort_cancelled),
      .o_fetch_quiet      (fetch_quiet),
      .o_events           (cmdq_events),
      .o_status           (cmdq_status),
      .o_last_pass_id     (last_pass_id),
      .o_cmd_rd_req_valid (cmd_rd_req_valid),
      .i_cmd_rd_req_ready (cmd_rd_req_ready),
      .o_cmd_rd_req       (cmd_rd_req),
      .i_cmd_rd_data_valid(cmd_rd_data_valid),
      .o_cmd_rd_data_ready(cmd_rd_data_ready),
      .i_cmd_rd_data      (cmd_rd_data),
      .o_bin_valid        (bin_valid),
      .o_bin_copy         (bin_copy),
      .o_bin_pass         (bin_pass),
      .o_bin_drop         (bin_drop),
      .o_rnd_valid        (rnd_valid),
      .o_rnd_pass         (rnd_pass),
      .o_state_write_valid(state_write_valid),
      .o_state_write      (state_write),
      .i_bin_pass_end     (bin_pass_end),
      .i_bin_done         (bin_done),
      .i_pass_stored_valid(pass_stored_valid),
      .i_pass_stored      (pass_stored)
  );

  bkn_mem_port u_mem_port (
      .i_clk                (i_clk),
      .i_rst_n              (unit_rst_n_r[RESET_MEM_PORT]),
      .i_cmd_rd_req_valid   (cmd_rd_req_valid),
      .o_cmd_rd_req_ready   (cmd_rd_req_ready),
      .i_cmd_rd_req         (cmd_rd_req),
      .o_cmd_rd_data_valid  (cmd_rd_data_valid),
      .i_cmd_rd_data_ready  (cmd_rd_data_ready),
      .o_cmd_rd_data        (cmd_rd_data),
      .i_list_rd_req_valid  (list_rd_req_valid),
      .o_list_rd_req_ready  (list_rd_req_ready),
      .i_list_rd_req        (list_rd_req),
      .o_list_rd_data_valid (list_rd_data_valid),
      .i_list_rd_data_ready (list_rd_data_ready),
      .o_list_rd_data       (list_rd_data),
      .i_load_rd_req_valid  (load_rd_req_valid),
      .o_load_rd_req_ready  (load_rd_req_ready),
      .i_load_rd_req        (load_rd_req),
      .o_load_rd_data_valid (load_rd_data_valid),
      .i_load_rd_data_ready (load_rd_data_ready),
      .o_load_rd_data       (load_rd_data),
      .i_bin_wr_req_valid   (bin_wr_req_valid),
      .o_bin_wr_req_ready   (bin_wr_req_ready),
      .i_bin_wr_req         (bin_wr_req),
      .i_bin_wr_data_valid  (bin_wr_data_valid),
      .o_bin_wr_data_ready  (bin_wr_data_ready),
      .i_bin_wr_data        (bin_wr_data),
      .o_bin_wr_ack_valid   (bin_wr_ack_valid),
      .o_bin_wr_ack_tag     (bin_wr_ack_tag),
      .i_store_wr_req_valid (store_wr_req_valid),
      .o_store_wr_req_ready (store_wr_req_ready),
      .i_store_wr_req       (store_wr_req),
      .i_store_wr_data_valid(store_wr_data_valid),
      .o_store_wr_data_ready(store_wr_data_ready),
      .i_store_wr_data      (store_wr_data),
      .o_store_wr_ack_valid (store_wr_ack_valid),
      .o_store_wr_ack_tag   (store_wr_ack_tag),
      .i_qos                (qos),
      .i_qos_override       (qos_override),
      .o_bus_error          (bus_error),
      .o_error_info         (error_info),
      .i_abort              (abort_seq),
      .o_quiet              (mem_quiet),
      .i_strip_binning      (strip_binning),
      .o_m0_axi_awvalid     (o_m0_axi_awvalid),
      .i_m0_axi_awready     (i_m0_axi_awready),
      .o_m0_axi_awid        (o_m0_axi_awid),
      .o_m0_axi_awaddr      (o_m0_axi_awaddr),
      .o_m0_axi_awlen       (o_m0_axi_awlen),
      .o_m0_axi_awsize      (o_m0_axi_awsize),
      .o_m0_axi_awburst     (o_m0_axi_awburst),
      .o_m0_axi_awlock      (o_m0_axi_awlock),
      .o_m0_axi_awcache     (o_m0_axi_awcache),
      .o_m0_axi_awprot      (o_m0_axi_awprot),
      .o_m0_axi_awqos       (o_m0_axi_awqos),
      .o_m0_axi_wvalid      (o_m0_axi_wvalid),
      .i_m0_axi_wready      (i_m0_axi_wready),
      .o_m0_axi_wdata       (o_m0_axi_wdata),
      .o_m0_axi_wstrb       (o_m0_axi_wstrb),
      .o_m0_axi_wlast       (o_m0_axi_wlast),
      .i_m0_axi_bvalid      (i_m0_axi_bvalid),
      .o_m0_axi_bready      (o_m0_axi_bready),
      .i_m0_axi_bid         (i_m0_axi_bid),
      .i_m0_axi_bresp       (i_m0_axi_bresp),
      .o_m0_axi_arvalid     (o_m0_axi_arvalid),
      .i_m0_axi_arready     (i_m0_axi_arready),
      .o_m0_axi_arid        (o_m0_axi_arid),
      .o_m0_axi_araddr      (o_m0_axi_araddr),
      .o_m0_axi_arlen       (o_m0_axi_arlen),
      .o_m0_axi_arsize      (o_m0_axi_arsize),
      .o_m0_axi_arburst     (o_m0_axi_arburst),
      .o_m0_axi_arlock      (o_m0_axi_arlock),
      .o_m0_axi_arcache     (o_m0_axi_arcache),
      .o_m0_axi_arprot      (o_m0_axi_arprot),
      .o_m0_axi_arqos       (o_m0_axi_arqos),
      .i_m0_axi_rvalid      (i_m0_axi_rvalid),
      .o_m0_axi_rready      (o_m0_axi_rready),
      .i_m0_axi_rid         (i_m0_axi_rid),
      .i_m0_axi_rdata       (i_m0_axi_rdata),
      .i_m0_axi_rresp       (i_m0_axi_rresp),
      .i_m0_axi_rlast       (i_m0_axi_rlast),
      .o_m1_axi_awvalid     (o_m1_axi_awvalid),
      .i_m1_axi_awready     (i_m1_axi_awready),
      .o_m1_axi_awid        (o_m1_axi_awid),
      .o_m1_axi_awaddr      (o_m1_axi_awaddr),
      .o_m1_axi_awlen       (o_m1_axi_awlen),
      .o_m1_axi_awsize      (o_m1_axi_awsize),
      .o_m1_axi_awburst     (o_m1_axi_awburst),
      .o_m1_axi_awlock      (o_m1_axi_awlock),
      .o_m1_axi_awcache     (o_m1_axi_awcache),
      .o_m1_axi_awprot      (o_m1_axi_awprot),
      .o_m1_axi_awqos       (o_m1_axi_awqos),
      .o_m1_axi_wvalid      (o_m1_axi_wvalid),
      .i_m1_axi_wready      (i_m1_axi_wready),
      .o_m1_axi_wdata       (o_m1_axi_wdata),
      .o_m1_axi_wstrb       (o_m1_axi_wstrb),
      .o_m1_axi_wlast       (o_m1_axi_wlast),
      .i_m1_axi_bvalid      (i_m1_axi_bvalid),
      .o_m1_axi_bready      (o_m1_axi_bready),
      .i_m1_axi_bid         (i_m1_axi_bid),
      .i_m1_axi_bresp       (i_m1_axi_bresp),
      .o_m1_axi_arvalid     (o_m1_axi_arvalid),
      .i_m1_axi_arready     (i_m1_axi_arready),
      .o_m1_axi_arid        (o_m1_axi_arid),
      .o_m1_axi_araddr      (o_m1_axi_araddr),
      .o_m1_axi_arlen       (o_m1_axi_arlen),
      .o_m1_axi_arsize      (o_m1_axi_arsize),
      .o_m1_axi_arburst     (o_m1_axi_arburst),
      .o_m1_axi_arlock      (o_m1_axi_arlock),
      .o_m1_axi_arcache     (o_m1_axi_arcache),
      .o_m1_axi_arprot      (o_m1_axi_arprot),
      .o_m1_axi_arqos       (o_m1_axi_arqos),
      .i_m1_axi_rvalid      (i_m1_axi_rvalid),
      .o_m1_axi_rready      (o_m1_axi_rready),
      .i_m1_axi_rid         (i_m1_axi_rid),
      .i_m1_axi_rdata       (i_m1_axi_rdata),
      .i_m1_axi_rresp       (i_m1_axi_rresp),
      .i_m1_axi_rlast       (i_m1_axi_rlast)
  );

  bkn_bin_setup u_bin_setup (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n_r[RESET_BIN_SETUP]),
      .i_tri_tvalid       (i_tri_tvalid),
      .o_tri_tready       (o_tri_tready),
      .i_tri_tdata        (i_tri_tdata),
      .i_tri_tuser        (i_tri_tuser),
      .i_tri_tlast        (i_tri_tlast),
      .i_bin_valid        (bin_valid),
      .i_bin_copy         (bin_copy),
      .i_bin_pass         (bin_pass),
      .i_bin_drop         (bin_drop),
      .o_bin_pass_end     (bin_pass_end),
      .i_abort            (abort_seq),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write),
      .i_slots_idle       (slots_idle),
      .i_strip_opened     (strip_opened),
      .o_bin_tri_valid    (bin_tri_valid),
      .i_bin_tri_ready    (bin_tri_ready),
      .o_bin_tri          (bin_tri),
      .o_perf_triangle    (perf_triangle),
      .o_perf_culled      (perf_culled)
  );

  bkn_tile_overlap u_tile_overlap (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n_r[RESET_TILE_OVERLAP]),
      .i_bin_valid     (bin_valid),
      .i_bin_pass      (bin_pass),
      .i_bin_tri_valid (bin_tri_valid),
      .o_bin_tri_ready (bin_tri_ready),
      .i_bin_tri       (bin_tri),
      .o_bin_hits_valid(bin_hits_valid),
      .i_bin_hits_ready(bin_hits_ready),
      .o_bin_hits      (bin_hits)
  );

  bkn_list_writer u_list_writer (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n_r[RESET_LIST_WRITER]),
      .i_bin_valid        (bin_valid),
      .i_bin_copy         (bin_copy),
      .i_bin_pass         (bin_pass),
      .i_bin_hits_valid   (bin_hits_valid),
      .o_bin_hits_ready   (bin_hits_ready),
      .i_bin_hits         (bin_hits),
      .o_bin_wr_req_valid (bin_wr_req_valid),
      .i_bin_wr_req_ready (bin_wr_req_ready),
      .o_bin_wr_req       (bin_wr_req),
      .o_bin_wr_data_valid(bin_wr_data_valid),
      .i_bin_wr_data_ready(bin_wr_data_ready),
      .o_bin_wr_data      (bin_wr_data),
      .i_bin_wr_ack_valid (bin_wr_ack_valid),
      .i_bin_wr_ack_tag   (bin_wr_ack_tag),
      .o_domain_valid     (domain_valid),
      .i_domain_ready     (domain_ready),
      .o_domain           (domain),
      .i_release_valid    (release_valid),
      .i_release          (release_pool),
      .o_bin_done         (bin_done),
      .o_strip_binning    (strip_binning),
      .o_slots_idle       (slots_idle),
      .o_strip_opened     (strip_opened),
      .o_pool_exhausted   (pool_exhausted),
      .o_perf_hits        (perf_hits)
  );

  bkn_tile_sched u_tile_sched (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n_r[RESET_TILE_SCHED]),
      .i_rnd_valid        (rnd_valid),
      .i_rnd_pass         (rnd_pass),
      .i_domain_valid     (domain_valid),
      .o_domain_ready     (domain_ready),
      .i_domain           (domain),
      .o_reader_domain_valid(reader_domain_valid),
      .i_reader_domain_ready(reader_domain_ready),
      .o_reader_domain    (reader_domain),
      .o_scan_req_valid   (scan_req_valid),
      .i_scan_req_ready   (scan_req_ready),
      .o_scan_req         (scan_req),
      .i_scan_data_valid  (scan_data_valid),
      .i_scan_entries     (scan_entries),
      .o_job_valid        (job_valid),
      .i_job_ready        (job_ready),
      .o_job              (job),
      .o_job_mark         (job_mark),
      .o_prep_valid       (prep_valid),
      .i_prep_ready       (prep_ready),
      .o_prep             (prep),
      .o_store_job_valid  (store_job_valid),
      .i_store_job_ready  (store_job_ready),
      .o_store_job        (store_job),
      .o_store_end_valid  (store_end_valid),
      .o_store_end        (store_end),
      .i_slot_free_valid  (slot_free_valid),
      .i_slot_free        (slot_free),
      .i_slot_done_valid  (slot_done_valid),
      .i_slot_done        (slot_done),
      .o_slot_done_valid  (store_slot_done_valid),
      .o_slot_done        (store_slot_done),
      .i_zs_end_valid     (zs_end_valid),
      .i_zs_end           (zs_end),
      .o_zs_free_valid    (zs_free_valid),
      .o_zs_free          (zs_free)
  );

  bkn_list_reader u_list_reader (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n_r[RESET_LIST_READER]),
      .i_rnd_valid        (rnd_valid),
      .i_rnd_pass         (rnd_pass),
      .i_reader_domain_valid(reader_domain_valid),
      .o_reader_domain_ready(reader_domain_ready),
      .i_reader_domain    (reader_domain),
      .i_job_valid        (job_valid),
      .o_job_ready        (job_ready),
      .i_job              (job),
      .i_job_mark         (job_mark),
      .i_slot_ready       (slot_ready),
      .i_scan_req_valid   (scan_req_valid),
      .o_scan_req_ready   (scan_req_ready),
      .i_scan_req         (scan_req),
      .o_scan_data_valid  (scan_data_valid),
      .o_scan_entries     (scan_entries),
      .o_list_rd_req_valid(list_rd_req_valid),
      .i_list_rd_req_ready(list_rd_req_ready),
      .o_list_rd_req      (list_rd_req),
      .i_list_rd_data_valid(list_rd_data_valid),
      .o_list_rd_data_ready(list_rd_data_ready),
      .i_list_rd_data     (list_rd_data),
      .o_pair_valid       (pair_valid),
      .i_pair_ready       (pair_ready),
      .o_pair             (pair),
      .o_release_valid    (release_valid),
      .o_release          (release_pool)
  );

  bkn_tri_setup u_tri_setup (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n_r[RESET_TRI_SETUP]),
      .i_rnd_valid        (rnd_valid),
      .i_rnd_pass         (rnd_pass),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write),
      .i_pair_valid       (pair_valid),
      .o_pair_ready       (pair_ready),
      .i_pair             (pair),
      .o_setup_valid      (setup_valid),
      .i_setup_ready      (setup_ready),
      .o_setup            (setup)
  );

  bkn_raster #(
      .HIZ_LATENCY(bkn_hiz_pkg::HIZ_LATENCY)
  ) u_raster (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n_r[RESET_RASTER]),
      .i_rnd_valid        (rnd_valid),
      .i_rnd_pass         (rnd_pass),
      .i_setup_valid      (setup_valid),
      .o_setup_ready      (setup_ready),
      .i_setup            (setup),
      .o_raster_quad_valid(raster_quad_valid),
      .i_raster_quad_ready(raster_quad_ready),
      .o_raster_quad      (raster_quad),
      .o_prim_token_valid (prim_token_valid),
      .i_prim_token_ready (prim_token_ready),
      .o_prim_token       (prim_token),
      .o_hiz_query_valid  (hiz_query_valid),
      .o_hiz_query        (hiz_query),
      .i_hiz_reject       (hiz_reject),
      .o_hiz_deal_valid   (hiz_deal_valid),
      .o_hiz_deal         (hiz_deal)
  );

  bkn_zs u_zs (
      .i_clk               (i_clk),
      .i_rst_n             (unit_rst_n_r[RESET_ZS]),
      .i_raster_quad_valid (raster_quad_valid),
      .o_raster_quad_ready (raster_quad_ready),
      .i_raster_quad       (raster_quad),
      .o_zs_quad_valid     (zs_quad_valid),
      .i_zs_quad_ready     (zs_quad_ready),
      .o_zs_quad           (zs_quad),
      .i_rnd_valid         (rnd_valid),
      .i_rnd_pass          (rnd_pass),
      .i_state_write_valid (state_write_valid),
      .i_state_write       (state_write),
      .i_slot_ready        (slot_ready),
      .i_prim_valid        (o_prim_valid),
      .i_prim_ready        (i_prim_ready),
      .i_prim              (o_prim),
      .i_retire_valid      (retire_valid),
      .i_retire            (retire),
      .i_retire_beat_valid (retire_beat_valid),
      .i_retire_beat       (retire_beat),
      .o_survivors         (survivors),
      .o_zs_depth_rd_en    (zs_depth_rd_en),
      .i_zs_depth_rd_grant (zs_depth_rd_grant),
      .o_zs_depth_rd_addr  (zs_depth_rd_addr),
      .i_zs_depth_rd_data  (zs_depth_rd_data),
      .o_zs_depth_wr_en    (zs_depth_wr_en),
      .o_zs_depth_wr_addr  (zs_depth_wr_addr),
      .o_zs_depth_wr_data  (zs_depth_wr_data),
      .o_zs_depth_wr_mask  (zs_depth_wr_mask),
      .o_zs_stencil_rd_en  (zs_stencil_rd_en),
      .i_zs_stencil_rd_grant(zs_stencil_rd_grant),
      .o_zs_stencil_rd_addr(zs_stencil_rd_addr),
      .i_zs_stencil_rd_data(zs_stencil_rd_data),
      .o_zs_stencil_wr_en  (zs_stencil_wr_en),
      .o_zs_stencil_wr_addr(zs_stencil_wr_addr),
      .o_zs_stencil_wr_data(zs_stencil_wr_data),
      .o_zs_stencil_wr_mask(zs_stencil_wr_mask),
      .o_hiz_update_valid  (hiz_update_valid),
      .o_hiz_update        (hiz_update),
      .o_hiz_release_valid (hiz_release_valid),
      .o_hiz_release_block (hiz_release_block),
      .o_hiz_raise_valid   (hiz_raise_valid),
      .o_hiz_raise_block   (hiz_raise_block),
      .o_hiz_lower_valid   (hiz_lower_valid),
      .o_hiz_lower_block   (hiz_lower_block),
      .o_zs_end_valid      (zs_end_valid),
      .o_zs_end            (zs_end)
  );

  bkn_hiz u_hiz (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n_r[RESET_HIZ]),
      .i_rnd_pass         (rnd_pass),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write),
      .i_hiz_query_valid  (hiz_query_valid),
      .i_hiz_query        (hiz_query),
      .o_hiz_reject       (hiz_reject),
      .i_hiz_deal_valid   (hiz_deal_valid),
      .i_hiz_deal         (hiz_deal),
      .i_prep_valid       (prep_valid),
      .i_prep_ready       (prep_ready),
      .i_prep             (prep),
      .i_zs_free_valid    (zs_free_valid),
      .i_zs_free          (zs_free),
      .i_update_valid     (hiz_update_valid),
      .i_update           (hiz_update),
      .i_release_valid    (hiz_release_valid),
      .i_release_block    (hiz_release_block),
      .i_raise_valid      (hiz_raise_valid),
      .i_raise_block      (hiz_raise_block),
      .i_lower_valid      (hiz_lower_valid),
      .i_lower_block      (hiz_lower_block),
      .o_perf_rejects     (perf_hiz_rejects)
  );

  bkn_quad_dispatch u_quad_dispatch (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n_r[RESET_QUAD_DISPATCH]),
      .i_abort            (abort_seq),
      .i_zs_quad_valid    (zs_quad_valid),
      .o_zs_quad_ready    (zs_quad_ready),
      .i_zs_quad          (zs_quad),
      .i_prim_token_valid (prim_token_valid),
      .o_prim_token_ready (prim_token_ready),
      .i_prim_token       (prim_token),
      .o_issue_valid      (issue_valid),
      .o_issue            (issue),
      .i_retire_valid     (retire_valid),
      .i_retire           (retire),
      .i_credit_return    (credit_return),
      .o_quad_valid       (o_quad_valid),
      .i_quad_ready       (i_quad_ready),
      .o_quad             (o_quad),
      .o_prim_valid       (o_prim_valid),
      .i_prim_ready       (i_prim_ready),
      .o_prim             (o_prim),
      .i_rnd_valid        (rnd_valid),
      .i_rnd_pass         (rnd_pass),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write),
      .o_perf_parked      (perf_parked),
      .o_perf_credit_stall(perf_credit_stall)
  );

  bkn_quad_order u_quad_order (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n_r[RESET_QUAD_ORDER]),
      .i_abort            (abort_seq),
      .o_quiet            (order_quiet),
      .i_ret_valid        (i_ret_valid),
      .i_ret              (i_ret),
      .i_issue_valid      (issue_valid),
      .i_issue            (issue),
      .o_retire_valid     (retire_valid),
      .o_retire           (retire),
      .o_credit_return    (credit_return),
      .o_retire_beat_valid(retire_beat_valid),
      .o_retire_beat      (retire_beat),
      .o_slot_done_valid  (slot_done_valid),
      .o_slot_done        (slot_done),
      .o_protocol_error   (protocol_error),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write)
  );

  // Blend, one per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_blend
    bkn_blend u_blend (
        .i_clk              (i_clk),
        .i_rst_n            (unit_rst_n_r[RESET_BLEND + lane]),
        .i_retire_beat_valid(retire_beat_valid[lane]),
        .i_retire_beat      (retire_beat[lane]),
        .i_survivors        (survivors[lane]),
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

  bkn_tile_buffer u_tile_buffer (
      .i_clk                  (i_clk),
      .i_rst_n                (unit_rst_n_r[RESET_TILE_BUFFER]),
      .i_rnd_valid            (rnd_valid),
      .i_rnd_pass             (rnd_pass),
      .i_color_rd_en          (color_rd_en),
      .i_color_rd_addr        (color_rd_addr),
      .o_color_rd_data        (color_rd_data),
      .i_color_wr_en          (color_wr_en),
      .i_color_wr_addr        (color_wr_addr),
      .i_color_wr_data        (color_wr_data),
      .i_color_wr_mask        (color_wr_mask),
      .i_zs_depth_rd_en       (zs_depth_rd_en),
      .o_zs_depth_rd_grant    (zs_depth_rd_grant),
      .i_zs_depth_rd_addr     (zs_depth_rd_addr),
      .o_zs_depth_rd_data     (zs_depth_rd_data),
      .i_zs_depth_wr_en       (zs_depth_wr_en),
      .i_zs_depth_wr_addr     (zs_depth_wr_addr),
      .i_zs_depth_wr_data     (zs_depth_wr_data),
      .i_zs_depth_wr_mask     (zs_depth_wr_mask),
      .i_zs_stencil_rd_en     (zs_stencil_rd_en),
      .o_zs_stencil_rd_grant  (zs_stencil_rd_grant),
      .i_zs_stencil_rd_addr   (zs_stencil_rd_addr),
      .o_zs_stencil_rd_data   (zs_stencil_rd_data),
      .i_zs_stencil_wr_en     (zs_stencil_wr_en),
      .i_zs_stencil_wr_addr   (zs_stencil_wr_addr),
      .i_zs_stencil_wr_data   (zs_stencil_wr_data),
      .i_zs_stencil_wr_mask   (zs_stencil_wr_mask),
      .i_store_color_rd_en    (store_color_rd_en),
      .o_store_color_rd_grant (store_color_rd_grant),
      .i_store_color_rd_addr  (store_color_rd_addr),
      .o_store_color_rd_data  (store_color_rd_data),
      .i_store_color2_rd_en   (store_color2_rd_en),
      .o_store_color2_rd_grant(store_color2_rd_grant),
      .i_store_color2_rd_addr (store_color2_rd_addr),
      .o_store_color2_rd_data (store_color2_rd_data),
      .i_store_depth_rd_en    (store_depth_rd_en),
      .o_store_depth_rd_grant (store_depth_rd_grant),
      .i_store_depth_rd_addr  (store_depth_rd_addr),
      .o_store_depth_rd_data  (store_depth_rd_data),
      .i_store_stencil_rd_en  (store_stencil_rd_en),
      .o_store_stencil_rd_grant(store_stencil_rd_grant),
      .i_store_stencil_rd_addr(store_stencil_rd_addr),
      .o_store_stencil_rd_data(store_stencil_rd_data),
      .i_load_color_wr_en     (load_color_wr_en),
      .o_load_color_wr_grant  (load_color_wr_grant),
      .i_load_color_wr_addr   (load_color_wr_addr),
      .i_load_color_wr_data   (load_color_wr_data),
      .i_load_color_wr_mask   (load_color_wr_mask),
      .i_load_depth_wr_en     (load_depth_wr_en),
      .o_load_depth_wr_grant  (load_depth_wr_grant),
      .i_load_depth_wr_addr   (load_depth_wr_addr),
      .i_load_depth_wr_data   (load_depth_wr_data),
      .i_load_depth_wr_mask   (load_depth_wr_mask),
      .i_load_stencil_wr_en   (load_stencil_wr_en),
      .o_load_stencil_wr_grant(load_stencil_wr_grant),
      .i_load_stencil_wr_addr (load_stencil_wr_addr),
      .i_load_stencil_wr_data (load_stencil_wr_data),
      .i_load_stencil_wr_mask (load_stencil_wr_mask),
      .i_clear_valid          (clear_valid),
      .i_clear_slot           (clear_slot),
      .i_clear_zs_slot        (clear_zs_slot),
      .i_clear_copy           (clear_copy)
  );

  // Scratch loads ask the store whether their tile's earlier store is acknowledged
  tile_job_t scratch_query;
  logic      scratch_wait;

  // Settle one clock less, because the tile scheduler registers slot_done on its way here
  bkn_resolve_store #(
      .SETTLE(6)
  ) u_resolve_store (
      .i_clk                  (i_clk),
      .i_rst_n                (unit_rst_n_r[RESET_RESOLVE_STORE]),
      .i_rnd_valid            (rnd_valid),
      .i_rnd_pass             (rnd_pass),
      .i_store_job_valid      (store_job_valid),
      .o_store_job_ready      (store_job_ready),
      .i_store_job            (store_job),
      .i_store_end_valid      (store_end_valid),
      .i_store_end            (store_end),
      .i_slot_done_valid      (store_slot_done_valid),
      .i_slot_done            (store_slot_done),
      .i_slot_ready           (slot_ready),
      .o_slot_free_valid      (slot_free_valid),
      .o_slot_free            (slot_free),
      .o_pass_stored_valid    (pass_stored_valid),
      .o_pass_stored          (pass_stored),
      .o_store_wr_req_valid   (store_wr_req_valid),
      .i_store_wr_req_ready   (store_wr_req_ready),
      .o_store_wr_req         (store_wr_req),
      .o_store_wr_data_valid  (store_wr_data_valid),
      .i_store_wr_data_ready  (store_wr_data_ready),
      .o_store_wr_data        (store_wr_data),
      .i_store_wr_ack_valid   (store_wr_ack_valid),
      .i_store_wr_ack_tag     (store_wr_ack_tag),
      .o_store_color_rd_en    (store_color_rd_en),
      .i_store_color_rd_grant (store_color_rd_grant),
      .o_store_color_rd_addr  (store_color_rd_addr),
      .i_store_color_rd_data  (store_color_rd_data),
      .o_store_color2_rd_en   (store_color2_rd_en),
      .i_store_color2_rd_grant(store_color2_rd_grant),
      .o_store_color2_rd_addr (store_color2_rd_addr),
      .i_store_color2_rd_data (store_color2_rd_data),
      .o_store_depth_rd_en    (store_depth_rd_en),
      .i_store_depth_rd_grant (store_depth_rd_grant),
      .o_store_depth_rd_addr  (store_depth_rd_addr),
      .i_store_depth_rd_data  (store_depth_rd_data),
      .i_scratch_query        (scratch_query),
      .o_scratch_wait         (scratch_wait),
      .o_store_stencil_rd_en  (store_stencil_rd_en),
      .i_store_stencil_rd_grant(store_stencil_rd_grant),
      .o_store_stencil_rd_addr(store_stencil_rd_addr),
      .i_store_stencil_rd_data(store_stencil_rd_data)
  );

  bkn_tile_load u_tile_load (
      .i_clk                  (i_clk),
      .i_rst_n                (unit_rst_n_r[RESET_TILE_LOAD]),
      .i_rnd_valid            (rnd_valid),
      .i_rnd_pass             (rnd_pass),
      .i_prep_valid           (prep_valid),
      .o_prep_ready           (prep_ready),
      .i_prep                 (prep),
      .o_load_rd_req_valid    (load_rd_req_valid),
      .i_load_rd_req_ready    (load_rd_req_ready),
      .o_load_rd_req          (load_rd_req),
      .i_load_rd_data_valid   (load_rd_data_valid),
      .o_load_rd_data_ready   (load_rd_data_ready),
      .i_load_rd_data         (load_rd_data),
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

`ifdef BKN_ASSERT
  // Every unit's reset flop agrees with the others that take the same inputs
  a_reset_agree :
  assert property (@(posedge i_clk)
      (unit_rst_n_r & ~CLEARED_UNITS) == ({UNIT_RESETS{unit_rst_n_r[RESET_REGS]}} & ~CLEARED_UNITS));
  a_reset_agree_cleared :
  assert property (@(posedge i_clk)
      (unit_rst_n_r & CLEARED_UNITS) == ({UNIT_RESETS{unit_rst_n_r[RESET_TILE_OVERLAP]}} & CLEARED_UNITS));

  // The cleared units are in reset with the others, and alone only in the clock after a clear
  a_reset_cleared :
  assert property (@(posedge i_clk) !unit_rst_n_r[RESET_REGS] |-> !unit_rst_n_r[RESET_TILE_OVERLAP]);
  a_reset_clear_only :
  assert property (@(posedge i_clk)
      unit_rst_n_r[RESET_REGS] && !unit_rst_n_r[RESET_TILE_OVERLAP] |-> $past(
      unit_clear
  ));

  // Every valid and ready output is low in the clock after an edge that sees reset
  a_outputs_in_reset :
  assert property (@(posedge i_clk) !unit_rst_n_r[RESET_REGS] |-> !(o_pready || o_irq || o_tri_tready
      || o_m0_axi_awvalid || o_m0_axi_wvalid || o_m0_axi_bready || o_m0_axi_arvalid || o_m0_axi_rready
      || o_m1_axi_awvalid || o_m1_axi_wvalid || o_m1_axi_bready || o_m1_axi_arvalid || o_m1_axi_rready
      || (|o_quad_valid) || o_prim_valid));

  // PREADY, BREADY and RREADY are high outside reset
  a_ready_outside_reset :
  assert property (@(posedge i_clk) unit_rst_n_r[RESET_REGS] |-> o_pready && o_m0_axi_bready
      && o_m0_axi_rready && o_m1_axi_bready && o_m1_axi_rready);
`endif

endmodule
