// Baikonur-TBR top-level testbench

module tb_top;

  import bkn_pkg::*;
  import bkn_tb_pkg::*;
  import bkn_tb_model_pkg::*;
  import bkn_tb_scene_pkg::*;
  import bkn_tb_scoreboard_pkg::*;
  import bkn_tb_pass_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_WIDTH-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Triangle stream
  logic tri_tvalid;
  logic tri_tready;
  logic [TRI_TDATA_WIDTH-1:0] tri_tdata;
  logic [TRI_TUSER_WIDTH-1:0] tri_tuser;
  logic tri_tlast;

  // AXI managers
  logic awvalid[2], awready[2], awlock[2], wvalid[2], wready[2], wlast[2];
  logic bvalid[2], bready[2], arvalid[2], arready[2], arlock[2], rvalid[2], rready[2], rlast[2];
  axi_id_t awid[2], bid[2], arid[2], rid[2];
  addr_t awaddr[2], araddr[2];
  logic [7:0] awlen[2], arlen[2];
  logic [2:0] awsize[2], awprot[2], arsize[2], arprot[2];
  logic [1:0] awburst[2], arburst[2], bresp[2], rresp[2];
  logic [3:0] awcache[2], awqos[2], arcache[2], arqos[2];
  axi_data_t wdata[2], rdata[2];
  axi_strb_t wstrb[2];

  // Shader array ports
  logic [LANES-1:0] quad_valid;
  logic [LANES-1:0] quad_ready;
  quad_dispatch_t [LANES-1:0] quad;
  logic prim_valid;
  logic prim_ready;
  prim_planes_t prim;
  logic [LANES-1:0] ret_valid;
  quad_return_t [LANES-1:0] ret;

  bkn_top dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_irq(irq),
      .i_tri_tvalid(tri_tvalid),
      .o_tri_tready(tri_tready),
      .i_tri_tdata(tri_tdata),
      .i_tri_tuser(tri_tuser),
      .i_tri_tlast(tri_tlast),
      .o_m0_axi_awvalid(awvalid[0]),
      .i_m0_axi_awready(awready[0]),
      .o_m0_axi_awid(awid[0]),
      .o_m0_axi_awaddr(awaddr[0]),
      .o_m0_axi_awlen(awlen[0]),
      .o_m0_axi_awsize(awsize[0]),
      .o_m0_axi_awburst(awburst[0]),
      .o_m0_axi_awlock(awlock[0]),
      .o_m0_axi_awcache(awcache[0]),
      .o_m0_axi_awprot(awprot[0]),
      .o_m0_axi_awqos(awqos[0]),
      .o_m0_axi_wvalid(wvalid[0]),
      .i_m0_axi_wready(wready[0]),
      .o_m0_axi_wdata(wdata[0]),
      .o_m0_axi_wstrb(wstrb[0]),
      .o_m0_axi_wlast(wlast[0]),
      .i_m0_axi_bvalid(bvalid[0]),
      .o_m0_axi_bready(bready[0]),
      .i_m0_axi_bid(bid[0]),
      .i_m0_axi_bresp(bresp[0]),
      .o_m0_axi_arvalid(arvalid[0]),
      .i_m0_axi_arready(arready[0]),
      .o_m0_axi_arid(arid[0]),
      .o_m0_axi_araddr(araddr[0]),
      .o_m0_axi_arlen(arlen[0]),
      .o_m0_axi_arsize(arsize[0]),
      .o_m0_axi_arburst(arburst[0]),
      .o_m0_axi_arlock(arlock[0]),
      .o_m0_axi_arcache(arcache[0]),
      .o_m0_axi_arprot(arprot[0]),
      .o_m0_axi_arqos(arqos[0]),
      .i_m0_axi_rvalid(rvalid[0]),
      .o_m0_axi_rready(rready[0]),
      .i_m0_axi_rid(rid[0]),
      .i_m0_axi_rdata(rdata[0]),
      .i_m0_axi_rresp(rresp[0]),
      .i_m0_axi_rlast(rlast[0]),
      .o_m1_axi_awvalid(awvalid[1]),
      .i_m1_axi_awready(awready[1]),
      .o_m1_axi_awid(awid[1]),
      .o_m1_axi_awaddr(awaddr[1]),
      .o_m1_axi_awlen(awlen[1]),
      .o_m1_axi_awsize(awsize[1]),
      .o_m1_axi_awburst(awburst[1]),
      .o_m1_axi_awlock(awlock[1]),
      .o_m1_axi_awcache(awcache[1]),
      .o_m1_axi_awprot(awprot[1]),
      .o_m1_axi_awqos(awqos[1]),
      .o_m1_axi_wvalid(wvalid[1]),
      .i_m1_axi_wready(wready[1]),
      .o_m1_axi_wdata(wdata[1]),
      .o_m1_axi_wstrb(wstrb[1]),
      .o_m1_axi_wlast(wlast[1]),
      .i_m1_axi_bvalid(bvalid[1]),
      .o_m1_axi_bready(bready[1]),
      .i_m1_axi_bid(bid[1]),
      .i_m1_axi_bresp(bresp[1]),
      .o_m1_axi_arvalid(arvalid[1]),
      .i_m1_axi_arready(arready[1]),
      .o_m1_axi_arid(arid[1]),
      .o_m1_axi_araddr(araddr[1]),
      .o_m1_axi_arlen(arlen[1]),
      .o_m1_axi_arsize(arsize[1]),
      .o_m1_axi_arburst(arburst[1]),
      .o_m1_axi_arlock(arlock[1]),
      .o_m1_axi_arcache(arcache[1]),
      .o_m1_axi_arprot(arprot[1]),
      .o_m1_axi_arqos(arqos[1]),
      .i_m1_axi_rvalid(rvalid[1]),
      .o_m1_axi_rready(rready[1]),
      .i_m1_axi_rid(rid[1]),
      .i_m1_axi_rdata(rdata[1]),
      .i_m1_axi_rresp(rresp[1]),
      .i_m1_axi_rlast(rlast[1]),
      .o_quad_valid(quad_valid),
      .i_quad_ready(quad_ready),
      .o_quad(quad),
      .o_prim_valid(prim_valid),
      .i_prim_ready(prim_ready),
      .o_prim(prim),
      .i_ret_valid(ret_valid),
      .i_ret(ret)
  );

  for (genvar m = 0; m < 2; m++) begin : gen_memory
    bkn_tb_axi_mem #(
        .MANAGER(m)
    ) memory (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_awvalid(awvalid[m]),
        .o_awready(awready[m]),
        .i_awid(awid[m]),
        .i_awaddr(awaddr[m]),
        .i_awlen(awlen[m]),
        .i_awsize(awsize[m]),
        .i_awburst(awburst[m]),
        .i_awlock(awlock[m]),
        .i_awcache(awcache[m]),
        .i_awprot(awprot[m]),
        .i_awqos(awqos[m]),
        .i_wvalid(wvalid[m]),
        .o_wready(wready[m]),
        .i_wdata(wdata[m]),
        .i_wstrb(wstrb[m]),
        .i_wlast(wlast[m]),
        .o_bvalid(bvalid[m]),
        .i_bready(bready[m]),
        .o_bid(bid[m]),
        .o_bresp(bresp[m]),
        .i_arvalid(arvalid[m]),
        .o_arready(arready[m]),
        .i_arid(arid[m]),
        .i_araddr(araddr[m]),
        .i_arlen(arlen[m]),
        .i_arsize(arsize[m]),
        .i_arburst(arburst[m]),
        .i_arlock(arlock[m]),
        .i_arcache(arcache[m]),
        .i_arprot(arprot[m]),
        .i_arqos(arqos[m]),
        .o_rvalid(rvalid[m]),
        .i_rready(rready[m]),
        .o_rid(rid[m]),
        .o_rdata(rdata[m]),
        .o_rresp(rresp[m]),
        .o_rlast(rlast[m])
    );
  end

  bkn_tb_vertex vertex (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_tvalid(tri_tvalid),
      .i_tready(tri_tready),
      .o_tdata(tri_tdata),
      .o_tuser(tri_tuser),
      .o_tlast(tri_tlast)
  );

  bkn_tb_shader shader (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_quad_valid(quad_valid),
      .o_quad_ready(quad_ready),
      .i_quad(quad),
      .i_prim_valid(prim_valid),
      .o_prim_ready(prim_ready),
      .i_prim(prim),
      .o_ret_valid(ret_valid),
      .o_ret(ret)
  );

  bkn_tb_order_monitor order_monitor (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_quad_valid(quad_valid),
      .i_quad_ready(quad_ready),
      .i_quad(quad),
      .i_prim_valid(prim_valid),
      .i_prim_ready(prim_ready),
      .i_prim(prim),
      .i_ret_valid(ret_valid),
      .i_ret(ret),
      .i_retire_valid(dut.retire_valid),
      .i_retire(dut.retire),
      .i_retire_beat_valid(dut.retire_beat_valid),
      .i_retire_beat(dut.retire_beat)
  );

  bkn_tb_apb apb (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_psel(psel),
      .o_penable(penable),
      .o_pwrite(pwrite),
      .o_paddr(paddr),
      .o_pwdata(pwdata),
      .o_pstrb(pstrb),
      .o_pprot(pprot),
      .i_prdata(prdata),
      .i_pready(pready),
      .i_pslverr(pslverr)
  );

  bkn_tb_reset_check reset_check (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_pready(pready),
      .i_irq(irq),
      .i_tri_tready(tri_tready),
      .i_awvalid({awvalid[1], awvalid[0]}),
      .i_wvalid({wvalid[1], wvalid[0]}),
      .i_bready({bready[1], bready[0]}),
      .i_arvalid({arvalid[1], arvalid[0]}),
      .i_rready({rready[1], rready[0]}),
      .i_quad_valid(quad_valid),
      .i_prim_valid(prim_valid)
  );

  bkn_tb_watchdog watchdog (.i_clk(clk));

  localparam logic [31:0] IRQ_ERRORS = (1 << IRQ_DESC_ERROR_BIT) | (1 << IRQ_BUS_ERROR_BIT) |
      (1 << IRQ_PROTOCOL_ERROR_BIT);

  random_source random;
  string test_name;
  int unsigned ring_tail = 0;
  int unsigned passes_done = 0;

  // Accepted beats go to the reference model in stream order
  int unsigned beats_accepted = 0;
  int unsigned last_beats_accepted = 0;
  bit model_enabled = 1;

  always @(posedge clk) begin
    if (rst_n && tri_tvalid && tri_tready) begin
      beats_accepted++;
      if (tri_tlast) last_beats_accepted++;
      if (model_enabled) void'(bkn_dpi_push_beat(tri_tdata, tri_tuser, int'(tri_tlast)));
      watchdog.progress();
    end
  end

  // First store burst per tile of target 0, against the shader model's last return per tile
  pass_config_t current_pass;
  longint unsigned cycle = 0;
  longint unsigned tile_first_store[int unsigned];

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if ((|ret_valid) || (awvalid[0] && awready[0]) || (awvalid[1] && awready[1]) ||
          (arvalid[0] && arready[0]) || (arvalid[1] && arready[1]))
        watchdog.progress();
      for (int m = 0; m < 2; m++) begin
        if (awvalid[m] && awid[m] == AXI_ID_STORE && awaddr[m] >= current_pass.target_base[0]) begin
          automatic addr_t offset = awaddr[m] - current_pass.target_base[0];
          if (offset < addr_t'(current_pass.target_pitch[0] * current_pass.height)) begin
            automatic int unsigned y = offset / current_pass.target_pitch[0];
            automatic
            int unsigned
            x = (offset % current_pass.target_pitch[0]) / format_bytes_of(
                current_pass.target_format[0]
            );
            automatic
            int unsigned
            key = (y / tile_height_of(
                current_pass
            )) * 1024 + x / tile_width_of(
                current_pass
            );
            if (!tile_first_store.exists(key)) tile_first_store[key] = cycle;
          end
        end
      end
    end
  end

  // The pass that a test step runs, and how
  pass_config_t plan_pass;
  state_config_t plan_states[STATES];
  stream_beat_t plan_beats[$];
  bit plan_fetch_first;
  bit plan_lists;
  bit plan_done;
  bit plan_images;
  int unsigned plan_stop_after;
  int unsigned plan_quiet;
  bit plan_prefix_valid;
  stream_beat_t plan_prefix;

  function automatic void plan_defaults(int unsigned width, int unsigned height,
                                        int unsigned tile_size, int unsigned depth_format);
    plan_pass = pass_builder::make_pass(width, height, tile_size, depth_format,
                                        32'h0000_0100 + passes_done);
    foreach (plan_states[s]) plan_states[s] = default_state();
    plan_beats.delete();
    plan_fetch_first = 0;
    plan_lists = 1;
    plan_done = 1;
    plan_images = 1;
    plan_stop_after = 0;
    plan_quiet = 500;
    plan_prefix_valid = 0;
  endfunction

  function automatic void set_memory(int unsigned latency_min, int unsigned latency_max,
                                     int unsigned ready_percent, int unsigned gap_percent);
    gen_memory[0].memory.latency_min   = latency_min;
    gen_memory[0].memory.latency_max   = latency_max;
    gen_memory[0].memory.ready_percent = ready_percent;
    gen_memory[0].memory.gap_percent   = gap_percent;
    gen_memory[1].memory.latency_min   = latency_min;
    gen_memory[1].memory.latency_max   = latency_max;
    gen_memory[1].memory.ready_percent = ready_percent;
    gen_memory[1].memory.gap_percent   = gap_percent;
  endfunction

  function automatic int unsigned write_bursts(axi_id_t first, axi_id_t last);
    int unsigned bursts = 0;
    for (int id = first; id <= last; id++)
    bursts += gen_memory[0].memory.write_bursts[id] + gen_memory[1].memory.write_bursts[id];
    return bursts;
  endfunction

  function automatic void print_memory_figures();
    note("memory", $sformatf(
         "m0: up to %0d reads and %0d writes outstanding; m1: up to %0d reads and %0d writes outstanding",
         gen_memory[0].memory.max_reads_outstanding,
         gen_memory[0].memory.max_writes_outstanding,
         gen_memory[1].memory.max_reads_outstanding,
         gen_memory[1].memory.max_writes_outstanding
         ));
    note("memory", $sformatf(
         "write bursts: %0d binning, %0d flush, %0d store",
         write_bursts(
             AXI_ID_BIN, AXI_ID_BIN
         ),
         write_bursts(
             AXI_ID_FLUSH, AXI_ID_FLUSH
         ),
         write_bursts(
             AXI_ID_STORE, AXI_ID_STORE
         )
         ));
  endfunction

  // Binning is over when no binning write has been issued for a while and none is in flight
  function automatic bit binning_quiet(int unsigned quiet_cycles);
    longint unsigned last_write = 0;
    for (int id = AXI_ID_BIN; id <= AXI_ID_FLUSH; id++) begin
      if (gen_memory[0].memory.last_write_cycle[id] > last_write)
        last_write = gen_memory[0].memory.last_write_cycle[id];
      if (gen_memory[1].memory.last_write_cycle[id] > last_write)
        last_write = gen_memory[1].memory.last_write_cycle[id];
    end
    return gen_memory[0].memory.cycle - last_write >= quiet_cycles && writes_in_flight.size() == 0;
  endfunction

  // APB accesses
  task automatic register_write(logic [11:0] address, logic [31:0] data);
    apb.write_ok(address, data);
  endtask

  task automatic register_read(logic [11:0] address, output logic [31:0] data);
    apb.read_ok(address, data);
  endtask

  task automatic setup_ring();
    // Clear ENABLE first, because the ring registers refuse writes while it is set
    register_write(REG_CTRL, 32'h0);
    register_write(REG_RING_BASE_LO, RING_BASE[31:0]);
    register_write(REG_RING_BASE_HI, 32'(RING_BASE[39:32]));
    register_write(REG_RING_SIZE, RING_ENTRIES);
    register_write(REG_IRQ_ENABLE, 32'h7f);
    register_write(REG_CTRL, 32'h1);
  endtask

  // Run the planned pass: submit, stream, then check lists, completion and images
  task automatic execute_plan();
    int unsigned lasts = last_beats_accepted + 1;
    int unsigned flush_bursts;
    int refused;
    logic [31:0] data;

    current_pass = plan_pass;
    shader.tile_last_return.delete();
    tile_first_store.delete();
    refused = pass_builder::load(plan_pass, plan_states, ring_tail, random);
    if (refused != 0) fail("test", $sformatf("the model refused the descriptor (0x%0h)", refused));

    // A beat that the block took before the pass existed comes first
    if (plan_prefix_valid) void'(bkn_dpi_push_beat(plan_prefix.tdata, plan_prefix.tuser, 0));
    shader.set_modes(0, plan_pass, plan_states);
    shader.set_modes(1, plan_pass, plan_states);
    shader.tile_width  = tile_width_of(plan_pass);
    shader.tile_height = tile_height_of(plan_pass);
    pass_builder::describe(plan_pass);
    ring_tail = (ring_tail + 1) % RING_ENTRIES;
    register_write(REG_RING_TAIL, ring_tail);

    // Stream, after the fetch when the step measures the stream
    if (plan_fetch_first) begin
      do register_read(REG_RING_HEAD, data); while (data != ring_tail);
      gen_memory[0].memory.clear_figures();
      gen_memory[1].memory.clear_figures();
      vertex.clear_figures();
    end
    flush_bursts = write_bursts(AXI_ID_FLUSH, AXI_ID_FLUSH);
    foreach (plan_beats[i]) vertex.push(plan_beats[i]);
    if (plan_stop_after != 0) begin
      repeat (plan_stop_after) @(posedge clk);
      return;
    end
    while (last_beats_accepted < lasts) @(posedge clk);
    if (bkn_dpi_finish_pass() != 0) fail("test", "the model had no pass open");
    note("test", $sformatf(
         "stream taken: model counts %0d triangles, %0d culled, %0d hits, %0d large",
         bkn_dpi_counter(
             1
         ),
         bkn_dpi_counter(
             2
         ),
         bkn_dpi_counter(
             3
         ),
         bkn_dpi_counter(
             4
         )
         ));

    // Lists are read once the headers (flush stream) have been written and all is quiet
    if (plan_lists) begin
      while (write_bursts(
          AXI_ID_FLUSH, AXI_ID_FLUSH
      ) == flush_bursts || !binning_quiet(
          plan_quiet
      ))
      @(posedge clk);
      void'(check_lists(plan_pass));
    end
    if (!plan_done) return;

    // Completion, then the stored buffers
    while (!irq) @(posedge clk);
    register_read(REG_IRQ_STATUS, data);
    if (data & IRQ_ERRORS) fail("test", $sformatf("IRQ_STATUS 0x%02h", data));
    if (!data[IRQ_PASS_DONE_BIT])
      fail("test", $sformatf("interrupt without PASS_DONE (0x%02h)", data));
    register_write(REG_IRQ_STATUS, data);
    register_read(REG_LAST_PASS_ID, data);
    if (data != plan_pass.pass_id)
      fail("test", $sformatf("LAST_PASS_ID 0x%0h, expected 0x%0h", data, plan_pass.pass_id));
    passes_done++;
    note("test", $sformatf("pass 0x%0h done", plan_pass.pass_id));
    if (plan_images) void'(check_images(plan_pass));
  endtask

  // Ordering test helpers
  function automatic state_config_t order_state(bit late, int unsigned targets);
    state_config_t state = default_state();
    state.depth_enable = 1;
    state.depth_func = 7;
    state.depth_write = 1;
    state.stencil_enable = 1;
    state.pass_op = '{6, 6};
    state.writes_depth = late;
    state.may_discard = late;
    for (int t = 0; t < targets; t++) begin
      state.blend_enable[t] = 1;
      state.src_color[t] = 6;
      state.dst_color[t] = 7;
      state.src_alpha[t] = 1;
      state.dst_alpha[t] = 7;
    end
    return state;
  endfunction

  // Size scratch for the step's targets, then set the shader's return order and the monitor
  function automatic void order_setup(return_order_e order, int unsigned latency_min,
                                      int unsigned latency_max, int unsigned hold_quiet,
                                      bit hold_repeat);
    plan_pass.scratch_bytes = scratch_area_bytes(plan_pass);
    shader.return_order = order;
    shader.latency_min = latency_min;
    shader.latency_max = latency_max;
    shader.hold_quiet = hold_quiet;
    shader.hold_repeat = hold_repeat;
    shader.script_arm(0);
    shader.clear_figures();
    order_monitor.quiet_clocks = (hold_quiet > 100) ? hold_quiet - 50 : 400;
    order_monitor.clear_figures();
  endfunction

  // Raster rate passes: depth always passing, 100-clock memory, shader 64 to 256 clocks
  function automatic void raster_plan(int unsigned tile_size, int unsigned size);
    plan_defaults(size, size, tile_size, 1);
    plan_states[0].depth_enable = 1;
    plan_states[0].depth_func   = 7;
    set_memory(100, 100, 100, 0);
    shader.latency_min   = 64;
    shader.latency_max   = 256;
    shader.ready_percent = 100;
    shader.gap_percent   = 0;
    shader.clear_figures();
    vertex.gap_percent = 0;
  endfunction

  // Random stencil state on both faces
  function automatic state_config_t random_stencil(state_config_t state);
    for (int f = 0; f < 2; f++) begin
      state.stencil_func[f] = random.range(0, 7);
      state.fail_op[f] = random.range(0, 7);
      state.depth_fail_op[f] = random.range(0, 7);
      state.pass_op[f] = random.range(0, 7);
      state.reference[f] = 8'(random.next());
      state.read_mask[f] = 8'(random.next());
      state.write_mask[f] = 8'(random.next());
    end
    return state;
  endfunction

  // Steps of each test; a step returns 0 once the test has no more passes
  function automatic bit prepare(string name, int unsigned step);
    case (name)
      "bin_limits": begin
        if (step > 1) return 0;
        plan_defaults(2048, 2048, step ? 2 : 0, 0);
        plan_pass.large_threshold = step ? 100 : 0;
        plan_pass.color_discard = 4'h1;
        plan_done = 0;
        void'(load_scene("dv/tests/cases/coordinate_limits.scene", plan_beats));
      end
      "bin_edges": begin
        if (step > 1) return 0;
        plan_defaults(256, 128, step, 0);
        plan_pass.color_discard = 4'h1;
        plan_done = 0;
        void'(load_scene("dv/tests/cases/tile_edges.scene", plan_beats));
      end
      "bin_large": begin
        if (step > 0) return 0;
        plan_defaults(1024, 768, 2, 0);
        plan_pass.large_threshold = 64;
        plan_pass.color_discard = 4'h1;
        plan_done = 0;
        void'(load_scene("dv/tests/cases/large_primitive.scene", plan_beats));
      end
      "bin_random": begin
        if (step > 0) return 0;
        plan_defaults(512, 384, 1, 0);
        plan_states[1].cull = 2;
        plan_states[2].cull = 1;
        plan_states[2].front_negative = 1;
        plan_pass.state_count = 3;
        plan_pass.large_threshold = 12;
        plan_pass.scissor_x0 = 40;
        plan_pass.scissor_y0 = 24;
        plan_pass.scissor_x1 = 470;
        plan_pass.scissor_y1 = 360;
        plan_pass.color_discard = 4'h1;
        plan_done = 0;
        random_scene(random, 1500, 576, 448, 1, 20000, 4, plan_beats);
      end
      "bin_rate": begin
        if (step > 0) return 0;
        plan_defaults(1024, 512, 0, 0);
        plan_pass.color_discard = 4'h1;
        plan_done = 0;
        plan_fetch_first = 1;
        two_tile_scene(random, 4000, 64, 32, 16, 16, plan_beats);
        set_memory(100, 100, 100, 0);
        vertex.gap_percent   = 0;
        shader.ready_percent = 100;
      end
      "bin_rate_mesh": begin
        if (step > 0) return 0;
        plan_defaults(1024, 512, 0, 0);
        plan_pass.color_discard = 4'h1;
        plan_done = 0;
        plan_fetch_first = 1;
        mesh_walk_scene(random, 4000, 64, 32, plan_beats);
        set_memory(100, 100, 100, 0);
        vertex.gap_percent   = 0;
        shader.ready_percent = 100;
      end
      "pass_directed": begin
        if (step > 1) return 0;
        plan_defaults(128, 96, 0, 1);
        plan_states[0].depth_enable = 1;
        plan_states[0].depth_func = 1;
        plan_states[0].depth_write = 1;
        plan_states[1] = plan_states[0];
        plan_states[1].depth_func = 7;
        plan_states[1].depth_write = 0;
        plan_states[1].blend_enable[0] = 1;
        plan_states[1].src_color[0] = 1;
        plan_states[1].dst_color[0] = 1;
        plan_states[1].src_alpha[0] = 1;
        plan_states[1].dst_alpha[0] = 1;
        plan_pass.state_count = 2;
        if (step == 0) begin
          void'(load_scene("dv/tests/cases/pass_directed.scene", plan_beats));
        end else begin
          // Additive blending over a mesh on tile boundaries shows a sample hit twice or missed
          tile_mesh_scene(8, 6, 16, 16, 1, plan_beats);
          foreach (plan_beats[i]) plan_beats[i].tuser[37:32] = 6'd1;
        end
      end
      "pass_random": begin
        if (step > 0) return 0;
        plan_defaults(256, 192, 0, 1);
        for (int s = 0; s < 4; s++) begin
          plan_states[s].depth_enable = 1;
          plan_states[s].depth_write = (s != 3);
          plan_states[s].stencil_enable = (s >= 2);
          plan_states[s].cull = (s == 1) ? 2 : 0;
          plan_states[s] = random_stencil(plan_states[s]);
        end
        plan_states[0].depth_func = 1;
        plan_states[1].depth_func = 3;
        plan_states[2].depth_func = 6;
        plan_states[3].depth_func = 5;
        plan_pass.state_count = 4;
        plan_pass.stencil_clear = 8'h80;
        plan_pass.depth_clear = 32'h3f40_0000;
        random_scene(random, 600, 256, 192, 16, 1024, 4, plan_beats);
      end
      "pass_blend": begin
        if (step > 0) return 0;
        plan_defaults(128, 128, 0, 1);
        for (int s = 0; s < STATES; s++) begin
          plan_states[s].blend_enable[0] = 1;
          plan_states[s].src_color[0] = s % 15;
          plan_states[s].dst_color[0] = (s + 7) % 15;
          plan_states[s].src_alpha[0] = (s / 15 + s) % 15;
          plan_states[s].dst_alpha[0] = (2 * s + 1) % 15;
          plan_states[s].color_equation[0] = s % 5;
          plan_states[s].alpha_equation[0] = (s / 5) % 5;
          plan_states[s].color_mask[0] = (s % 7 == 6) ? 4'(s) : 4'hf;
          for (int c = 0; c < 4; c++)
          plan_states[s].blend_constant[c] = 32'h3e00_0000 + 32'(s << 18) + 32'(c << 20);
        end
        plan_pass.state_count = STATES;
        plan_pass.color_load  = 4'h1;
        random_scene(random, 800, 128, 128, 16, 600, STATES, plan_beats);
      end
      "pass_discard": begin
        if (step > 0) return 0;
        plan_defaults(64, 64, 0, 1);
        plan_states[0].may_discard  = 1;
        plan_states[0].depth_enable = 1;
        plan_states[0].depth_func   = 7;
        plan_states[0].depth_write  = 1;
        void'(load_scene("dv/tests/cases/discard_tile.scene", plan_beats));
      end
      // Ordering tests
      "order_reverse": begin
        // Steps: one target early, one target late, four targets early, four targets late
        if (step > 3) return 0;
        plan_defaults(32, 32, 0, 1);
        plan_pass.targets = (step >= 2) ? 4 : 1;
        plan_states[0] = order_state(step % 2, plan_pass.targets);
        for (int i = 0; i < 64; i++) begin
          push_quad_triangle(5, 3, 3, kept_prim_id(32'h100 * i, 0, 10, 6), 0,
                             32'h3e80_0000 + 32'(i << 16), i == 63, plan_beats);
        end
        order_setup(RETURN_NEWEST, 64, 256, 300, 1);
      end
      "order_discard": begin
        // A tile discarded in full, with two and with four targets, stencil and shader depth
        if (step > 1) return 0;
        plan_defaults(64, 64, 0, 1);
        plan_pass.targets = step ? 4 : 2;
        plan_states[0] = order_state(1, plan_pass.targets);
        plan_states[0].stencil_func[0] = 7;
        plan_states[0].pass_op[0] = 2;
        plan_states[0].fail_op[0] = 5;
        plan_states[0].depth_fail_op[0] = 5;
        plan_states[0].reference[0] = 8'h5a;
        plan_states[0].stencil_func[1] = 7;
        plan_states[0].pass_op[1] = 2;
        plan_states[0].reference[1] = 8'ha5;
        plan_pass.stencil_clear = 8'h11;
        void'(load_scene("dv/tests/cases/discard_tile.scene", plan_beats));
        order_setup(step ? RETURN_NEWEST : RETURN_RANDOM, 1, 400, 0, 0);
      end
      "order_random": begin
        // Steps: one, two and four targets, newest first or random, latency 1 to 400
        if (step > 3) return 0;
        plan_defaults(64, 64, 0, 1);
        plan_pass.targets = (step == 0) ? 1 : (step == 1) ? 2 : 4;
        for (int s = 0; s < 4; s++) begin
          plan_states[s] = order_state(s != 0, plan_pass.targets);
          plan_states[s].may_discard = (s == 1 || s == 3);
          plan_states[s].writes_depth = (s >= 2);
          plan_states[s].depth_func = (s == 2) ? 7 : 3;
          plan_states[s] = random_stencil(plan_states[s]);
        end
        plan_pass.state_count = 4;
        plan_pass.stencil_clear = 8'h80;
        plan_pass.depth_clear = 32'h3f40_0000;
        random_scene(random, 500, 64, 64, 8, 400, 4, plan_beats);
        order_setup(step == 3 ? RETURN_RANDOM : RETURN_NEWEST, 1, 400, 0, 0);
      end
      "order_credits": begin
        // Steps: four positions with one and with four targets, sixteen positions with two
        if (step > 2) return 0;
        plan_defaults(32, 32, 0, 1);
        plan_pass.targets = (step == 0) ? 1 : (step == 1) ? 4 : 2;
        plan_states[0] = order_state(0, plan_pass.targets);
        for (int i = 0; i < 400; i++) begin
          int unsigned spot = (step == 2) ? i % 16 : i % 4;
          int unsigned qx = 2 + spot % 4;
          int unsigned qy = 2 + spot / 4 + ((step == 2) ? 0 : spot / 2);
          push_quad_triangle(qx, qy, 2, 32'(i), 0, 32'h3e80_0000 + 32'(i << 12), i == 399,
                             plan_beats);
        end
        order_setup(RETURN_NEWEST, 64, 256, 500, 0);
      end
      "raster_rate_16x16", "raster_rate_32x32": begin
        // Steps: 16-, 64-, 256- and 1,024-pixel triangles
        int unsigned area = 16 << (2 * step);
        if (step > 3) return 0;
        raster_plan(name == "raster_rate_16x16" ? 0 : 2, 256);
        sized_scene(random, 64_000 / area + 16, 256, 256, area, plan_beats);
      end
      "order_parked_bound", "order_late_retire": begin
        // Early and late states mixed. The bound test overlaps heavily, with one and two targets,
        // and returns newest first. The late retire test overlaps little and returns at random.
        bit bound = (name == "order_parked_bound");
        int unsigned size = bound ? 64 : 256;
        if (step > (bound ? 1 : 0)) return 0;
        plan_defaults(size, size, 0, 1);
        plan_pass.targets = step + 1;
        plan_states[0] = order_state(0, plan_pass.targets);
        plan_states[1] = order_state(1, plan_pass.targets);
        plan_pass.state_count = 2;
        random_scene(random, bound ? 400 : 300, size, size, 16, bound ? 200 : 64, 2, plan_beats);
        order_setup(bound ? RETURN_NEWEST : RETURN_RANDOM, 64, 256, 0, 0);
      end
      "order_two_target_stencil": begin
        // Two targets, may_discard and stencil INCR_SAT on pass and depth fail
        if (step > 1) return 0;
        plan_defaults(64, 64, 0, 1);
        plan_pass.targets = 2;
        plan_states[0] = order_state(1, 2);
        plan_states[0].depth_func = 1;
        plan_states[0].pass_op = '{3, 3};
        plan_states[0].depth_fail_op = '{6, 6};
        random_scene(random, 300, 64, 64, 16, 300, 1, plan_beats);
        order_setup(step ? RETURN_RANDOM : RETURN_NEWEST, 1, 300, 0, 0);
      end
      "order_wake_run", "order_wake_interval": begin
        // A parked quad woken ahead of a dense run of unparked interval-1 beats on its lane.
        // In order_wake_interval the parked quad blends into an R32F target, so its interval is 2.
        bit wide = (name == "order_wake_interval");
        if (step > 0) return 0;
        plan_defaults(128, 64, 2, 1);
        plan_states[0] = order_state(0, 1);
        plan_states[1] = plan_states[0];
        if (wide) begin
          plan_pass.target_format[0] = 3;
          plan_pass.target_clear[0] = 64'h3e80_0000;
          plan_states[0].blend_enable[0] = 1;
          plan_states[1].blend_enable[0] = 0;
        end
        plan_pass.state_count = 2;
        push_quad_triangle(4, 6, 2, 32'h10, 1, 32'h3f00_0000, 0, plan_beats);
        push_quad_triangle(4, 6, 2, 32'h11, 0, 32'h3e80_0000, 0, plan_beats);
        for (int i = 0; i < 200; i++) begin
          push_quad_triangle(2 * (i % 32), 2 * (i / 32) + 10, 2, 32'h100 + 32'(i), 1,
                             32'h3e00_0000, i == 199, plan_beats);
        end
        order_setup(RETURN_RANDOM, 1, 1, 0, 0);
        shader.script_arm(202);
        shader.script_beat(0, 2, 0);
        shader.script_beat(0, 1, 20);
        for (int i = 0; i < 200; i++) shader.script_beat(0, 3 + i, 0);
      end
      "order_beat_parked": begin
        // Two targets, quads A, B and C at one position. B's first beat parks behind A, and its
        // second beat comes g clocks after A's last, before or after C's first beat. B fails its
        // depth test in the even steps and passes in the odd ones.
        int unsigned gaps[10] = '{0, 1, 2, 3, 4, 5, 6, 8, 11, 16};
        int unsigned gap = gaps[(step / 4) % 10];
        bit c_first = step[1];
        logic [31:0] b_depth = step[0] ? 32'h3e00_0000 : 32'h3f40_0000;
        if (step >= 40) return 0;
        plan_defaults(32, 32, 0, 1);
        plan_pass.targets = 2;
        plan_states[0] = order_state(1, 2);
        plan_states[0].depth_func = 1;
        plan_states[0].pass_op = '{6, 6};
        plan_states[0].depth_fail_op = '{3, 3};
        push_quad_triangle(3, 5, 2, kept_prim_id(32'h1000 + 32'(step << 8), 0, 6, 10), 0,
                           32'h3f00_0000, 0, plan_beats);
        push_quad_triangle(3, 5, 2, kept_prim_id(32'h1040 + 32'(step << 8), 0, 6, 10), 0,
                           b_depth, 0, plan_beats);
        push_quad_triangle(3, 5, 2, kept_prim_id(32'h1080 + 32'(step << 8), 0, 6, 10), 0,
                           32'h3d00_0000, 1, plan_beats);
        note("order", $sformatf("B's second beat %0d clocks after A's last, %0s C's first beat, B %0s",
                                gap, c_first ? "after" : "before", step[0] ? "passes" : "fails"));
        order_setup(RETURN_RANDOM, 1, 1, 0, 0);
        shader.script_arm(3);
        shader.script_beat(3, 2, 0);
        shader.script_beat(3, 1, 0);
        shader.script_beat(3, 1, 0);
        if (c_first) begin
          shader.script_beat(3, 3, gap);
          shader.script_beat(3, 2, 0);
        end else begin
          shader.script_beat(3, 2, gap);
          shader.script_beat(3, 3, 0);
        end
        shader.script_beat(3, 3, 0);
      end
      "raster_rate": begin
        if (step > 0) return 0;
        raster_plan(2, 512);
        random_scene(random, 1500, 512, 512, 16, 1024, 1, plan_beats);
      end
      "retire_store": begin
        if (step > 0) return 0;
        plan_defaults(256, 256, 0, 1);
        random_scene(random, 400, 256, 256, 16, 1024, 1, plan_beats);
        set_memory(20, 20, 100, 0);
      end
      default: begin
        fail("test", {"unknown test ", name});
        return 0;
      end
    endcase
    if (plan_beats.size() == 0) begin
      fail("test", "no beats planned");
      return 0;
    end
    return 1;
  endfunction

  // Figures of each step
  function automatic void measure(string name);
    case (name)
      // Ordering tests
      "order_reverse", "order_discard", "order_random", "order_credits", "order_parked_bound",
          "order_late_retire", "order_two_target_stencil", "order_wake_run", "order_wake_interval",
          "order_beat_parked": begin
        note("order", $sformatf(
             "%0d quads, %0d behind an earlier quad at their position, %0d returned out of order",
             order_monitor.quads_taken,
             order_monitor.quads_parked,
             shader.out_of_order_returns
             ));
        note("order", $sformatf(
             "credits in use: at most %0d seen at the ports, %0d from the retire notices (pool %0d)",
             order_monitor.max_credits_lower,
             order_monitor.max_credits_exact,
             PARK_CREDITS
             ));
        if (order_monitor.woken_measured != 0)
          note("order", $sformatf(
               "parked quads: %0d woken, worst %0d cycles from the predecessor's retire with %0d beats ahead; least slack %0d cycles (%0d against %0d)",
               order_monitor.woken_measured,
               order_monitor.worst_wake_delay,
               order_monitor.worst_wake_ahead,
               order_monitor.worst_wake_slack,
               order_monitor.worst_slack_delay,
               order_monitor.wake_bound(
                   order_monitor.worst_slack_ahead
               )
               ));
        note("order", $sformatf(
             "unparked quads, last return to retire notice: early worst %0d over %0d, late worst %0d over %0d (last retire beat: %0d and %0d)",
             order_monitor.worst_unparked[0],
             order_monitor.unparked_measured[0],
             order_monitor.worst_unparked[1],
             order_monitor.unparked_measured[1],
             order_monitor.worst_unparked_beat[0],
             order_monitor.worst_unparked_beat[1]
             ));
        if (order_monitor.quads_taken == 0) fail("order", "no quad dispatched");
        if (name == "order_reverse") begin
          longint unsigned position = {10'd5, 10'd3};
          int unsigned count = shader.positions.exists(position) ? shader.positions[position] : 0;

          // Four-target quads take the whole pool 32 at a time, so a later batch can start unparked
          int unsigned least = (plan_pass.targets == 1) ? 63 : PARK_CREDITS / plan_pass.targets;
          if (count != 64) fail("order", $sformatf("%0d quads at quad (5, 3), expected 64", count));
          if (order_monitor.quads_parked < least)
            fail("order", $sformatf(
                 "%0d quads parked, expected at least %0d", order_monitor.quads_parked, least));
        end
        if (name == "order_credits") begin
          int unsigned short_at = PARK_CREDITS - plan_pass.targets;
          note("order", $sformatf(
               "first stall: %0d credits in use with %0d of %0d quads dispatched, %0d target(s)",
               order_monitor.first_quiet_credits,
               order_monitor.first_quiet_quads,
               order_monitor.quads_taken,
               plan_pass.targets
               ));
          if (!order_monitor.first_quiet_seen) fail("order", "dispatch never stalled");
          else if (order_monitor.first_quiet_credits <= short_at ||
                   order_monitor.first_quiet_quads >= order_monitor.quads_taken)
            fail("order", $sformatf(
                 "dispatch stalled with %0d credits in use and %0d quads to go",
                 order_monitor.first_quiet_credits,
                 order_monitor.quads_taken - order_monitor.first_quiet_quads
                 ));
        end
        if (name == "order_parked_bound" || name == "order_wake_run" ||
            name == "order_wake_interval" || name == "order_beat_parked") begin
          if (order_monitor.woken_measured == 0) fail("order", "no parked quad was woken");
        end
        if (name == "order_late_retire") begin
          for (int late = 0; late < 2; late++) begin
            if (order_monitor.unparked_measured[late] == 0)
              fail("order", $sformatf("no unparked %0s quad measured", late ? "late" : "early"));
            if (order_monitor.worst_unparked[late] > 10)
              fail("order", $sformatf(
                   "an unparked %0s quad retired %0d cycles after its return, above 10",
                   late ? "late" : "early",
                   order_monitor.worst_unparked[late]
                   ));
          end
        end
      end
      "bin_rate", "bin_rate_mesh": begin
        real rate = vertex.rate(64);
        int unsigned bursts = write_bursts(AXI_ID_BIN, AXI_ID_FLUSH);
        note("bin_rate", $sformatf(
             "%0.3f triangles per clock over %0d triangles (from beat 64), at most 2 tiles each, memory latency 100, no backpressure",
             rate,
             plan_beats.size()
             ));
        note("bin_rate", $sformatf(
             "%0.3f write bursts per triangle (%0d bursts)",
             $itor(
                 bursts
             ) / $itor(
                 plan_beats.size()
             ),
             bursts
             ));
        if (rate < 0.99)
          fail("bin_rate", $sformatf("binning rate %0.3f, below one triangle per clock", rate));
      end
      "raster_rate", "raster_rate_16x16", "raster_rate_32x32": begin
        longint unsigned span = shader.last_dispatch_cycle - shader.first_dispatch_cycle;
        real quad_rate = 4.0 * $itor(shader.quads_dispatched) / $itor(span);
        real pixel_rate = $itor(bkn_dpi_counter(6)) / $itor(span);
        note("raster_rate", $sformatf(
             "%0.2f pixels per clock (4 per quad) over %0d quads in %0d cycles, %0.2f covered samples per clock",
             quad_rate,
             shader.quads_dispatched,
             span,
             pixel_rate
             ));
        if (name == "raster_rate")
          note("raster_rate",
               "conditions: 1x, RGBA8, D24S8, 32x32 tiles, 16- to 1024-pixel triangles, shader 64-256 cycles out of order, memory 100 cycles");
        else
          note("raster_rate", $sformatf(
               "conditions: 1x, RGBA8, D24S8, %0dx%0d tiles, %0d right triangles of %0d pixels (%0.1f samples covered each) on 256 x 256 pixels, shader 64-256 cycles out of order, memory 100 cycles",
               tile_width_of(
                   plan_pass
               ),
               tile_height_of(
                   plan_pass
               ),
               plan_beats.size(),
               16 << (2 * (passes_done - 1)),
               $itor(
                   bkn_dpi_counter(6)
               ) / $itor(
                   plan_beats.size()
               )
               ));
        if (quad_rate < 0.85 * 16)
          fail("raster_rate", $sformatf("%0.2f pixels per clock, below 13.6", quad_rate));
      end
      "retire_store": begin
        longint unsigned worst = 0;
        longint unsigned total = 0;
        int unsigned tiles = 0;
        foreach (tile_first_store[key]) begin
          if (shader.tile_last_return.exists(key)) begin
            longint unsigned delay = tile_first_store[key] - shader.tile_last_return[key];
            if (delay > worst) worst = delay;
            total += delay;
            tiles++;
          end
        end
        if (tiles == 0) begin
          fail("retire_store", "no tile with both a return and a store");
        end else begin
          note("retire_store", $sformatf(
               "last return to first store burst: worst %0d, mean %0.1f cycles over %0d tiles (memory 20 cycles, no backpressure)",
               worst,
               $itor(
                   total
               ) / $itor(
                   tiles
               ),
               tiles
               ));
          if (worst > 50)
            fail("retire_store", $sformatf(
                 "a tile's store started %0d cycles after its last return, above 10 for retire and 40 for the store start",
                 worst
                 ));
        end
      end
      default: ;
    endcase
  endfunction

  // Registers: every register's reset value and access type
  typedef struct packed {
    logic [11:0] address;
    logic [31:0] reset_value;
    logic        writable;
  } register_t;

  localparam register_t REGISTERS[24] = '{
      '{REG_ID, BKN_ID_VALUE, 0},
      '{REG_VERSION, BKN_VERSION_VALUE, 0},
      '{REG_CTRL, 32'h0, 1},
      '{REG_STATUS, 32'h0, 0},
      '{REG_IRQ_STATUS, 32'h0, 1},
      '{REG_IRQ_ENABLE, 32'h0, 1},
      '{REG_RING_BASE_LO, 32'h0, 1},
      '{REG_RING_BASE_HI, 32'h0, 1},
      '{REG_RING_SIZE, 32'h1, 1},
      '{REG_RING_HEAD, 32'h0, 0},
      '{REG_RING_TAIL, 32'h0, 1},
      '{REG_PASS_DONE_COUNT, 32'h0, 0},
      '{REG_DESC_ERROR_COUNT, 32'h0, 0},
      '{REG_ABORT_COUNT, 32'h0, 0},
      '{REG_SEGMENT_COUNT, 32'h0, 0},
      '{REG_LAST_PASS_ID, 32'h0, 0},
      '{REG_ERROR_INFO, 32'h0, 0},
      '{REG_QOS, 32'h004c_0480, 1},
      '{REG_QOS_OVERRIDE, 32'h0, 1},
      '{REG_PERF_TRIANGLES, 32'h0, 0},
      '{REG_PERF_CULLED, 32'h0, 0},
      '{REG_PERF_HITS, 32'h0, 0},
      '{REG_PERF_QUADS, 32'h0, 0},
      '{REG_PERF_TILES, 32'h0, 0}
  };

  localparam logic [11:0] UNDEFINED[12] = '{
      12'h018,
      12'h01c,
      12'h034,
      12'h03c,
      12'h058,
      12'h05c,
      12'h068,
      12'h07c,
      12'h094,
      12'h100,
      12'h800,
      12'hffc
  };

  // Scripted accesses: write, then read back through a mask against an expected value
  typedef struct {
    logic [11:0] address;
    bit          write;
    logic [31:0] data;
    logic [3:0]  strobes;
    bit          error;
    logic [31:0] mask;
    string       what;
  } access_t;

  function automatic void add_access(
      ref access_t script[$], input logic [11:0] address, input bit write, input logic [31:0] data,
      input logic [3:0] strobes, input bit error, input logic [31:0] mask, input string what);
    access_t access;
    access.address = address;
    access.write = write;
    access.data = data;
    access.strobes = strobes;
    access.error = error;
    access.mask = mask;
    access.what = what;
    script.push_back(access);
  endfunction

  function automatic void register_script(ref access_t script[$]);
    // Read-write fields and strobes
    add_access(script, REG_IRQ_ENABLE, 1, 32'h7f, 4'hf, 0, 0, "IRQ_ENABLE write");
    add_access(script, REG_IRQ_ENABLE, 0, 32'h7f, 0, 0, 32'h7f, "IRQ_ENABLE read back");
    add_access(script, REG_IRQ_ENABLE, 1, 32'h0, 4'hf, 0, 0, "IRQ_ENABLE clear");
    add_access(script, REG_RING_BASE_LO, 1, 32'h1234_56ff, 4'hf, 0, 0, "RING_BASE_LO write");
    add_access(script, REG_RING_BASE_LO, 0, 32'h1234_5600, 0, 0, 32'hffff_ffff,
               "RING_BASE_LO low byte reads 0");
    add_access(script, REG_RING_BASE_HI, 1, 32'ha5, 4'hf, 0, 0, "RING_BASE_HI write");
    add_access(script, REG_RING_BASE_HI, 0, 32'ha5, 0, 0, 32'hff, "RING_BASE_HI read back");
    add_access(script, REG_RING_SIZE, 1, 32'h10, 4'hf, 0, 0, "RING_SIZE write");
    add_access(script, REG_RING_SIZE, 0, 32'h10, 0, 0, 32'hffff, "RING_SIZE read back");
    add_access(script, REG_QOS, 1, 32'h00ab_cdef, 4'hf, 0, 0, "QOS write");
    add_access(script, REG_QOS, 0, 32'h00ab_cdef, 0, 0, 32'h00ff_ffff, "QOS read back");
    add_access(script, REG_QOS, 1, 32'h0012_3456, 4'b0010, 0, 0, "QOS write of byte 1 alone");
    add_access(script, REG_QOS, 0, 32'h00ab_34ef, 0, 0, 32'h00ff_ffff, "QOS after a strobed write");
    add_access(script, REG_QOS, 1, 32'h004c_0480, 4'hf, 0, 0, "QOS restore");
    add_access(script, REG_QOS_OVERRIDE, 1, 32'h3f, 4'hf, 0, 0, "QOS_OVERRIDE write");
    add_access(script, REG_QOS_OVERRIDE, 0, 32'h3f, 0, 0, 32'h3f, "QOS_OVERRIDE read back");
    add_access(script, REG_QOS_OVERRIDE, 1, 32'h0, 4'hf, 0, 0, "QOS_OVERRIDE clear");

    // RING_TAIL stays below RING_SIZE
    add_access(script, REG_RING_TAIL, 1, 32'h10, 4'hf, 1, 0, "RING_TAIL equal to RING_SIZE");
    add_access(script, REG_RING_TAIL, 0, 32'h0, 0, 0, 32'hffff_ffff,
               "RING_TAIL after a refused write");
    add_access(script, REG_RING_TAIL, 1, 32'hf, 4'hf, 0, 0, "RING_TAIL below RING_SIZE");
    add_access(script, REG_RING_TAIL, 0, 32'hf, 0, 0, 32'hffff_ffff, "RING_TAIL read back");

    // Lock the ring registers with ENABLE set, on an empty ring so that the block stays idle
    add_access(script, REG_RING_TAIL, 1, 32'h0, 4'hf, 0, 0, "RING_TAIL back to RING_HEAD");
    add_access(script, REG_CTRL, 1, 32'h1, 4'hf, 0, 0, "CTRL.ENABLE set");
    add_access(script, REG_CTRL, 0, 32'h1, 0, 0, 32'h3, "CTRL with ENABLE set");
    add_access(script, REG_RING_BASE_LO, 1, 32'h100, 4'hf, 1, 0, "RING_BASE_LO while enabled");
    add_access(script, REG_RING_BASE_HI, 1, 32'h1, 4'hf, 1, 0, "RING_BASE_HI while enabled");
    add_access(script, REG_RING_SIZE, 1, 32'h4, 4'hf, 1, 0, "RING_SIZE while enabled");
    add_access(script, REG_RING_SIZE, 0, 32'h10, 0, 0, 32'hffff, "RING_SIZE after refused writes");
    add_access(script, REG_RING_BASE_LO, 0, 32'h1234_5600, 0, 0, 32'hffff_ffff,
               "RING_BASE_LO after a refused write");
    add_access(script, REG_CTRL, 1, 32'h0, 4'hf, 0, 0, "CTRL.ENABLE clear");
  endfunction

  task automatic test_regs();
    access_t script[$];
    logic [31:0] data;
    bit error;

    // Reset values; the first read falls in the first cycles after reset
    note("regs", "reset values");
    foreach (REGISTERS[i]) begin
      apb.read(REGISTERS[i].address, data, error);
      if (error || data != REGISTERS[i].reset_value)
        fail("regs", $sformatf(
             "register 0x%03h reads 0x%08h PSLVERR %0d, expected 0x%08h",
             REGISTERS[i].address,
             data,
             error,
             REGISTERS[i].reset_value
             ));
    end

    // Undefined addresses read 0 with PSLVERR and refuse writes
    note("regs", "undefined addresses");
    foreach (UNDEFINED[i]) begin
      apb.read(UNDEFINED[i], data, error);
      if (!error || data != 0)
        fail("regs", $sformatf(
             "read of undefined 0x%03h: 0x%08h PSLVERR %0d", UNDEFINED[i], data, error));
      apb.write(UNDEFINED[i], 32'hffff_ffff, error);
      if (!error)
        fail("regs", $sformatf("write to undefined 0x%03h without PSLVERR", UNDEFINED[i]));
    end

    // Read-only registers refuse writes and keep their values
    note("regs", "read-only registers");
    foreach (REGISTERS[i]) begin
      if (!REGISTERS[i].writable) begin
        apb.write(REGISTERS[i].address, ~REGISTERS[i].reset_value, error);
        if (!error)
          fail("regs", $sformatf("write to read-only 0x%03h without PSLVERR", REGISTERS[i].address
               ));
      end
    end
    foreach (REGISTERS[i]) begin
      apb.read(REGISTERS[i].address, data, error);
      if (data != REGISTERS[i].reset_value)
        fail("regs", $sformatf(
             "register 0x%03h changed to 0x%08h by refused writes", REGISTERS[i].address, data));
    end

    // Scripted field accesses
    note("regs", "read-write fields, strobes and ring rules");
    register_script(script);
    foreach (script[i]) begin
      if (script[i].write)
        apb.write_strobed(script[i].address, script[i].data, script[i].strobes, error);
      else apb.read(script[i].address, data, error);
      if (error != script[i].error)
        fail("regs", $sformatf(
             "%s: PSLVERR %0d, expected %0d", script[i].what, error, script[i].error));
      if (!script[i].write && ((data ^ script[i].data) & script[i].mask) != 0)
        fail("regs", $sformatf(
             "%s: 0x%08h, expected 0x%08h under mask 0x%08h",
             script[i].what,
             data,
             script[i].data,
             script[i].mask
             ));
    end

    // ABORT while idle raises ABORT_DONE and counts nothing; W1C clears it and the interrupt
    note("regs", "idle abort, interrupt and W1C");
    register_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ABORT_DONE_BIT);
    register_write(REG_CTRL, 32'h2);
    repeat (50) @(posedge clk);
    register_read(REG_CTRL, data);
    if (data[1] != 1'b0) fail("regs", "CTRL.ABORT reads 1");
    register_read(REG_IRQ_STATUS, data);
    if (data != (32'h1 << IRQ_ABORT_DONE_BIT))
      fail("regs", $sformatf("IRQ_STATUS 0x%08h after an idle abort", data));
    if (!irq) fail("regs", "o_irq low with ABORT_DONE set and enabled");
    register_read(REG_ABORT_COUNT, data);
    if (data != 0) fail("regs", $sformatf("ABORT_COUNT %0d after an idle abort", data));
    register_write(REG_IRQ_STATUS, 32'h1 << IRQ_ABORT_DONE_BIT);
    register_read(REG_IRQ_STATUS, data);
    if (data != 0) fail("regs", $sformatf("IRQ_STATUS 0x%08h after W1C", data));
    @(posedge clk);
    if (irq) fail("regs", "o_irq high after the status was cleared");
    register_write(REG_IRQ_ENABLE, 32'h0);
    register_write(REG_CTRL, 32'h2);
    repeat (50) @(posedge clk);
    if (irq) fail("regs", "o_irq high with every enable clear");
    register_read(REG_IRQ_STATUS, data);
    if (!data[IRQ_ABORT_DONE_BIT]) fail("regs", "ABORT_DONE not set while its enable is clear");
    note("regs", $sformatf("%0d APB accesses", apb.accesses));
  endtask

  // Reset in mid-traffic, then an access on every port as reset ends
  task automatic test_reset_traffic();
    stream_beat_t first_beat;
    logic [31:0] data;
    bit error;
    int unsigned round = 0;

    while (round < 2) begin
      plan_defaults(128, 128, 0, 1);
      plan_states[0].depth_enable = 1;
      plan_states[0].depth_func   = 1;
      plan_states[0].depth_write  = 1;
      random_scene(random, 300, 128, 128, 16, 800, 1, plan_beats);
      plan_stop_after = round ? 4000 : 300;
      note("reset", $sformatf("reset %0d cycles into a pass", plan_stop_after));
      setup_ring();
      execute_plan();
      note("reset", $sformatf(
           "%0d beats taken, %0d quads dispatched, %0d writes in flight",
           beats_accepted,
           shader.quads_dispatched,
           writes_in_flight.size()
           ));

      // Reset the block, the memory and the shader array together
      model_enabled = 0;
      rst_n <= 1'b0;
      vertex.flush();
      repeat (4) @(posedge clk);
      bkn_dpi_reset();
      ring_tail = 0;
      plan_defaults(128, 128, 0, 1);
      plan_states[0].depth_enable = 1;
      plan_states[0].depth_func   = 1;
      plan_states[0].depth_write  = 1;
      random_scene(random, 120, 128, 128, 16, 800, 1, plan_beats);
      first_beat = plan_beats.pop_front();
      vertex.gap_percent = 0;
      vertex.push(first_beat);
      rst_n <= 1'b1;
      apb.read(REG_ID, data, error);
      if (error || data != BKN_ID_VALUE) fail("reset", "ID read right after reset");
      if (vertex.accepted.size() == 0 || vertex.accepted[$] != first_beat)
        fail("reset", "stream beat not taken right after reset");
      register_read(REG_PASS_DONE_COUNT, data);
      if (data != 0) fail("reset", "PASS_DONE_COUNT not reset");

      // The beat taken after reset opens the next pass, which must complete normally
      model_enabled = 1;
      plan_prefix_valid = 1;
      plan_prefix = first_beat;
      setup_ring();
      execute_plan();
      vertex.gap_percent = 20;
      round++;
    end
    if (reset_check.first_cycles_checked < 2 || reset_check.reset_cycles_checked < 8)
      fail("reset", "reset checks did not run");
  endtask

  initial begin
    int unsigned step = 0;
    random = new({seed_name(), "/test"});
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    note("test", $sformatf("test %s, seed %s", test_name, seed_name()));
    watchdog.max_cycles  = 3_000_000;
    watchdog.idle_cycles = 50_000;
    bkn_dpi_reset();
    memory_clear();

    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (test_name == "regs") begin
      test_regs();
    end else if (test_name == "reset_traffic") begin
      test_reset_traffic();
    end else begin
      bit rendered = 1;
      setup_ring();
      while (prepare(
          test_name, step
      )) begin
        // A binning-only step leaves its pass rendering, so the next one starts from reset
        if (!rendered) begin
          rst_n <= 1'b0;
          vertex.flush();
          repeat (4) @(posedge clk);
          rst_n <= 1'b1;
          bkn_dpi_reset();
          ring_tail = 0;
          @(posedge clk);
          setup_ring();
        end
        execute_plan();
        measure(test_name);
        rendered = plan_done;
        step++;
      end
      if (step == 0) fail("test", "no step ran");
    end
    print_memory_figures();
    finish_test();
  end

endmodule
