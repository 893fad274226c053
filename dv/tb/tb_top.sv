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

  // Follow the units' reset, which comes one edge after the port's (Clock and reset), for the
  // monitors of internal channels: a unit still runs at the first edge of a reset
  logic unit_rst_n = 1'b0;
  always @(posedge clk) unit_rst_n <= rst_n;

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
      .o_ret_valid(shader_ret_valid),
      .o_ret(shader_ret)
  );

  // Return beats of the shader model, and one beat that the abort test can add
  logic [LANES-1:0] shader_ret_valid;
  quad_return_t [LANES-1:0] shader_ret;
  logic inject_return = 1'b0;
  quad_return_t injected_return;

  always_comb begin
    ret_valid = shader_ret_valid;
    ret = shader_ret;
    if (inject_return) begin
      ret_valid[0] = 1'b1;
      ret[0] = injected_return;
    end
  end

  bkn_tb_order_monitor order_monitor (
      .i_clk(clk),
      .i_rst_n(unit_rst_n),
      .i_clear(dut.abort_seq.clear),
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

  bkn_tb_retire_monitor retire_monitor (
      .i_clk(clk),
      .i_rst_n(unit_rst_n),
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
      .i_retire_beat(dut.retire_beat),
      .i_color_wr_en(dut.color_wr_en)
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
  int unsigned power_up_edges = 5;
  int unsigned ring_tail = 0;
  int unsigned passes_done = 0;

  // Accepted beats go to the reference model in stream order
  int unsigned beats_accepted = 0;
  int unsigned last_beats_accepted = 0;
  bit model_enabled = 1;

  // End-of-strip beats by the memory model's clock, and passes the model opens at a TLAST
  longint unsigned strip_end_cycles[$];

  // Read requests by address and clock, kept while the strip latency test logs writes
  typedef struct {
    addr_t           addr;
    longint unsigned cycle;
  } read_record_t;
  read_record_t read_log[$];

  always @(posedge clk) begin
    if (rst_n && gen_memory[0].memory.log_writes) begin
      for (int m = 0; m < 2; m++) begin
        if (arvalid[m] && arready[m]) read_log.push_back('{addr: araddr[m], cycle: gen_memory[0].memory.cycle});
      end
    end
  end
  longint model_next_pass[$];

  // Write bursts and beats of each manager at every accepted beat, for the binning-rate bound
  typedef struct {
    int unsigned bursts[2];
    int unsigned beats[2];
  } write_count_t;
  write_count_t write_counts[$];

  function automatic write_count_t current_write_counts();
    write_count_t counts;
    counts.bursts = '{0, 0};
    foreach (gen_memory[0].memory.write_bursts[id]) begin
      counts.bursts[0] += gen_memory[0].memory.write_bursts[id];
      counts.bursts[1] += gen_memory[1].memory.write_bursts[id];
    end
    counts.beats[0] = gen_memory[0].memory.write_beats;
    counts.beats[1] = gen_memory[1].memory.write_beats;
    return counts;
  endfunction

  always @(posedge clk) begin
    if (rst_n && tri_tvalid && tri_tready) begin
      beats_accepted++;
      if (tri_tlast) last_beats_accepted++;
      if (tri_tuser[38]) strip_end_cycles.push_back(gen_memory[0].memory.cycle);
      write_counts.push_back(current_write_counts());
      if (model_enabled) begin
        void'(bkn_dpi_push_beat(tri_tdata, tri_tuser, int'(tri_tlast)));
        if (tri_tlast && model_next_pass.size() != 0) begin
          void'(bkn_dpi_finish_pass());
          if (bkn_dpi_begin_pass(model_next_pass.pop_front()) != 0)
            fail("test", "the model refused a chained descriptor");
        end
      end
      watchdog.progress();
    end
  end

  // Progress of a long pass change: stream, quads in flight and parking credits in use
  longint unsigned progress_next = 0;

  always @(posedge clk) begin
    if (rst_n && test_name == "pass_change" && watchdog.cycle >= progress_next) begin
      progress_next = watchdog.cycle + 20000;
      note("pass_change", $sformatf(
           "cycle %0d: %0d beats taken, %0d passes ended, %0d quads in flight, %0d parking credits in use, %0d tokens taken, lanes closed to %0d/%0d/%0d/%0d, last progress at %0d",
           watchdog.cycle, beats_accepted, last_beats_accepted, shader.in_flight(),
           PARK_CREDITS - int'(dut.u_quad_dispatch.credits_r), dut.u_quad_dispatch.tokens_r,
           dut.u_quad_dispatch.closed_r[0], dut.u_quad_dispatch.closed_r[1],
           dut.u_quad_dispatch.closed_r[2], dut.u_quad_dispatch.closed_r[3], watchdog.last_progress));
      note("pass_change", $sformatf(
           "  ready/valid: job %b/%b prep %b/%b pair %b/%b setup %b/%b token %b/%b raster %b/%b depth %b/%b dispatch %b/%b, slots ready %h",
           dut.job_valid, dut.job_ready, dut.prep_valid, dut.prep_ready, dut.pair_valid,
           dut.pair_ready, dut.setup_valid, dut.setup_ready, dut.prim_token_valid,
           dut.prim_token_ready, dut.raster_quad_valid, dut.raster_quad_ready,
           dut.zs_quad_valid, dut.zs_quad_ready, quad_valid, quad_ready, dut.slot_ready));
    end
  end

  // Widest distance by which a quad that the rasterizer offers trails the primitive tokens
  // that dispatch has taken
  logic [7:0] raster_tokens_taken = '0;
  int unsigned raster_widest_lag = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      raster_tokens_taken = '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (dut.raster_quad_valid[lane] && dut.raster_quad[lane].kind == PAIR_TRIANGLE &&
            8'(raster_tokens_taken - dut.raster_quad[lane].prim_sequence) > raster_widest_lag)
          raster_widest_lag = 8'(raster_tokens_taken - dut.raster_quad[lane].prim_sequence);
      end
      if (dut.prim_token_valid && dut.prim_token_ready) raster_tokens_taken++;
    end
  end

  // Passes submitted back to back, each with its own regions and a primitive ID field
  localparam int unsigned GROUP_PASSES = 3;
  pass_config_t group_pass[GROUP_PASSES];
  state_config_t group_states[GROUP_PASSES][STATES];
  stream_beat_t group_beats[GROUP_PASSES][$];
  int unsigned group_size = 0;
  bit group_active = 0;
  int group_copy_pass[PASS_COPIES];

  // Give the shader model the modes of the pass behind each copy, found from the planes
  always @(posedge clk) begin
    if (rst_n && group_active && prim_valid && prim_ready &&
        prim.prim_id[27:24] < group_size && group_copy_pass[prim.copy] != prim.prim_id[27:24]) begin
      group_copy_pass[prim.copy] = prim.prim_id[27:24];
      shader.set_modes(prim.copy, group_pass[prim.prim_id[27:24]],
                       group_states[prim.prim_id[27:24]]);
    end
  end

  // Clocks at which a tile store burst is presented on AW, for the abort rule
  longint unsigned store_aw_cycles[$];
  logic [1:0] aw_previous_valid = 2'b00;
  logic [1:0] aw_previous_ready = 2'b00;

  always @(posedge clk) begin
    for (int m = 0; m < 2; m++) begin
      if (rst_n && awvalid[m] && awid[m] == AXI_ID_STORE &&
          (!aw_previous_valid[m] || aw_previous_ready[m]))
        store_aw_cycles.push_back(cycle);
      aw_previous_valid[m] = rst_n && awvalid[m];
      aw_previous_ready[m] = awready[m];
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
          if (offset < addr_t'(surface_bytes(current_pass.target_pitch[0], current_pass.height,
                                             current_pass.target_layout[0]))) begin
            automatic int unsigned x;
            automatic int unsigned y;
            automatic int unsigned key;
            surface_pixel(32'(offset), current_pass.target_pitch[0],
                          format_bytes_of(current_pass.target_format[0]),
                          current_pass.target_layout[0], x, y);
            key = (y / tile_height_of(current_pass)) * 1024 + x / tile_width_of(current_pass);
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

  // Wait for PASS_DONE; segment and strip interrupts on the way are counted and cleared
  int unsigned segment_interrupts = 0;
  int unsigned strip_interrupts = 0;

  task automatic wait_pass_done();
    logic [31:0] data;
    forever begin
      while (!irq) @(posedge clk);
      register_read(REG_IRQ_STATUS, data);
      if (data & IRQ_ERRORS) fail("test", $sformatf("IRQ_STATUS 0x%02h", data));
      if (data[IRQ_SEGMENT_DONE_BIT]) segment_interrupts++;
      if (data[IRQ_STRIP_DONE_BIT]) strip_interrupts++;
      if (data & ~((1 << IRQ_PASS_DONE_BIT) | (1 << IRQ_SEGMENT_DONE_BIT) |
                   (1 << IRQ_STRIP_DONE_BIT)) || data == 0) begin
        fail("test", $sformatf("interrupt without PASS_DONE (0x%02h)", data));
        register_write(REG_IRQ_STATUS, data);
        break;
      end
      register_write(REG_IRQ_STATUS, data);
      if (data[IRQ_PASS_DONE_BIT]) break;
    end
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
      write_counts.delete();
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
    wait_pass_done();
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

  // PERF_PARKED expected for an ordering step, -1 where the scene leaves it to timing
  int order_expect_parked = -1;

  // Sample bit 4 * pixel + sample of a quad, in 1/256 pixel from the quad's corner
  function automatic void sample_point(int unsigned samples, int unsigned bit_index, output int signed x,
                                       output int signed y);
    int signed offset_x[4] = '{-32, 96, -96, 32};
    int signed offset_y[4] = '{-96, -32, 32, 96};
    int unsigned pixel = bit_index / 4;
    x = (pixel % 2) * PIXEL + PIXEL / 2;
    y = (pixel / 2) * PIXEL + PIXEL / 2;
    if (samples == 2) begin
      x += offset_x[bit_index % 4];
      y += offset_y[bit_index % 4];
    end
  endfunction

  // A triangle of quad (qx, qy) that covers one sample point alone, given as a mask bit
  function automatic void push_sample_triangle(int unsigned qx, int unsigned qy, int unsigned bit_index,
                                               int unsigned state, logic [31:0] z, bit last);
    triangle_t triangle;
    int signed x;
    int signed y;
    sample_point(plan_pass.samples, bit_index, x, y);
    x += 2 * qx * PIXEL;
    y += 2 * qy * PIXEL;
    triangle.x = '{x - 24, x + 40, x - 24};
    triangle.y = '{y - 24, y - 24, y + 40};
    triangle.z = '{z, z, z};
    triangle.prim_id = plan_beats.size();
    triangle.state_id = state;
    plan_beats.push_back(triangle_beat(triangle, 0, last));
  endfunction

  // A thin triangle of quad (qx, qy) over the centres of pixels 0 and 1 and no other pixel centre
  function automatic void push_pair_triangle(int unsigned qx, int unsigned qy, int unsigned state,
                                             logic [31:0] z, bit last);
    triangle_t triangle;
    int signed x = 2 * qx * PIXEL;
    int signed y = 2 * qy * PIXEL;
    triangle.x = '{x, x + 4 * PIXEL, x};
    triangle.y = '{y + PIXEL / 4, y + PIXEL / 4, y + 3 * PIXEL / 4};
    triangle.z = '{z, z, z};
    triangle.prim_id = plan_beats.size();
    triangle.state_id = state;
    plan_beats.push_back(triangle_beat(triangle, 0, last));
  endfunction

  // Four states: early, discard, shader depth, both, with random stencil
  function automatic void order_mixed_states();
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
    probe_clear();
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
  // Depth test with writes, and a stencil that counts every covered sample
  function automatic void counting_state(int unsigned depth_func);
    plan_states[0].depth_enable = 1;
    plan_states[0].depth_func = depth_func;
    plan_states[0].depth_write = 1;
    plan_states[0].stencil_enable = 1;
    for (int face = 0; face < 2; face++) begin
      plan_states[0].pass_op[face] = 3;
      plan_states[0].write_mask[face] = 8'hff;
      plan_states[0].stencil_func[face] = 7;
    end
  endfunction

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
      // Binning and pass sequencing tests
      "strip_bin": begin
        stream_beat_t frame[$];
        int unsigned strips;
        if (step > 3) return 0;
        case (step)
          0: plan_defaults(160, 96, 0, 1);
          1: plan_defaults(192, 128, 1, 1);
          2: plan_defaults(192, 160, 2, 1);
          default: plan_defaults(128, 128, 0, 1);
        endcase
        strip_interrupts = 0;
        plan_pass.strip_mode = 1;
        plan_pass.strip_rows = (step == 0) ? 1 : ((step == 1) ? 2 : ((step == 2) ? 1 : 4));
        plan_pass.tile_order = (step == 1) ? 1 : ((step == 2) ? 2 : 0);
        plan_pass.large_threshold = (step == 3) ? 8 : 0;
        plan_pass.header_bytes = header_area_bytes(plan_pass);
        plan_states[0].depth_enable = 1;
        plan_states[0].depth_func = 1;
        plan_states[0].depth_write = 1;
        strips = (tiles_y_of(plan_pass) + plan_pass.strip_rows - 1) / plan_pass.strip_rows;
        random_scene(random, 300, plan_pass.width, plan_pass.height, 16, 1200, 1, frame);
        case (step)
          // Strip 1 empty, sent as a marker
          1: strip_scene(frame, plan_pass.strip_rows * tile_height_of(plan_pass), strips, 64'h2,
                         plan_beats);
          // TLAST on the third of five strips, so the last two end empty
          2: strip_scene(frame, plan_pass.strip_rows * tile_height_of(plan_pass), 3, 64'h0,
                         plan_beats);
          default: strip_scene(frame, plan_pass.strip_rows * tile_height_of(plan_pass), strips,
                               64'h0, plan_beats);
        endcase
        if (step == 3) begin
          // After the last strip: an end_of_strip with no effect, a culled triangle, then TLAST
          plan_beats[$].tlast = 0;
          plan_beats.push_back(frame[0]);
          plan_beats[$].tuser[38] = 1'b1;
          plan_beats[$].tlast = 0;
          plan_beats.push_back(marker_beat(0, 1));
        end
      end
      "strip_latency": begin
        // Step 0: 60-tile strips of 16x16 tiles. Steps 1 and 2: the 60-tile strips of 32x16
        // and 32x32 tiles. Step 3: as step 0, with a triangle in every tile of the strip just
        // before its end, so that every tile has a partial chunk to write.
        stream_beat_t frame[$];
        int unsigned tile_width = (step == 1 || step == 2) ? 32 : 16;
        int unsigned tile_height = (step == 2) ? 32 : 16;
        int unsigned strips = 8;
        if (step > 3) return 0;
        if (step == 1) strips = 6;
        if (step == 2) strips = 4;
        plan_defaults(60 * tile_width, strips * tile_height, (step == 1 || step == 2) ? step : 0, 1);
        plan_pass.strip_mode = 1;
        plan_pass.strip_rows = 1;
        plan_pass.tile_order = 1;
        plan_pass.color_load = 4'h1;
        plan_pass.depth_load = 1;
        plan_pass.header_bytes = header_area_bytes(plan_pass);
        if (step < 3) begin
          two_tile_scene(random, 300 * strips, 60, strips, tile_width, tile_height, frame);
          strip_scene(frame, tile_height, strips, 64'h0, plan_beats);
        end else begin
          for (int strip = 0; strip < strips; strip++) begin
            for (int i = 0; i < 300; i++) begin
              scene_builder::push_small_triangle(random, random.range(0, 60 * 16 - 9) * PIXEL,
                                                 (strip * 16 + random.range(0, 8)) * PIXEL, 0, plan_beats);
            end
            for (int column = 0; column < 60; column++) begin
              scene_builder::push_small_triangle(random, (column * 16 + random.range(0, 8)) * PIXEL,
                                                 (strip * 16 + random.range(0, 8)) * PIXEL, 0, plan_beats);
            end
            plan_beats[$].tuser[38] = 1'b1;
          end
          plan_beats[$].tlast = 1'b1;
        end
        set_memory(100, 100, 100, 0);
        vertex.gap_percent = 0;
        strip_log_start();
      end
      "strip_rate_mesh": begin
        if (step > 0) return 0;
        plan_defaults(1024, 512, 0, 0);
        plan_pass.strip_mode = 1;
        plan_pass.strip_rows = 4;
        plan_pass.header_bytes = header_area_bytes(plan_pass);
        plan_pass.color_discard = 4'h1;
        plan_done = 0;
        plan_fetch_first = 1;
        for (int strip = 0; strip < 8; strip++) begin
          stream_beat_t group[$];
          mesh_walk_scene(random, 500, 64, 4, group);
          foreach (group[i]) begin
            triangle_t triangle = beat_triangle(group[i]);
            for (int v = 0; v < 3; v++) triangle.y[v] += strip * 64 * PIXEL;
            triangle.prim_id = plan_beats.size();
            plan_beats.push_back(triangle_beat(triangle, i == group.size() - 1,
                                               strip == 7 && i == group.size() - 1));
          end
        end
        set_memory(100, 100, 100, 0);
        vertex.gap_percent   = 0;
        shader.ready_percent = 100;
      end
      "incremental": begin
        triangle_t full_area;
        if (step > 3) return 0;
        // Chunks run out inside big triangles (steps 0 and 2), records inside small ones (1, 3)
        plan_defaults((step % 2) ? 128 : 256, (step % 2) ? 128 : 192, 0,
                      (step == 1 || step == 2) ? 2 : 1);
        plan_pass.samples = (step >= 2) ? 2 : 0;
        plan_pass.pool_bytes = 8192;
        plan_pass.large_threshold = (step % 2) ? 32 : 64;
        plan_pass.scratch_bytes = scratch_area_bytes(plan_pass);
        counting_state(1);
        plan_lists = 0;

        // A large primitive over the whole area opens the first segment
        full_area.x = '{0, 2 * plan_pass.width * PIXEL, 0};
        full_area.y = '{0, 0, 2 * plan_pass.height * PIXEL};
        full_area.z = '{32'h3f40_0000, 32'h3f40_0000, 32'h3f40_0000};
        full_area.prim_id = 0;
        full_area.state_id = 0;
        plan_beats.push_back(triangle_beat(full_area, 0, 0));
        if (step % 2) random_scene(random, 700, plan_pass.width, plan_pass.height, 16, 64, 1,
                                   plan_beats);
        else random_scene(random, 60, plan_pass.width, plan_pass.height, 2000, 12000, 1,
                          plan_beats);

        // A second one halfway, in a later segment, drawn nearer
        full_area.z = '{32'h3f00_0000, 32'h3f10_0000, 32'h3f20_0000};
        full_area.prim_id = plan_beats.size() / 2;
        plan_beats[plan_beats.size()/2] = triangle_beat(full_area, 0, 0);
      end

      // Specification tests
      "retire_store", "retire_store_busy": begin
        // Random triangles, then the busy cases: blending on full tiles of one bank, and two tiles
        // whose last quads return on one clock while the tiles below them render
        if (name == "retire_store_busy") step++;
        if (step > 2 || (name == "retire_store" && step > 0)) return 0;
        spec_store_clear();
        shader.clear_figures();
        set_memory(20, 20, 100, 0);
        if (step == 0) begin
          plan_defaults(256, 256, 0, 1);
          random_scene(random, 400, 256, 256, 16, 1024, 1, plan_beats);
        end else begin
          plan_defaults(step == 1 ? 128 : 32, 128, 0, 1);
          plan_states[0] = spec_blend_state();
          shader.ready_percent = 100;
          shader.gap_percent = 0;
          if (step == 1) begin
            tile_mesh_scene(8, 8, 16, 16, 1, plan_beats);
          end else begin
            push_quad_triangle(0, 0, 2, 32'h0, 0, 32'h3f00_0000, 0, plan_beats);
            push_quad_triangle(9, 0, 2, 32'h1, 0, 32'h3f00_0000, 0, plan_beats);
            for (int row = 1; row < 8; row++) begin
              for (int column = 0; column < 2; column++)
              spec_square(16 * column, 16 * row, 16, 32'h3f00_0000, 0, row == 7 && column == 1);
            end
            shader.latency_min = 1;
            shader.latency_max = 1;
            shader.return_order = RETURN_OLDEST;
            shader.hold = 1;
            hold_until_quads = 40;
          end
        end
      end
      "retire_store_depth": begin
        // Every target discarded and depth stored, D24S8 then D32F_S8X24, with late tests in
        // every bank while the stores read depth
        if (step > 1) return 0;
        spec_store_clear();
        shader.clear_figures();
        set_memory(20, 20, 100, 0);
        plan_defaults(128, 128, 0, step + 1);
        plan_pass.color_discard = 4'hF;
        for (int s = 0; s < 2; s++) begin
          plan_states[s].depth_enable = 1;
          plan_states[s].depth_func   = 7;
          plan_states[s].depth_write  = 1;
          plan_states[s].may_discard  = (s == 1);
        end
        plan_pass.state_count = 2;
        random_scene(random, 300, 128, 128, 16, 1024, 2, plan_beats);
      end
      "hiz": begin
        // Steps in pairs, hierarchical Z on and then off: an occluder and triangles behind it,
        // the review case R2-2 with ALWAYS quads still in flight, and stencil writes behind it
        if (step > 5) return 0;
        plan_defaults(step < 2 ? 128 : 64, step < 2 ? 128 : 64, 0, 1);
        plan_pass.hiz_off = step % 2;
        plan_states[0] = default_state();
        plan_states[0].depth_enable = 1;
        plan_states[0].depth_func = 7;
        plan_states[0].depth_write = 1;
        plan_states[1] = plan_states[0];
        plan_states[1].depth_func = 1;
        plan_states[2] = plan_states[0];
        plan_states[2].writes_depth = 1;
        plan_states[3] = plan_states[1];
        plan_states[3].stencil_enable = 1;
        plan_states[3].stencil_func = '{7, 7};
        plan_states[3].pass_op = '{5, 5};
        plan_states[3].depth_fail_op = '{6, 6};
        plan_states[3].write_mask = '{8'hff, 8'hff};
        plan_pass.state_count = 4;
        plan_pass.stencil_clear = 8'h40;
        spec_square(0, 0, plan_pass.width, SPEC_NEAR, 0, 0);
        if (step / 2 == 1) begin
          // Per 8x8 block: an ALWAYS quad at 0.9 (early or late), then a LESS one at 0.5
          for (int block = 0; block < 64; block++) begin
            int unsigned x = 8 * (block % 8);
            int unsigned y = 8 * (block / 8);
            spec_corner(x, y, 16, 32'h3f66_6666, (block % 2) ? 2 : 0, 0);
            spec_corner(x, y, 16, 32'h3f00_0000, 1, block == 63);
          end
        end else begin
          int unsigned first = plan_beats.size();
          random_scene(random, 400, plan_pass.width, plan_pass.height, 16, 600, 1, plan_beats);
          for (int i = first; i < plan_beats.size(); i++)
          plan_beats[i].tuser[37:32] = (step < 2) ? 6'd1 : 6'd3;
        end
        shader.latency_min = 64;
        shader.latency_max = 256;
      end
      "incremental_hits": begin
        // Steps: chunks run out inside one triangle's hits at 1x D32F_S8X24 and 4x D24S8, then
        // record blocks run out among triangles on four tiles at 1x D24S8 and 4x D32F_S8X24
        bit records = (step >= 2);
        int unsigned size = records ? 128 : 256;
        if (step > 3) return 0;
        plan_defaults(size, records ? 128 : 192, 0, (step == 0 || step == 3) ? 2 : 1);
        plan_pass.samples = (step % 2) ? 2 : 0;
        plan_pass.pool_bytes = 8192;
        plan_pass.large_threshold = records ? 32 : 150;
        plan_pass.scratch_bytes = scratch_area_bytes(plan_pass);
        plan_states[0].depth_enable = 1;
        plan_states[0].depth_func = 3;
        plan_states[0].depth_write = 1;
        plan_states[0].stencil_enable = 1;
        plan_states[0].stencil_func = '{7, 7};
        plan_states[0].pass_op = '{3, 3};
        plan_states[0].write_mask = '{8'hff, 8'hff};
        plan_lists = 0;

        // A large primitive over the whole area, then the triangles that exhaust the pool
        spec_corner(0, 0, 2 * size, 32'h3f40_0000, 0, 0);
        if (records) begin
          for (int i = 0; i < 400; i++) begin
            triangle_t triangle;
            for (int v = 0; v < 3; v++) begin
              triangle.x[v] = (58 + 4 * v) * PIXEL + random.signed_range(-4 * PIXEL, 4 * PIXEL);
              triangle.y[v] = (58 + 6 * (v % 2)) * PIXEL + random.signed_range(-4 * PIXEL,
                                                                                4 * PIXEL);
              triangle.z[v] = 32'h3e80_0000 + (random.next() & 32'h003f_ffff);
            end
            triangle.prim_id = plan_beats.size();
            triangle.state_id = 0;
            plan_beats.push_back(triangle_beat(triangle, 0, 0));
          end
        end else begin
          spec_corner(8, 8, 176, 32'h3f00_0000, 0, 0);
          random_scene(random, 40, size, 192, 200, 2000, 1, plan_beats);
          plan_beats[$].tlast = 0;
          spec_corner(8, 8, 176, 32'h3e80_0000, 0, 0);
        end

        // A second large primitive in a later segment, drawn nearer
        spec_corner(0, 0, 2 * size, 32'h3e00_0000, 0, 1);
      end
      "regs_counters": begin
        // Passes of the interrupt sources: a frame pass, a strip pass, a rejected descriptor,
        // and a pool that runs out
        if (step > 3) return 0;
        spec_less_plan(128, 96);
        plan_states[1] = spec_blend_state();
        plan_states[1].cull = 2;
        plan_pass.state_count = 2;
        random_scene(random, 300, 128, 96, 16, 1000, 2, plan_beats);
        case (step)
          1: begin
            stream_beat_t frame[$] = plan_beats;
            plan_pass.strip_mode = 1;
            plan_pass.strip_rows = 2;
            plan_pass.header_bytes = header_area_bytes(plan_pass);
            plan_beats.delete();
            strip_scene(frame, 32, 3, 64'h0, plan_beats);
          end
          2: plan_pass.tile_size = 3;
          3: begin
            plan_pass.pool_bytes = 8192;
            plan_pass.scratch_bytes = scratch_area_bytes(plan_pass);
            plan_lists = 0;
          end
          default: ;
        endcase
      end
      "hiz_bounds": begin
        // Pairs of steps, hierarchical Z on and then off: the clear value as occluder for LESS and
        // LEQUAL or GREATER and GEQUAL at 1x and 4x in both depth formats, then the functions and
        // stencil states that must never reject, then occluders drawn first, then loaded depth
        // Setups 14 to 17 repeat the first scene on 32x32 and 32x16 tiles, where boxes that
        // start inside a block make a window reach its tile's third block column and row
        int unsigned setup = step / 2;
        bit wide = (setup >= 14);
        bit far = (setup < 8 || setup >= 10) && setup % 2;
        if (step > 35) return 0;
        plan_defaults(64, 64, wide ? ((setup == 15) ? 1 : 2) : 0,
                      (setup < 8) ? ((setup / 2) % 2 + 1) : (setup % 2 + 1));
        plan_pass.samples = ((setup < 8 && setup >= 4) || setup == 9 || setup == 10 || setup == 13
                             || setup == 15) ? 2 : (setup == 16) ? 1 : 0;
        mode_builder::finish_layout(plan_pass);
        plan_pass.hiz_off = step % 2;
        plan_pass.depth_clear = far ? SPEC_FAR : SPEC_CLEAR_NEAR;
        spec_predicted_blocks = 0;
        spec_touched_blocks = 0;
        spec_hiz_states(far);
        shader.latency_min = 64;
        shader.latency_max = 256;
        if (setup < 8 || wide) begin
          spec_flat_triangles(48, far, 1);
          spec_flat_triangles(8, far, 0);
        end else if (setup < 10) begin
          spec_zero_scene();
        end else if (setup < 12) begin
          plan_pass.depth_clear = far ? 32'h0 : 32'h3f80_0000;
          spec_square(0, 0, 64, far ? SPEC_FAR : SPEC_CLEAR_NEAR, 2, 0);
          spec_flat_triangles(150, far, 1);
        end else begin
          // A load gives the full range, so only the extreme depth fails against all of it, and
          // triangles that write no depth follow
          plan_pass.depth_load = 1;
          for (int i = 0; i < 48; i++) spec_flat_triangle(0, far ? 32'h0 : 32'h3f80_0000, 1);
          for (int i = 0; i < 16; i++) spec_flat_triangle(9, far ? SPEC_FRONT : 32'h3f7d_70a4, 0);
        end
        plan_beats[$].tlast = 1;
      end
      "retire_latency": begin
        // Early and late quads: slow and fast shader returns at 1x, then 2x, then four targets at
        // 1x, then early quads alone at 4x, where every beat writes two colour words
        if (step > 4) return 0;
        plan_defaults(128, 128, 0, 1);
        plan_pass.samples = (step == 2) ? 1 : ((step == 4) ? 2 : 0);
        plan_pass.targets = (step == 3) ? 4 : 1;
        mode_builder::finish_layout(plan_pass);
        plan_states[0].depth_enable = 1;
        plan_states[0].depth_func = 7;
        plan_states[0].depth_write = 1;
        plan_states[1] = plan_states[0];
        plan_states[1].writes_depth = 1;
        plan_pass.state_count = 2;
        random_scene(random, 300, 128, 128, 16, 400, (step == 4) ? 1 : 2, plan_beats);
        shader.return_order = RETURN_RANDOM;
        shader.latency_min = (step == 1) ? 1 : 16;
        shader.latency_max = (step == 1) ? 40 : 256;
        shader.ready_percent = 100;
        shader.gap_percent = 0;
        retire_monitor.clear_figures();
        retire_monitor.words_per_beat = (step == 4) ? 2 : 1;
        retire_monitor.check_independent = $test$plusargs("check_independent");
        retire_monitor.active = 1;
      end
      "late_msaa": begin
        // Late depth tests at 4x: discarding and depth-writing shaders beside early states
        if (step > 1) return 0;
        plan_defaults(64, 64, 0, step + 1);
        plan_pass.samples = 2;
        mode_builder::finish_layout(plan_pass);
        for (int s = 0; s < 4; s++) begin
          plan_states[s] = random_stencil(order_state(s != 0, 1));
          plan_states[s].depth_func = (s == 3) ? 7 : 3;
          plan_states[s].may_discard = (s == 1 || s == 3);
          plan_states[s].writes_depth = (s >= 2);
        end
        plan_pass.state_count = 4;
        random_scene(random, 300, 64, 64, 16, 400, 4, plan_beats);
      end
      "incremental_strip": begin
        // Strip binning, 64 tiles per strip: a square over 60 tiles of each strip needs a chunk
        // per tile and a record block, more than the pool, and a triangle over the whole area
        // goes to each strip's large list
        stream_beat_t frame[$];
        if (step > 1) return 0;
        plan_defaults(256, 128, 0, step ? 2 : 1);
        plan_pass.samples = step ? 2 : 0;
        plan_pass.pool_bytes = 8192;
        plan_pass.large_threshold = 62;
        plan_pass.strip_mode = 1;
        plan_pass.strip_rows = 4;
        mode_builder::finish_layout(plan_pass);
        counting_state(3);
        plan_lists = 0;
        spec_corner(0, 0, 512, 32'h3f40_0000, 0, 0);
        random_scene(random, 60, 256, 128, 16, 600, 1, plan_beats);
        spec_square(0, 0, 240, 32'h3f00_0000, 0, 0);
        random_scene(random, 60, 256, 128, 16, 600, 1, plan_beats);
        spec_square(0, 0, 240, 32'h3e80_0000, 0, 0);
        foreach (plan_beats[i]) plan_beats[i].tlast = 0;
        frame = plan_beats;
        plan_beats.delete();
        strip_scene(frame, 4 * 16, 2, 64'h0, plan_beats);
      end

      "incremental_split": begin
        triangle_t spanning;
        int unsigned columns;
        if (step > 2) return 0;
        // 1x D24S8 at 16x16, 4x D32F_S8X24 at 32x16, 1x D32F_S8X24 at 32x32
        plan_defaults((step == 1) ? 128 : 256, (step == 2) ? 192 : 128, step, (step == 0) ? 1 : 2);
        plan_pass.samples = (step == 1) ? 2 : 0;
        plan_pass.pool_bytes = 8192;
        plan_pass.large_threshold = (step == 1) ? 28 : 0;
        plan_pass.scratch_bytes = scratch_area_bytes(plan_pass);
        counting_state(3);
        plan_states[0].blend_enable[0] = 1;
        plan_states[0].src_color[0] = 1;
        plan_states[0].dst_color[0] = 1;
        plan_states[0].src_alpha[0] = 1;
        plan_states[0].dst_alpha[0] = 1;
        plan_lists = 0;

        // A listed triangle over more tiles than a segment's chunks can hold once the random
        // triangles before it have taken their share, so the pool runs out inside its hits;
        // step 1 also puts one over the whole area in the large list
        columns = 3;
        random_scene(random, 60, plan_pass.width, plan_pass.height, 16, 1024, 1, plan_beats);
        plan_beats[$].tlast = 0;
        spanning.x = '{0, (step == 1) ? int'(columns * tile_width_of(plan_pass)) * PIXEL - 1 :
                    2 * int'(plan_pass.width) * PIXEL, 0};
        spanning.y = '{0, 0, 2 * int'(plan_pass.height) * PIXEL};
        spanning.z = '{32'h3f00_0000, 32'h3f40_0000, 32'h3f20_0000};
        spanning.prim_id = plan_beats.size();
        spanning.state_id = 0;
        plan_beats.push_back(triangle_beat(spanning, 0, 0));
        if (step == 1) begin
          spanning.x = '{0, 2 * int'(plan_pass.width) * PIXEL, 0};
          spanning.prim_id = plan_beats.size();
          plan_beats.push_back(triangle_beat(spanning, 0, 0));
        end
        random_scene(random, 60, plan_pass.width, plan_pass.height, 16, 1024, 1, plan_beats);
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
      "order_disjoint": begin
        // Quads of disjoint coverage, returned newest first: the four pixels of one position at
        // 1x, the same at two positions of a lane, the sixteen samples of one position at 4x,
        // those sixteen and a dependent quad after them, and the review's give-back case
        int unsigned positions = (step == 1) ? 2 : 1;
        int unsigned run = (step >= 2 && step <= 3) ? 16 : 4;
        if (step > 4) return 0;
        plan_defaults(32, 32, 0, 1);
        plan_pass.samples = (step == 2 || step == 3) ? 2 : 0;
        mode_builder::finish_layout(plan_pass);
        plan_states[0] = order_state(0, 1);
        if (step == 4) begin
          // A on pixel 0, B on pixel 1, C on both: B first, C 20 clocks later, A last
          push_sample_triangle(5, 3, 0, 0, 32'h3e80_0000, 0);
          push_sample_triangle(5, 3, 4, 0, 32'h3ea0_0000, 0);
          push_pair_triangle(5, 3, 0, 32'h3ec0_0000, 1);
          order_setup(RETURN_RANDOM, 1, 1, 0, 0);
          shader.script_arm(3);
          shader.script_beat(3, 2, 0);
          shader.script_beat(3, 3, 20);
          shader.script_beat(3, 1, 40);
          order_expect_parked = 1;
        end else begin
          for (int i = 0; i < run * positions; i++) begin
            int unsigned bit_index = (run == 16) ? i : 4 * (i / positions);
            push_sample_triangle(5 + 2 * (i % positions), 3, bit_index, 0, 32'h3e80_0000 + 32'(i << 16),
                                 step != 3 && i == run * positions - 1);
          end
          if (step == 3) push_sample_triangle(5, 3, 0, 0, 32'h3f00_0000, 1);
          order_setup(RETURN_NEWEST, 64, 256, 300, 1);
          order_expect_parked = (step == 3) ? 1 : 0;
        end
        retire_monitor.clear_figures();
        retire_monitor.words_per_beat = (plan_pass.samples == 2) ? 2 : 1;
        retire_monitor.check_independent = 1;
        retire_monitor.active = 1;
      end
      "order_reverse_masks": begin
        // 64 quads at one position returned newest first: one overlapping pixel at 1x, one sample
        // each in turn at 4x, and one pixel each in turn at 1x
        if (step > 2) return 0;
        plan_defaults(32, 32, 0, 1);
        plan_pass.samples = (step == 1) ? 2 : 0;
        mode_builder::finish_layout(plan_pass);
        plan_states[0] = order_state(0, 1);
        for (int i = 0; i < 64; i++) begin
          int unsigned bit_index = (step == 0) ? 0 : ((step == 1) ? i % 16 : 4 * (i % 4));
          push_sample_triangle(5, 3, bit_index, 0, 32'h3e80_0000 + 32'(i << 16), i == 63);
        end
        order_setup(RETURN_NEWEST, 64, 256, 300, 1);
        order_expect_parked = (step == 0) ? 63 : ((step == 1) ? 48 : 60);
      end
      "order_mixed": begin
        // Runs of dependent and independent quads at eight positions: single samples, pixel pairs,
        // whole quads and small triangles, early and late states with discard, shader depth and
        // stencil, four targets, returns at random after 1 to 300 clocks. Steps at 1x and 4x.
        if (step > 1) return 0;
        plan_defaults(32, 32, 0, 1);
        plan_pass.samples = step ? 2 : 0;
        plan_pass.targets = 4;
        mode_builder::finish_layout(plan_pass);
        order_mixed_states();
        for (int i = 0; i < 600; i++) begin
          int unsigned qx = random.range(0, 3);
          int unsigned qy = random.range(0, 1);
          int unsigned state = random.range(0, 3);
          int unsigned shape = random.range(0, 9);
          logic [31:0] z = 32'h3e00_0000 + 32'(random.range(0, 32'h0100_0000));
          bit last = (i == 599);
          if (shape < 5) begin
            int unsigned bit_index = step ? random.range(0, 15) : 4 * random.range(0, 3);
            push_sample_triangle(qx, qy, bit_index, state, z, last);
          end else if (shape < 7) begin
            push_pair_triangle(qx, qy, state, z, last);
          end else begin
            push_quad_triangle(qx, qy, (shape == 9) ? 4 : 2, plan_beats.size(), state, z, last, plan_beats);
          end
        end
        order_setup(RETURN_RANDOM, 1, 300, 0, 0);
        order_expect_parked = -1;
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
        order_mixed_states();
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
        if (!bound) begin
          retire_monitor.clear_figures();
          retire_monitor.words_per_beat = 1;
          retire_monitor.check_independent = $test$plusargs("check_independent");
          retire_monitor.active = 1;
        end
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
      // Mode tests
      // Only the format and target tests draw FP formats, so the others fail on their own modes
      "msaa_2x", "msaa_4x": begin
        if (step > 3) return 0;
        plan_defaults(96 + 16 * step, 112 - 16 * step, 0, 1);
        mode_builder::random_plan(random, plan_pass, plan_states, plan_beats, step % 3,
                                  (name == "msaa_2x") ? 1 : 2, -1, -2, -1, -1, 150);
      end
      "formats_color": begin
        if (step > 7) return 0;
        plan_defaults(96, 80, 0, 1);
        mode_builder::random_plan(random, plan_pass, plan_states, plan_beats, -1,
                                  (step < 4) ? 0 : 2, 1, step % 4, -1, 0, 150);
      end
      "targets_four": begin
        if (step > 3) return 0;
        plan_defaults(80, 64, 0, 1);
        mode_builder::random_plan(random, plan_pass, plan_states, plan_beats, -1, -1, 4, -1, -1,
                                  -1, 120);
      end
      "depth_d32f": begin
        if (step > 3) return 0;
        plan_defaults(96, 80, 0, 2);
        mode_builder::random_plan(random, plan_pass, plan_states, plan_beats,
                                  (step < 2) ? 2 : 3 - step, (step < 2) ? step : 2, -1, -2, 2, -1,
                                  200);
      end
      "tile_sizes": begin
        if (step > 2) return 0;
        plan_defaults(112, 80, 0, 1);
        mode_builder::random_plan(random, plan_pass, plan_states, plan_beats, step, -1, -1, -2, -1,
                                  -1, 150);
      end
      "tile_orders": begin
        if (step > 3) return 0;
        plan_defaults(144, 112, 0, 1);
        mode_builder::random_plan(random, plan_pass, plan_states, plan_beats, step % 3, -1, -1, -2,
                                  -1, step % 3, 150);
      end
      "limits_images": begin
        // Both windings of the full-range triangle add into every sample of every tile
        if (step > 8) return 0;
        plan_defaults(160, 96, step % 3, 0);
        plan_pass.samples = step / 3;
        mode_builder::finish_layout(plan_pass);
        plan_states[0] = mode_builder::additive_state();
        void'(load_scene("dv/tests/cases/coordinate_limits.scene", plan_beats));
      end
      "msaa_edges": begin
        if (step > 3) return 0;
        plan_defaults(256, 128, step / 2, 0);
        plan_pass.samples = 1 + step % 2;
        mode_builder::finish_layout(plan_pass);
        plan_states[0] = mode_builder::additive_state();
        void'(load_scene("dv/tests/cases/tile_edges.scene", plan_beats));
        tile_mesh_scene(8, 4, 32, 32, 1, plan_beats);
        foreach (plan_beats[i]) plan_beats[i].tlast = (i == plan_beats.size() - 1);
      end
      "raster_rate_2x", "raster_rate_4x": begin
        // The scene and conditions of raster_rate, at another sample count
        if (!prepare("raster_rate", step)) return 0;
        plan_pass.samples = (name == "raster_rate_2x") ? 1 : 2;
        mode_builder::finish_layout(plan_pass);
      end
      "resolve_rate": begin
        // A pitch of an odd multiple of 256 bytes puts consecutive rows on alternate managers.
        // UNORM formats come first, drawn over and then cleared only, and FP formats last.
        if (step > 11) return 0;
        plan_defaults(128, 128, 0, 0);
        mode_builder::set_target(random, plan_pass, 0, (step < 8) ? step % 2 : 2 + step % 2);
        plan_pass.samples = (step % 4 < 2) ? 2 : 1;
        plan_pass.target_pitch[0] += 256;
        mode_builder::finish_layout(plan_pass);
        if (step / 4 == 1) plan_beats.push_back(marker_beat(0, 1));
        else tile_mesh_scene(1, 1, 128, 128, 1, plan_beats);
        set_memory(20, 20, 100, 0);
        shader.ready_percent = 100;
        store_figures_clear();
      end
      "store_together": begin
        // One quad in each of two tiles, held and then returned on one clock
        if (step > 2) return 0;
        plan_defaults(64, 32, 2, (step == 1) ? 1 : 0);
        plan_pass.samples = (step == 1) ? 2 : 0;
        if (step == 2) mode_builder::set_target(random, plan_pass, 0, 2);
        mode_builder::finish_layout(plan_pass);
        void'(load_scene("dv/tests/cases/store_together.scene", plan_beats));
        set_memory(20, 20, 100, 0);
        shader.latency_min = 1;
        shader.latency_max = 1;
        shader.gap_percent = 0;
        shader.clear_figures();
        spec_store_clear();
        shader.hold = 1;
        hold_until_quads = 2;
      end
      "discard_d32f": begin
        if (step > 1) return 0;
        plan_defaults(96, 64, step, 2);
        plan_pass.samples = 1;
        mode_builder::finish_layout(plan_pass);
        plan_states[0].may_discard = 1;
        plan_states[0].depth_enable = 1;
        plan_states[0].depth_func = 1;
        plan_states[0].depth_write = 1;
        plan_states[0].stencil_enable = 1;
        plan_states[0].pass_op = '{3, 3};
        plan_states[0].depth_fail_op = '{5, 5};
        plan_pass.depth_clear = 32'h3f40_0000;
        random_scene(random, 150, 96, 64, 16, 800, 1, plan_beats);
        void'(load_scene("dv/tests/cases/discard_tile.scene", plan_beats));
        foreach (plan_beats[i]) plan_beats[i].tlast = (i == plan_beats.size() - 1);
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

  // Write-place bound of the writes that each manager took between the accepted beat after the
  // first skip beats and TLAST
  function automatic real write_rate_bound(int unsigned skip, int unsigned latency);
    real bound = 1.0;
    real triangles;
    if (write_counts.size() <= skip + 1) return 0.0;
    triangles = $itor(write_counts.size() - 1 - skip);
    for (int m = 0; m < 2; m++) begin
      real bursts = $itor(write_counts[$].bursts[m] - write_counts[skip].bursts[m]);
      real beats = $itor(write_counts[$].beats[m] - write_counts[skip].beats[m]);
      note("bin_rate", $sformatf("m%0d: %0.0f write bursts of %0.0f beats over %0.0f triangles",
           m, bursts, beats, triangles));
      if (beats > 0 && triangles / beats < bound) bound = triangles / beats;
      if (bursts > 0 && 16.0 * triangles / ($itor(latency + 2) * bursts + beats) < bound)
        bound = 16.0 * triangles / ($itor(latency + 2) * bursts + beats);
    end
    return bound;
  endfunction

  // Write-place bound of the model's lists. Each chunk is written once as one 4-beat burst and
  // each record block as two 8-beat bursts, split evenly over the two managers, which is the
  // least that any list writer can issue. Headers are left out because frame binning writes
  // them after TLAST.
  function automatic real list_rate_bound(int unsigned latency);
    real triangles = $itor(bkn_dpi_counter(0));
    int unsigned blocks = (bkn_dpi_counter(5) + RECORDS_PER_BLOCK - 1) / RECORDS_PER_BLOCK;
    int unsigned chunks = 0;
    real bursts;
    real beats;
    real bound = 1.0;

    // Count the chunks of every list
    for (int y = 0; y < tiles_y_of(plan_pass); y++)
      for (int x = 0; x < tiles_x_of(plan_pass); x++)
        chunks += (bkn_dpi_tile_count(x, y) + ENTRIES_PER_CHUNK - 1) / ENTRIES_PER_CHUNK;
    for (int domain = 0; domain < bkn_dpi_domains(); domain++)
      chunks += (bkn_dpi_large_count(domain) + ENTRIES_PER_CHUNK - 1) / ENTRIES_PER_CHUNK;

    bursts = $itor(chunks + 2 * blocks);
    beats = $itor(4 * chunks + 16 * blocks);
    note("bin_rate", $sformatf(
         "model lists: %0d chunks and %0d record blocks, so at least %0.0f write bursts of %0.0f beats over %0.0f triangles (%0.3f bursts per triangle)",
         chunks, blocks, bursts, beats, triangles, bursts / triangles));
    if (bursts == 0.0) return 0.0;
    if (2.0 * triangles / beats < bound) bound = 2.0 * triangles / beats;
    if (32.0 * triangles / ($itor(latency + 2) * bursts + beats) < bound)
      bound = 32.0 * triangles / ($itor(latency + 2) * bursts + beats);
    return bound;
  endfunction

  // Figures of each step
  function automatic void measure(string name);
    case (name)
      // Ordering tests
      "order_reverse", "order_discard", "order_random", "order_credits", "order_parked_bound",
          "order_late_retire", "order_two_target_stencil", "order_wake_run", "order_wake_interval",
          "order_beat_parked", "order_disjoint", "order_reverse_masks", "order_mixed": begin
        note("order", $sformatf(
             "%0d quads, %0d behind an earlier quad at their position, %0d returned out of order",
             order_monitor.quads_taken,
             order_monitor.quads_parked,
             shader.out_of_order_returns
             ));
        note("order", $sformatf(
             "credits in use: at most %0d seen at the ports, %0d from the retire notices (pool %0d), %0d given back before retire",
             order_monitor.max_credits_lower,
             order_monitor.max_credits_exact,
             PARK_CREDITS,
             order_monitor.credits_given_back
             ));
        if (order_monitor.woken_measured != 0)
          note("order", $sformatf(
               "parked beats: %0d measured, worst %0d cycles from ready to retire with %0d beats ahead, least slack %0d cycles (%0d against %0d)",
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
             "registers over the step: PERF_QUADS %0d, PERF_PARKED %0d, PERF_CREDIT_STALLS %0d; credits in use from the retire notices peak %0d, mean %0.1f over %0d clocks with quads in flight",
             order_perf_delta[PERF_QUADS],
             order_perf_delta[PERF_PARKED],
             order_perf_delta[PERF_CREDIT_STALLS],
             order_monitor.max_credits_exact,
             order_monitor.credits_clocks == 0 ? 0.0 :
             $itor(order_monitor.credits_sum) / $itor(order_monitor.credits_clocks),
             order_monitor.credits_clocks
             ));
        if (order_monitor.quads_taken == 0) fail("order", "no quad dispatched");
        if (order_perf_delta[PERF_QUADS] != order_monitor.quads_taken)
          fail("order", $sformatf("PERF_QUADS rose by %0d, %0d quads seen at the ports",
               order_perf_delta[PERF_QUADS], order_monitor.quads_taken));
        if (order_perf_delta[PERF_PARKED] < order_monitor.quads_parked)
          fail("order", $sformatf("PERF_PARKED rose by %0d, below the %0d dependent quads seen at the ports",
               order_perf_delta[PERF_PARKED], order_monitor.quads_parked));
        if (order_expect_parked >= 0 && order_perf_delta[PERF_PARKED] != 32'(order_expect_parked))
          fail("order", $sformatf("PERF_PARKED rose by %0d, expected %0d dependent quads",
               order_perf_delta[PERF_PARKED], order_expect_parked));
        if (name == "order_disjoint") begin
          retire_monitor.active = 0;
          note("order", $sformatf(
               "last return to last colour write in the tile buffer: free quads worst %0d over %0d, independent quads worst %0d, mean %0.1f over %0d, bound 10",
               retire_monitor.worst[0],
               retire_monitor.measured[0],
               retire_monitor.worst_independent[0],
               retire_monitor.independent[0] == 0 ? 0.0 :
               $itor(retire_monitor.total_independent[0]) / $itor(retire_monitor.independent[0]),
               retire_monitor.independent[0]
               ));
          if (retire_monitor.measured[0] + retire_monitor.independent[0] == 0)
            fail("order", "no quad without credits measured");
          if (retire_monitor.unwritten() != 0)
            fail("order", $sformatf("%0d retire beats still open at the end of the step", retire_monitor.unwritten()));
          if (order_expect_parked == 1 && order_monitor.woken_measured == 0)
            fail("order", "the dependent quad was never measured from its turn");
        end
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
               "widest lag of a rasterized quad behind the tokens that dispatch has taken: %0d (up to 240 allowed)",
               raster_widest_lag));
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
          if (order_monitor.woken_measured == 0) fail("order", "no parked beat was measured");
        end
        if (name == "order_late_retire") begin
          retire_monitor.active = 0;
          note("order", $sformatf(
               "free quads, last return to last retire beat: early worst %0d over %0d, late worst %0d over %0d",
               retire_monitor.worst_entry[0],
               retire_monitor.measured[0],
               retire_monitor.worst_entry[1],
               retire_monitor.measured[1]
               ));
          note("order", $sformatf(
               "free quads, last return to last colour write in the tile buffer: early worst %0d over %0d, late worst %0d over %0d, bound 10",
               retire_monitor.worst[0],
               retire_monitor.measured[0],
               retire_monitor.worst[1],
               retire_monitor.measured[1]
               ));
          note("order", $sformatf(
               "independent quads, last return to last colour write: early worst %0d over %0d, late worst %0d over %0d, bound 10 %0s",
               retire_monitor.worst_independent[0],
               retire_monitor.independent[0],
               retire_monitor.worst_independent[1],
               retire_monitor.independent[1],
               retire_monitor.check_independent ? "(checked)" : "(printed only, +check_independent checks it)"
               ));
          for (int late = 0; late < 2; late++) begin
            if (retire_monitor.measured[late] == 0)
              fail("order", $sformatf("no %0s quad without credits measured", late ? "late" : "early"));
          end
          if (retire_monitor.unwritten() != 0)
            fail("order", $sformatf("%0d retire beats still open at the end of the step", retire_monitor.unwritten()));
        end
      end
      "bin_rate", "bin_rate_mesh", "strip_rate_mesh": begin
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
        if (name == "bin_rate") begin
          real own_bound = write_rate_bound(64, gen_memory[0].memory.latency_min);
          real list_bound = list_rate_bound(gen_memory[0].memory.latency_min);
          note("bin_rate", $sformatf(
               "write-place bound of the block's own writes %0.3f triangles per clock (rate %0.1f%% of it)",
               own_bound, own_bound == 0.0 ? 0.0 : 100.0 * rate / own_bound));
          if (list_bound == 0.0) begin
            fail("bin_rate", "the model's lists need no write, so no list bound");
          end else begin
            note("bin_rate", $sformatf(
                 "%0.3f triangles per clock against 1, and %0.1f%% of the write-place bound %0.3f of the model's lists",
                 rate, 100.0 * rate / list_bound, list_bound));
          end
          if (rate < 0.99)
            target_miss("bin_rate", $sformatf(
                        "scattered binning rate %0.3f triangles per clock, below one triangle per clock",
                        rate));
        end else if (rate < 0.99) begin
          target_miss("bin_rate", $sformatf("binning rate %0.3f, below one triangle per clock", rate));
        end
      end
      // Binning and pass sequencing tests
      "strip_bin": begin
        if (strip_interrupts == 0) fail("strip_bin", "no STRIP_DONE interrupt in a strip pass");
        note("strip_bin", $sformatf("%0d strip interrupts", strip_interrupts));
      end
      "strip_latency": begin
        int unsigned strips = tiles_y_of(plan_pass) / plan_pass.strip_rows;
        longint unsigned latencies[$];
        longint unsigned worst = 0;
        longint unsigned total = 0;
        strip_each_latency(latencies);
        foreach (latencies[strip]) begin
          if (latencies[strip] > worst) worst = latencies[strip];
          total += latencies[strip];
        end
        note("strip_latency", $sformatf(
             "worst %0d cycles, mean %0.1f over %0d strips, against 320 (60-tile strips, memory 100 cycles, tiles loading and storing)",
             worst, $itor(total) / $itor(strips), strips));
        if (worst > 320)
          target_miss("strip_latency", $sformatf("a strip's lists were acknowledged %0d cycles after its end, above 320",
               worst));
        strip_trace_print();
        gen_memory[0].memory.log_writes = 0;
        gen_memory[1].memory.log_writes = 0;
      end

      // Specification tests
      "retire_store", "retire_store_busy", "retire_store_depth": begin
        longint signed worst = -1000;
        int unsigned worst_key = 0;
        longint unsigned worst_old = 0;
        longint signed total = 0;
        int unsigned tiles = 0;
        int unsigned without_quads = 0;
        int unsigned return_tiles = 0;
        int unsigned no_end = 0;
        foreach (spec_first_store[key]) begin
          longint unsigned start;
          longint signed delay;
          if (!spec_tile_end.exists(key)) begin
            no_end++;
            continue;
          end

          // Count from the later of the tile's last retire and its tile end at the order unit
          start = spec_tile_end[key];
          if (!spec_tile_retire.exists(key)) without_quads++;
          else if (spec_tile_retire[key] > start) start = spec_tile_retire[key];
          delay = longint'(spec_first_store[key]) - longint'(start);
          if (delay > worst) begin
            worst = delay;
            worst_key = key;
          end
          total += delay;
          tiles++;

          // The 50 clocks from the last return apply where that quad was not parked, retired last
          // and came back after the tile end had reached the order unit
          if (shader.tile_last_return.exists(key) && spec_tile_retire.exists(key) &&
              !(shader.tile_last_behind.exists(key) && shader.tile_last_behind[key]) &&
              spec_tile_retire[key] <= shader.tile_last_return[key] + 10 &&
              spec_tile_end[key] <= shader.tile_last_return[key]) begin
            longint unsigned last = shader.tile_last_return[key];
            if (spec_first_store[key] - last > worst_old) worst_old = spec_first_store[key] - last;
            return_tiles++;
          end
        end
        note("retire_store", $sformatf(
             "%0d tiles measured, %0d of them without quads; %0d ended before an unparked last return that retired last",
             tiles, without_quads, return_tiles));
        if (tiles == 0) begin
          fail("retire_store", "no stored tile to measure");
        end else begin
          note("retire_store", $sformatf(
               "first store burst after the later of the last retire and the tile end at the order unit: worst %0d, mean %0.1f cycles, against 40",
               worst, $itor(total) / $itor(tiles)));
          note("retire_store", $sformatf(
               "last return to first store burst, tiles ended by then: worst %0d cycles, against 50 (%0dx%0d tiles, %0s, memory 20 cycles)",
               worst_old, tile_width_of(plan_pass), tile_height_of(plan_pass),
               plan_states[0].blend_enable[0] ? "blending on every quad" : "no blending"));
          note("retire_store", $sformatf(
               "worst tile (%0d, %0d): last retire at %0d, tile end at the order unit at %0d, first store burst at %0d",
               worst_key % 1024, worst_key / 1024,
               spec_tile_retire.exists(worst_key) ? spec_tile_retire[worst_key] : 0,
               spec_tile_end.exists(worst_key) ? spec_tile_end[worst_key] : 0,
               spec_first_store[worst_key]));
          if (worst > 40)
            target_miss("store_start", $sformatf("a tile's store started %0d cycles after its last retire or tile end, above 40",
                 worst));
          if (return_tiles == 0)
            fail("retire_store", "no tile ended before an unparked last return that retired last");
          else if (worst_old > 50)
            target_miss("return_to_store", $sformatf("a tile's store started %0d cycles after its last return, above 50",
                 worst_old));
        end
        if (no_end != 0)
          fail("retire_store", $sformatf("%0d stored tiles had no tile end at the order unit", no_end));
        if (plan_pass.width == 32) begin
          if (!shader.tile_last_return.exists(0) || !shader.tile_last_return.exists(1) ||
              shader.tile_last_return[0] != shader.tile_last_return[1])
            fail("retire_store", $sformatf(
                 "tiles (0, 0) and (1, 0) did not get their last returns on one clock (%0d and %0d)",
                 shader.tile_last_return.exists(0) ? shader.tile_last_return[0] : 0,
                 shader.tile_last_return.exists(1) ? shader.tile_last_return[1] : 0));
          else
            note("retire_store", $sformatf(
                 "tiles (0, 0) and (1, 0) returned last on one clock, stores after %0d and %0d cycles",
                 spec_first_store.exists(0) ? longint'(spec_first_store[0] - shader.tile_last_return[0]) : -1,
                 spec_first_store.exists(1) ? longint'(spec_first_store[1] - shader.tile_last_return[1]) : -1));
        end
      end

      "retire_latency": begin
        retire_monitor.active = 0;
        for (int late = 0; late < 2; late++) begin
          note("retire", $sformatf(
               "%0s free quads: %0d measured, last return to colour write worst %0d, mean %0.1f cycles, against 10 (%0dx, %0d RGBA8 target(s), D24S8, shader %0d to %0d cycles, random order)",
               late ? "late" : "early", retire_monitor.measured[late],
               retire_monitor.worst[late],
               retire_monitor.measured[late] == 0 ? 0.0 :
               $itor(retire_monitor.total[late]) / $itor(retire_monitor.measured[late]),
               sample_count_of(plan_pass), plan_pass.targets, shader.latency_min,
               shader.latency_max));
          if (retire_monitor.measured[late] == 0 && (late == 0 || plan_pass.samples != 2))
            fail("retire", $sformatf("no %0s quad measured", late ? "late" : "early"));
          note("retire", $sformatf(
               "%0s independent quads: %0d measured, worst %0d, mean %0.1f cycles, against 10 %0s",
               late ? "late" : "early", retire_monitor.independent[late], retire_monitor.worst_independent[late],
               retire_monitor.independent[late] == 0 ? 0.0 :
               $itor(retire_monitor.total_independent[late]) / $itor(retire_monitor.independent[late]),
               retire_monitor.check_independent ? "(checked)" : "(printed only, +check_independent checks it)"));
        end
        note("retire", $sformatf(
             "%0d dependent quads left out, %0d quads without a colour write; retire beat to colour write %0d to %0d cycles",
             retire_monitor.left_out, retire_monitor.not_written, retire_monitor.entry_to_write_min,
             retire_monitor.entry_to_write_max));
        if (retire_monitor.unwritten() != 0)
          fail("retire", $sformatf("%0d retire beats still open at the end of the step",
               retire_monitor.unwritten()));
      end

      "raster_rate", "raster_rate_16x16", "raster_rate_32x32": begin
        longint unsigned span = shader.last_dispatch_cycle - shader.first_dispatch_cycle;
        real quad_rate = 4.0 * $itor(shader.quads_dispatched) / $itor(span);
        real pixel_rate = $itor(bkn_dpi_counter(6)) / $itor(span);
        note("raster_rate", $sformatf(
             "%0.2f pixels per clock (4 per quad) over %0d quads in %0d cycles, %0.2f covered samples per clock, %0.1f open tiles and %0.1f parking credits in use on average",
             quad_rate,
             shader.quads_dispatched,
             span,
             pixel_rate,
             probe_open_mean(),
             probe_credit_mean()
             ));
        probe_report("raster_rate");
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
          target_miss("raster_rate", $sformatf("%0.2f pixels per clock, below 13.6", quad_rate));
      end
      // Mode tests
      "raster_rate_2x", "raster_rate_4x": begin
        longint unsigned span = shader.last_dispatch_cycle - shader.first_dispatch_cycle;
        real target = (name == "raster_rate_2x") ? 0.85 * 16 : 0.85 * 8;
        real quad_rate = 4.0 * $itor(shader.quads_dispatched) / $itor(span);
        real sample_rate = $itor(bkn_dpi_counter(6)) / $itor(span);
        note("raster_rate", $sformatf(
             "%0.2f pixels per clock (4 per quad) over %0d quads in %0d cycles, %0.2f covered samples per clock, %0.1f open tiles and %0.1f parking credits in use on average",
             quad_rate,
             shader.quads_dispatched,
             span,
             sample_rate,
             probe_open_mean(),
             probe_credit_mean()
             ));
        probe_report("raster_rate");
        note("raster_rate", $sformatf(
             "conditions: %0dx, RGBA8, D24S8, 32x32 tiles, 16- to 1024-pixel triangles, shader 64-256 cycles out of order, memory 100 cycles",
             sample_count_of(
                 plan_pass
             )
             ));
        if (quad_rate < target)
          target_miss("raster_rate", $sformatf(
               "%0.2f pixels per clock, below %0.1f", quad_rate, target));
      end
      "resolve_rate": begin
        real rate = store_pixel_rate();
        note("resolve_rate", $sformatf(
             "%0s at %0dx, %0s: %0.2f pixels per clock over %0d tiles (%0d pixels in %0d cycles with a tile storing, %0d tiles storing at once on average), memory 20 cycles, always ready",
             mode_builder::format_name(
                 plan_pass.target_format[0]
             ),
             sample_count_of(
                 plan_pass
             ),
             (plan_beats.size() == 1) ? "cleared only" : "drawn",
             rate,
             store_tile_first.size(),
             store_pixels_total,
             store_busy_cycles,
             (store_busy_cycles == 0) ? 0 : store_window_cycles / store_busy_cycles
             ));
        if (store_tile_first.size() != tiles_x_of(plan_pass) * tiles_y_of(plan_pass))
          fail("resolve_rate", $sformatf(
               "store beats seen for %0d tiles, expected %0d",
               store_tile_first.size(),
               tiles_x_of(
                   plan_pass
               ) * tiles_y_of(
                   plan_pass
               )
               ));
        if (rate < 8.0) target_miss("resolve_rate", $sformatf("%0.2f pixels per clock, below 8", rate));
      end
      "store_together": begin
        if (!shader.tile_last_return.exists(0) || !shader.tile_last_return.exists(1) ||
            shader.tile_last_return[0] != shader.tile_last_return[1]) begin
          fail("store_together", "the two tiles did not get their last return on one clock");
        end else begin
          for (int key = 0; key < 2; key++) begin
            if (!tile_first_store.exists(key)) begin
              fail("store_together", $sformatf("tile %0d has no store burst", key));
            end else if (!spec_tile_end.exists(key) || spec_tile_end[key] > shader.tile_last_return[key]) begin
              fail("store_together", $sformatf("tile %0d had not ended by its last return at %0d", key,
                   shader.tile_last_return[key]));
            end else begin
              longint unsigned delay = tile_first_store[key] - shader.tile_last_return[key];
              note("store_together", $sformatf(
                   "tile %0d: %0d cycles from its last return to its first store burst (%0dx, %0s, 32x32 tiles, memory 20 cycles)",
                   key,
                   delay,
                   sample_count_of(
                       plan_pass
                   ),
                   mode_builder::format_name(
                       plan_pass.target_format[0]
                   )
                   ));
              if (delay > 50)
                target_miss("return_to_store", $sformatf(
                     "tile %0d stored %0d cycles after its last return, above 10 for retire and 40 for the store start",
                     key,
                     delay
                     ));
            end
          end
        end
      end
      default: ;
    endcase
  endfunction

  // Specification tests: scene pieces, port counts and the tasks of each test
  localparam logic [31:0] SPEC_NEAR = 32'h3e4c_cccd;
  localparam int unsigned SPEC_PERF_COUNTERS = 13;
  localparam logic [11:0] SPEC_PERF_BASE = 12'h080;
  typedef enum int unsigned {
    PERF_TRIANGLES,
    PERF_CULLED,
    PERF_HITS,
    PERF_QUADS,
    PERF_TILES,
    PERF_HIZ_REJECTS,
    PERF_PARKED,
    PERF_CREDIT_STALLS,
    PERF_SHADER_STALLS,
    PERF_STREAM_STALLS,
    PERF_READ_BEATS,
    PERF_WRITE_BEATS,
    PERF_BUSY_CLOCKS
  } perf_counter_e;
  string perf_names[SPEC_PERF_COUNTERS] = '{
      "PERF_TRIANGLES", "PERF_CULLED", "PERF_HITS", "PERF_QUADS", "PERF_TILES",
      "PERF_HIZ_REJECTS", "PERF_PARKED", "PERF_CREDIT_STALLS", "PERF_SHADER_STALLS",
      "PERF_STREAM_STALLS", "PERF_READ_BEATS", "PERF_WRITE_BEATS", "PERF_BUSY_CLOCKS"
  };

  // Counter increments over an ordering step
  logic [31:0] order_perf_delta[SPEC_PERF_COUNTERS];

  // A D24S8 pass on 16x16 tiles whose state 0 tests LESS and writes depth
  function automatic void spec_less_plan(int unsigned width, int unsigned height);
    plan_defaults(width, height, 0, 1);
    plan_states[0].depth_enable = 1;
    plan_states[0].depth_func = 1;
    plan_states[0].depth_write = 1;
  endfunction

  function automatic state_config_t spec_blend_state();
    state_config_t state = default_state();
    state.blend_enable[0] = 1;
    state.src_color[0] = 6;
    state.dst_color[0] = 7;
    state.src_alpha[0] = 1;
    state.dst_alpha[0] = 7;
    return state;
  endfunction

  // Right triangle with legs of size pixels at (x, y), which covers the square of size / 2
  function automatic void spec_corner(int unsigned x, int unsigned y, int unsigned size,
                                      logic [31:0] z, int unsigned state, bit last);
    triangle_t triangle;
    triangle.x = '{x * PIXEL, (x + size) * PIXEL, x * PIXEL};
    triangle.y = '{y * PIXEL, y * PIXEL, (y + size) * PIXEL};
    triangle.z = '{z, z, z};
    triangle.prim_id = plan_beats.size();
    triangle.state_id = state;
    plan_beats.push_back(triangle_beat(triangle, 0, last));
  endfunction

  // Square of two triangles
  function automatic void spec_square(int unsigned x, int unsigned y, int unsigned size,
                                      logic [31:0] z, int unsigned state, bit last);
    triangle_t triangle;
    triangle.x = '{x * PIXEL, (x + size) * PIXEL, (x + size) * PIXEL};
    triangle.y = '{y * PIXEL, y * PIXEL, (y + size) * PIXEL};
    triangle.z = '{z, z, z};
    triangle.prim_id = plan_beats.size();
    triangle.state_id = state;
    plan_beats.push_back(triangle_beat(triangle, 0, 0));
    triangle.x = '{x * PIXEL, (x + size) * PIXEL, x * PIXEL};
    triangle.y = '{y * PIXEL, (y + size) * PIXEL, (y + size) * PIXEL};
    triangle.prim_id = plan_beats.size();
    plan_beats.push_back(triangle_beat(triangle, 0, last));
  endfunction

  // Tile of a store burst to any target or the depth buffer of the current pass, or -1
  function automatic int spec_store_tile(addr_t address);
    int unsigned x;
    int unsigned y;
    bit found = 0;
    for (int t = 0; t < current_pass.targets && !found; t++) begin
      if (address >= current_pass.target_base[t] &&
          address < current_pass.target_base[t] +
                    addr_t'(surface_bytes(current_pass.target_pitch[t], current_pass.height,
                                          current_pass.target_layout[t]))) begin
        surface_pixel(32'(address - current_pass.target_base[t]), current_pass.target_pitch[t],
                      format_bytes_of(current_pass.target_format[t]),
                      current_pass.target_layout[t], x, y);
        found = 1;
      end
    end
    if (!found && current_pass.depth_format != 0 && address >= current_pass.depth_base &&
        address < current_pass.depth_base + addr_t'(surface_bytes(current_pass.depth_pitch,
                                                                   current_pass.height,
                                                                   current_pass.depth_layout)))
    begin
      surface_pixel(32'(address - current_pass.depth_base), current_pass.depth_pitch,
                    depth_bytes_of(current_pass), current_pass.depth_layout, x, y);
      found = 1;
    end
    if (!found) return -1;
    return (y / tile_height_of(current_pass)) * 1024 + x / tile_width_of(current_pass);
  endfunction

  // Clocks numbered like the shader model's, counted in this block so that no other block's
  // update of the same edge can race with it
  longint unsigned spec_cycle = 0;
  longint unsigned spec_tile_end[int unsigned];
  longint unsigned spec_tile_retire[int unsigned];
  longint unsigned spec_first_store[int unsigned];
  longint unsigned spec_store_presented[$];
  logic [1:0] spec_aw_valid_before = 2'b00;
  logic [1:0] spec_aw_ready_before = 2'b00;

  // Events that the block counts, as seen at the ports
  longint unsigned spec_port_count[SPEC_PERF_COUNTERS];
  longint unsigned spec_first_write = 0;
  longint unsigned spec_last_response = 0;
  longint unsigned spec_scratch_stores = 0;

  // First error response since the last clear
  bit spec_error_seen = 0;
  longint unsigned spec_error_cycle = 0;
  axi_id_t spec_error_id;
  logic [1:0] spec_error_resp;
  int unsigned spec_error_manager;

  function automatic void spec_store_clear();
    spec_tile_end.delete();
    spec_tile_retire.delete();
    spec_first_store.delete();
  endfunction

  always @(posedge clk) begin
    spec_cycle++;
    if (!rst_n) begin
      foreach (spec_port_count[i]) spec_port_count[i] = 0;
      spec_aw_valid_before = 2'b00;
    end else begin
      // Tile ends at the order unit, on the issue channel of the microarchitecture
      for (int lane = 0; lane < LANES; lane++) begin
        if (dut.issue_valid[lane] && dut.issue[lane].kind == PAIR_TILE_END)
          spec_tile_end[int'(dut.issue[lane].job.tile_y) * 1024 + int'(dut.issue[lane].job.tile_x)]
              = spec_cycle;
      end

      // Retire of each tile's quads. A quad's last beat enters the retire stage 3 clocks after
      // its return when it was not parked, so 7 clocks after the order unit's retire notice stands
      // for the specification's 10 clocks from the return to the tile buffer, parked or not
      for (int lane = 0; lane < LANES; lane++) begin
        if (dut.retire_valid[lane])
          spec_tile_retire[(2 * int'(dut.retire[lane].qy) / tile_height_of(current_pass)) * 1024
                           + 2 * int'(dut.retire[lane].qx) / tile_width_of(current_pass)]
              = spec_cycle + 7;
      end

      for (int m = 0; m < 2; m++) begin
        // Tile store bursts, when presented and per tile
        if (awvalid[m] && awid[m] == AXI_ID_STORE) begin
          automatic int key = spec_store_tile(awaddr[m]);
          if (!spec_aw_valid_before[m] || spec_aw_ready_before[m])
            spec_store_presented.push_back(spec_cycle);
          if (key >= 0 && !spec_first_store.exists(key)) spec_first_store[key] = spec_cycle;
        end
        spec_aw_valid_before[m] = awvalid[m];
        spec_aw_ready_before[m] = awready[m];

        // Beats, responses and errors
        if (rvalid[m] && rready[m]) begin
          spec_port_count[PERF_READ_BEATS]++;
          spec_last_response = spec_cycle;
        end
        if (wvalid[m] && wready[m]) spec_port_count[PERF_WRITE_BEATS]++;
        if (bvalid[m] && bready[m]) spec_last_response = spec_cycle;
        if (awvalid[m] && awready[m] && spec_first_write == 0) spec_first_write = spec_cycle;

        // An unresolved tile store writes the first byte of its scratch area exactly once
        if (awvalid[m] && awready[m] && awid[m] == AXI_ID_STORE &&
            awaddr[m] >= current_pass.scratch_base &&
            awaddr[m] < current_pass.scratch_base + addr_t'(current_pass.scratch_bytes) &&
            (awaddr[m] - current_pass.scratch_base) % addr_t'(spec_scratch_stride(current_pass)) == 0)
          spec_scratch_stores++;
        if (!spec_error_seen && ((bvalid[m] && bready[m] && bresp[m] != AXI_RESP_OKAY) ||
                                 (rvalid[m] && rready[m] && rresp[m] != AXI_RESP_OKAY))) begin
          spec_error_seen = 1;
          spec_error_cycle = spec_cycle;
          spec_error_manager = m;
          spec_error_id = (bvalid[m] && bresp[m] != AXI_RESP_OKAY) ? bid[m] : rid[m];
          spec_error_resp = (bvalid[m] && bresp[m] != AXI_RESP_OKAY) ? bresp[m] : rresp[m];
        end
      end

      if (tri_tvalid && tri_tready && !tri_tuser[39]) spec_port_count[PERF_TRIANGLES]++;
      if (tri_tvalid && !tri_tready) spec_port_count[PERF_STREAM_STALLS]++;
      if (|(quad_valid & ~quad_ready)) spec_port_count[PERF_SHADER_STALLS]++;
      spec_port_count[PERF_QUADS] += $countones(quad_valid & quad_ready);
    end
  end

  function automatic int unsigned spec_scratch_stride(pass_config_t pass);
    return (color_footprint_of(pass) + depth_footprint_of(pass) + 255) / 256 * 256;
  endfunction

  // ERROR_INFO stream code of an AXI ID
  function automatic logic [2:0] spec_stream_code(axi_id_t id);
    case (id)
      AXI_ID_CMD: return 3'd0;
      AXI_ID_LIST: return 3'd1;
      AXI_ID_LOAD: return 3'd2;
      AXI_ID_BIN: return 3'd3;
      AXI_ID_STORE: return 3'd4;
      AXI_ID_FLUSH: return 3'd5;
      default: return 3'd7;
    endcase
  endfunction

  // Poll IRQ_STATUS over APB until one of the bits rises; o_irq is not used
  task automatic spec_wait_status(logic [31:0] bits, int unsigned limit, output logic [31:0] status);
    int unsigned waited = 0;
    status = 0;
    while ((status & bits) == 0 && waited < limit) begin
      repeat (50) @(posedge clk);
      waited += 50;
      register_read(REG_IRQ_STATUS, status);
    end
  endtask

  // With every enable clear o_irq stays low; each bit alone raises it; W1C clears the bits
  task automatic spec_irq_check(logic [31:0] bits, string what);
    logic [31:0] status;
    register_read(REG_IRQ_STATUS, status);
    if ((status & bits) != bits)
      fail("regs", $sformatf("%s: IRQ_STATUS 0x%02h, expected bits 0x%02h set", what, status, bits));
    @(posedge clk);
    if (irq) fail("regs", $sformatf("%s: o_irq high with every enable clear", what));
    for (int b = 0; b < 7; b++) begin
      if (bits[b]) begin
        register_write(REG_IRQ_ENABLE, 32'h1 << b);
        @(posedge clk);
        if (!irq) fail("regs", $sformatf("%s: o_irq low with IRQ_STATUS bit %0d enabled", what, b));
      end
    end
    register_write(REG_IRQ_ENABLE, 32'h0);
    register_write(REG_IRQ_STATUS, status);
    register_read(REG_IRQ_STATUS, status);
    if ((status & bits) != 0)
      fail("regs", $sformatf("%s: IRQ_STATUS 0x%02h after W1C", what, status));
    register_write(REG_IRQ_ENABLE, 32'h7f);
    @(posedge clk);
    if (irq) fail("regs", $sformatf("%s: o_irq high after W1C", what));
    register_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Performance counters over APB, with the port counts of the same moment
  task automatic spec_snapshot(output logic [31:0] values[SPEC_PERF_COUNTERS],
                               output longint unsigned counts[SPEC_PERF_COUNTERS],
                               output longint unsigned at);
    for (int i = 0; i < SPEC_PERF_COUNTERS; i++)
    register_read(SPEC_PERF_BASE + 12'(4 * i), values[i]);
    counts = spec_port_count;
    at = spec_cycle;
  endtask

  // Counter increments over one event, against the ports and, for a completed pass, the model
  task automatic spec_counter_check(string what, logic [31:0] earlier[SPEC_PERF_COUNTERS],
                                    longint unsigned counts_before[SPEC_PERF_COUNTERS],
                                    longint unsigned start, bit completed,
                                    longint unsigned scratch_before);
    logic [31:0] after[SPEC_PERF_COUNTERS];
    longint unsigned counts_after[SPEC_PERF_COUNTERS];
    longint unsigned now;
    logic [31:0] delta[SPEC_PERF_COUNTERS];
    int unsigned exact[6] = '{PERF_TRIANGLES, PERF_QUADS, PERF_SHADER_STALLS, PERF_STREAM_STALLS,
                              PERF_READ_BEATS, PERF_WRITE_BEATS};
    spec_snapshot(after, counts_after, now);
    foreach (delta[i]) delta[i] = after[i] - earlier[i];
    note("regs", $sformatf(
         "%s: triangles %0d, culled %0d, hits %0d, quads %0d, tiles %0d, hiz rejects %0d, parked %0d, credit stalls %0d, shader stalls %0d, stream stalls %0d, read beats %0d, write beats %0d, busy %0d",
         what, delta[0], delta[1], delta[2], delta[3], delta[4], delta[5], delta[6], delta[7],
         delta[8], delta[9], delta[10], delta[11], delta[12]));
    foreach (exact[i]) begin
      longint unsigned seen = counts_after[exact[i]] - counts_before[exact[i]];
      if (delta[exact[i]] != 32'(seen))
        fail("regs", $sformatf("%s: %s rose by %0d, the ports show %0d", what,
             perf_names[exact[i]], delta[exact[i]], seen));
    end
    if (delta[PERF_PARKED] > delta[PERF_QUADS])
      fail("regs", $sformatf("%s: PERF_PARKED %0d above PERF_QUADS %0d", what,
           delta[PERF_PARKED], delta[PERF_QUADS]));
    if (delta[PERF_PARKED] == 0 && delta[PERF_CREDIT_STALLS] != 0)
      fail("regs", $sformatf("%s: %0d credit stalls with no quad parked", what,
           delta[PERF_CREDIT_STALLS]));
    if (delta[PERF_BUSY_CLOCKS] > now - start)
      fail("regs", $sformatf("%s: PERF_BUSY_CLOCKS rose by %0d in %0d clocks", what,
           delta[PERF_BUSY_CLOCKS], now - start));
    if (completed) begin
      int unsigned hits = bkn_dpi_counter(3) + bkn_dpi_counter(4);
      longint unsigned stores = tiles_x_of(plan_pass) * tiles_y_of(plan_pass) +
          spec_scratch_stores - scratch_before;
      if (delta[PERF_CULLED] != bkn_dpi_counter(2))
        fail("regs", $sformatf("%s: PERF_CULLED rose by %0d, the model culls %0d", what,
             delta[PERF_CULLED], bkn_dpi_counter(2)));
      if (delta[PERF_HITS] != hits)
        fail("regs", $sformatf("%s: PERF_HITS rose by %0d, the model lists %0d entries", what,
             delta[PERF_HITS], hits));
      if (delta[PERF_TILES] != 32'(stores))
        fail("regs", $sformatf("%s: PERF_TILES rose by %0d for %0d tiles and %0d scratch stores",
             what, delta[PERF_TILES], tiles_x_of(plan_pass) * tiles_y_of(plan_pass),
             spec_scratch_stores - scratch_before));
      if (spec_last_response > spec_first_write &&
          delta[PERF_BUSY_CLOCKS] < spec_last_response - spec_first_write)
        fail("regs", $sformatf("%s: PERF_BUSY_CLOCKS rose by %0d, but writes ran for %0d clocks",
             what, delta[PERF_BUSY_CLOCKS], spec_last_response - spec_first_write));
    end
  endtask

  // One pass of regs_counters: submit, wait for the status bits, check them and the counters
  task automatic spec_counter_pass(int unsigned step);
    logic [31:0] earlier[SPEC_PERF_COUNTERS];
    longint unsigned counts_before[SPEC_PERF_COUNTERS];
    longint unsigned start;
    logic [31:0] status;
    logic [31:0] data;
    logic [31:0] count_before[4];
    logic [31:0] expected;
    string what;
    bit rejected = (step == 2);
    int unsigned lasts = last_beats_accepted + 1;
    longint unsigned scratch_before;
    case (step)
      0: begin
        what = "frame pass";
        expected = 32'h1 << IRQ_PASS_DONE_BIT;
      end
      1: begin
        what = "strip pass";
        expected = (32'h1 << IRQ_PASS_DONE_BIT) | (32'h1 << IRQ_STRIP_DONE_BIT);
      end
      2: begin
        what = "rejected descriptor";
        expected = 32'h1 << IRQ_DESC_ERROR_BIT;
      end
      default: begin
        what = "pool exhaustion";
        expected = (32'h1 << IRQ_PASS_DONE_BIT) | (32'h1 << IRQ_SEGMENT_DONE_BIT);
      end
    endcase
    note("regs", what);
    for (int i = 0; i < 4; i++) register_read(REG_PASS_DONE_COUNT + 12'(4 * i), count_before[i]);
    spec_snapshot(earlier, counts_before, start);
    scratch_before = spec_scratch_stores;
    spec_first_write = 0;
    plan_done = 0;
    if (rejected) begin
      // The model refuses the descriptor too, and every beat up to TLAST is dropped
      current_pass = plan_pass;
      pass_builder::load_memory(plan_pass, plan_states, ring_tail, random);
      if (bkn_dpi_begin_pass(longint'(RING_BASE + addr_t'(256 * ring_tail))) == 0)
        fail("regs", "the model took a descriptor with tile_size 3");
      ring_tail = (ring_tail + 1) % RING_ENTRIES;
      register_write(REG_RING_TAIL, ring_tail);
      foreach (plan_beats[i]) vertex.push(plan_beats[i]);
      while (last_beats_accepted < lasts) @(posedge clk);
      void'(bkn_dpi_finish_pass());
    end else begin
      execute_plan();
    end
    spec_wait_status(rejected ? expected : (32'h1 << IRQ_PASS_DONE_BIT), 400_000, status);
    repeat (20) @(posedge clk);
    register_read(REG_IRQ_STATUS, status);
    if ((status & IRQ_ERRORS & ~expected) != 0)
      fail("regs", $sformatf("%s: IRQ_STATUS 0x%02h", what, status));
    spec_irq_check(expected, what);

    // Event counters and the pass ID
    register_read(REG_PASS_DONE_COUNT, data);
    if (data - count_before[0] != (rejected ? 0 : 1))
      fail("regs", $sformatf("%s: PASS_DONE_COUNT rose by %0d", what, data - count_before[0]));
    register_read(REG_DESC_ERROR_COUNT, data);
    if (data - count_before[1] != (rejected ? 1 : 0))
      fail("regs", $sformatf("%s: DESC_ERROR_COUNT rose by %0d", what, data - count_before[1]));
    register_read(REG_ABORT_COUNT, data);
    if (data != count_before[2])
      fail("regs", $sformatf("%s: ABORT_COUNT changed to %0d", what, data));
    register_read(REG_SEGMENT_COUNT, data);
    if ((step == 3) ? (data == count_before[3]) : (data != count_before[3]))
      fail("regs", $sformatf("%s: SEGMENT_COUNT went from %0d to %0d", what, count_before[3],
           data));
    register_read(REG_RING_HEAD, data);
    if (data != ring_tail) fail("regs", $sformatf("%s: RING_HEAD %0d, RING_TAIL %0d", what, data,
                                ring_tail));
    if (!rejected) begin
      register_read(REG_LAST_PASS_ID, data);
      if (data != plan_pass.pass_id)
        fail("regs", $sformatf("%s: LAST_PASS_ID 0x%0h, expected 0x%0h", what, data,
             plan_pass.pass_id));
      passes_done++;
      void'(check_images(plan_pass));
    end
    spec_counter_check(what, earlier, counts_before, start, !rejected, scratch_before);
  endtask

  // Reset values and access types of the registers that top_regs leaves out
  task automatic spec_register_table();
    logic [31:0] data;
    bit error;
    note("regs", "performance counters: reset values and read-only access");
    for (int i = 0; i < SPEC_PERF_COUNTERS; i++) begin
      logic [11:0] address = SPEC_PERF_BASE + 12'(4 * i);
      apb.read(address, data, error);
      if (error || data != 0)
        fail("regs", $sformatf("%s reads 0x%08h PSLVERR %0d after reset", perf_names[i], data,
             error));
      apb.write(address, 32'hffff_ffff, error);
      if (!error) fail("regs", $sformatf("write to %s without PSLVERR", perf_names[i]));
      apb.read(address, data, error);
      if (data != 0)
        fail("regs", $sformatf("%s changed to 0x%08h by a refused write", perf_names[i], data));
    end
    apb.read(12'h0b4, data, error);
    if (!error || data != 0)
      fail("regs", $sformatf("read of undefined 0x0b4: 0x%08h PSLVERR %0d", data, error));
    apb.write(REG_RING_SIZE, 32'h0, error);
    if (!error) fail("regs", "RING_SIZE write of 0 without PSLVERR");
    apb.read(REG_RING_SIZE, data, error);
    if (data[15:0] != 16'h1) fail("regs", $sformatf("RING_SIZE 0x%0h after a refused write of 0",
                                 data));
  endtask

  task automatic test_spec_regs();
    logic [31:0] data;
    logic [31:0] earlier[SPEC_PERF_COUNTERS];
    longint unsigned counts_before[SPEC_PERF_COUNTERS];
    longint unsigned start;
    bit error;
    int unsigned step = 0;

    // An access in the first clock after reset
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    apb.read(SPEC_PERF_BASE + 12'(4 * PERF_TRIANGLES), data, error);
    if (error || data != 0)
      fail("regs", $sformatf("PERF_TRIANGLES right after reset: 0x%08h PSLVERR %0d", data, error));
    spec_register_table();

    // ABORT while idle: status, o_irq, no count
    setup_ring();
    register_write(REG_IRQ_ENABLE, 32'h0);
    spec_snapshot(earlier, counts_before, start);
    register_write(REG_CTRL, 32'h3);
    register_read(REG_CTRL, data);
    if (data[1]) fail("regs", "CTRL.ABORT reads 1");
    spec_wait_status(32'h1 << IRQ_ABORT_DONE_BIT, 2000, data);
    spec_irq_check(32'h1 << IRQ_ABORT_DONE_BIT, "idle abort");
    register_read(REG_ABORT_COUNT, data);
    if (data != 0) fail("regs", $sformatf("ABORT_COUNT %0d after an idle abort", data));
    spec_counter_check("idle abort", earlier, counts_before, start, 0, spec_scratch_stores);

    // Passes of each status bit
    while (prepare("regs_counters", step)) begin
      spec_counter_pass(step);
      step++;
    end

    // Bus error and protocol violation
    for (int round = 0; round < 2; round++) begin
      spec_snapshot(earlier, counts_before, start);
      spec_error_round(round ? 4 : 0, 1);
      spec_counter_check(round ? "protocol violation" : "bus error", earlier, counts_before, start,
                         0, spec_scratch_stores);
    end
  endtask

  // Error rounds: an error response on an address range, then a beat inside another's interval,
  // then a beat in the reserved clocks of a frame
  task automatic spec_error_round(int unsigned round, bit check_irq);
    logic [31:0] status;
    logic [31:0] data;
    logic [31:0] aborts_before;
    logic [31:0] expected_info = 0;
    logic [31:0] expected_bits;
    int unsigned late_stores = 0;
    int unsigned lasts;
    longint unsigned trigger;
    int unsigned quads_before = shader.quads_dispatched;
    bit protocol = (round >= 4);
    string what;

    spec_less_plan(128, 96);
    random_scene(random, 300, 128, 96, 16, 1000, 1, plan_beats);
    plan_lists = 0;
    plan_done = 0;
    case (round)
      0: begin
        what = "SLVERR on a tile store write of m0";
        gen_memory[0].memory.inject_range(1, plan_pass.target_base[0],
            plan_pass.target_base[0] + addr_t'(plan_pass.target_pitch[0] * 96), AXI_RESP_SLVERR, 1);
      end
      1: begin
        what = "DECERR on a list read of m0";
        gen_memory[0].memory.inject_range(0, plan_pass.pool_base,
            plan_pass.pool_base + addr_t'(plan_pass.pool_bytes), AXI_RESP_DECERR, 1);
      end
      2: begin
        what = "SLVERR on a binning write of m1";
        gen_memory[1].memory.inject_range(1, plan_pass.pool_base,
            plan_pass.pool_base + addr_t'(plan_pass.pool_bytes), AXI_RESP_SLVERR, 1);
      end
      3: begin
        what = "DECERR on a depth load of m1";
        plan_pass.depth_load = 1;
        gen_memory[1].memory.inject_range(0, plan_pass.depth_base,
            plan_pass.depth_base + addr_t'(plan_pass.depth_pitch * 96), AXI_RESP_DECERR, 1);
      end
      4: begin
        what = "a return beat inside the interval of the one before (4x, interval 2)";
        plan_pass.samples = 2;
        mode_builder::finish_layout(plan_pass);
      end
      default: what = "a return beat in the reserved clocks of a frame";
    endcase
    note("abort", $sformatf("round %0d: %s", round, what));
    register_read(REG_ABORT_COUNT, aborts_before);
    spec_error_seen = 0;
    spec_store_presented.delete();
    lasts = last_beats_accepted + 1;
    execute_plan();

    // Trigger: the error response's handshake, or the beat that breaks the rule
    if (protocol) begin
      while (shader.quads_dispatched - quads_before < 50) @(posedge clk);
      shader.break_cycle = 0;
      if (round == 4) shader.break_interval = 1;
      else shader.break_frame = 1;
      for (int waited = 0; waited < 20_000 && shader.break_cycle == 0; waited++) @(posedge clk);
      trigger = shader.break_cycle;
      note("abort", $sformatf("%s: sent at clock %0d", what, trigger));
      if (trigger == 0) fail("abort", $sformatf("%s: the shader model found no chance to break the rule",
                             what));
    end else begin
      for (int waited = 0; waited < 400_000 && !spec_error_seen; waited++) @(posedge clk);
      trigger = spec_error_cycle;
      if (!spec_error_seen) fail("abort", $sformatf("%s: no error response was sent", what));
      expected_info = {1'b1, 13'b0, spec_error_resp, 7'b0, 1'(spec_error_manager), 5'b0,
                       spec_stream_code(spec_error_id)};
      note("abort", $sformatf("%s: response 0x%0h on ID %0d of m%0d at clock %0d", what,
           spec_error_resp, spec_error_id, spec_error_manager, trigger));
    end

    // ABORT_DONE, with every transaction and quad back
    expected_bits = (32'h1 << IRQ_ABORT_DONE_BIT) |
        (32'h1 << (protocol ? IRQ_PROTOCOL_ERROR_BIT : IRQ_BUS_ERROR_BIT));
    spec_wait_status(32'h1 << IRQ_ABORT_DONE_BIT, 200_000, status);
    repeat (20) @(posedge clk);
    register_read(REG_IRQ_STATUS, status);
    if ((status & expected_bits) != expected_bits || status[IRQ_PASS_DONE_BIT] ||
        status[IRQ_DESC_ERROR_BIT] || status[protocol ? IRQ_BUS_ERROR_BIT : IRQ_PROTOCOL_ERROR_BIT])
      fail("abort", $sformatf("%s: IRQ_STATUS 0x%02h, expected 0x%02h", what, status,
           expected_bits));
    abort_quiet_check(what);
    foreach (spec_store_presented[i]) if (spec_store_presented[i] > trigger + 8) late_stores++;
    note("abort", $sformatf("%s: %0d tile store bursts presented after the trigger, %0d of them later than 8 clocks",
         what, spec_store_presented.size(), late_stores));
    if (late_stores != 0)
      fail("abort", $sformatf("%s: %0d tile store bursts presented more than 8 clocks after the trigger",
           what, late_stores));

    // Counts and error information
    register_read(REG_ABORT_COUNT, data);
    if (data - aborts_before != 1)
      fail("abort", $sformatf("%s: ABORT_COUNT rose by %0d, expected 1", what,
           data - aborts_before));
    register_read(REG_ERROR_INFO, data);
    if (data != expected_info)
      fail("abort", $sformatf("%s: ERROR_INFO 0x%08h, expected 0x%08h", what, data,
           expected_info));
    if (check_irq) spec_irq_check(expected_bits, what);
    else register_write(REG_IRQ_STATUS, status);
    register_read(REG_ERROR_INFO, data);
    if (data != 0)
      fail("abort", $sformatf("%s: ERROR_INFO 0x%08h after BUS_ERROR was cleared", what, data));
    while (last_beats_accepted < lasts) @(posedge clk);
    register_read(REG_STATUS, data);
    if (data[4:0] != 0) fail("abort", $sformatf("%s: STATUS 0x%02h after the abort", what, data));
    gen_memory[0].memory.injections.delete();
    gen_memory[1].memory.injections.delete();
    passes_done++;
  endtask

  task automatic test_spec_abort();
    setup_ring();
    for (int round = 0; round < 6; round++) begin
      spec_error_round(round, 0);

      // The following pass is checked in full
      note("abort", "following pass");
      spec_less_plan(64, 64);
      random_scene(random, 100, 64, 64, 16, 400, 1, plan_beats);
      execute_plan();
    end
  endtask

  // Steps of hierarchical Z and incremental render: every image exact against the model, and
  // the register that each step is about read before and after it
  task automatic test_spec_steps(string name);
    int unsigned step = 0;
    int unsigned last_step = '1;
    int unsigned first_step = 0;
    logic [11:0] address = (name == "hiz" || name == "hiz_bounds") ?
        SPEC_PERF_BASE + 12'(4 * PERF_HIZ_REJECTS) : REG_SEGMENT_COUNT;
    // Run a range of steps, so that the long steps run as tests of their own. The scenes of the
    // steps before the first are drawn and dropped, so that each step gets its scene of a full run.
    void'($value$plusargs("first_step=%d", first_step));
    void'($value$plusargs("last_step=%d", last_step));
    setup_ring();
    while (step < first_step && prepare(name, step)) step++;
    while (step >= first_step && step <= last_step && prepare(name, step)) begin
      logic [31:0] earlier;
      logic [31:0] later;
      register_read(address, earlier);
      segment_interrupts = 0;
      strip_interrupts = 0;
      execute_plan();
      register_read(address, later);
      if (name == "hiz") spec_hiz_check(step, later - earlier);
      else if (name == "hiz_bounds") spec_hiz_bounds_check(step, later - earlier);
      else if (name == "incremental_strip") spec_strip_segment_check(step, later - earlier);
      else spec_segment_check(step, later - earlier);
      step++;
    end
    if (step <= first_step) fail("test", $sformatf("no step %0d", first_step));
  endtask

  function automatic void spec_hiz_check(int unsigned step, logic [31:0] rejects);
    note("hiz", $sformatf(
         "step %0d (%0s, hierarchical Z %0s): PERF_HIZ_REJECTS rose by %0d",
         step, (step < 2) ? "occluder at 0.2, LESS triangles behind it" :
         (step < 4) ? "ALWAYS quads at 0.9 in flight over blocks at 0.2, then LESS at 0.5" :
         "occluder at 0.2, stencil-writing LESS triangles behind it",
         plan_pass.hiz_off ? "off" : "on", rejects));
    if (plan_pass.hiz_off && rejects != 0) fail("hiz", "blocks rejected with hiz_off set");
    if (step >= 4 && rejects != 0)
      fail("hiz", "blocks rejected for a state whose stencil operations write");
    if (step == 0 && rejects == 0) fail("hiz", "no block rejected behind a full-area occluder");
  endfunction

  // Hierarchical Z: the occluder depths, the states of every step and flat triangles
  localparam logic [31:0] SPEC_CLEAR_NEAR = 32'h3e80_0000;
  localparam logic [31:0] SPEC_FAR = 32'h3f40_0000;
  localparam logic [31:0] SPEC_HALF = 32'h3f00_0000;
  localparam logic [31:0] SPEC_BACK = 32'h3f66_6666;
  localparam logic [31:0] SPEC_FRONT = 32'h3dcc_cccd;
  int unsigned spec_predicted_blocks = 0;
  int unsigned spec_touched_blocks = 0;

  // States 0 and 1 can be rejected (the second with stencil on and every operation KEEP),
  // 2 draws, 3 to 7 must never be rejected, 8 draws late, and 9 tests without writing
  function automatic void spec_hiz_states(bit far);
    foreach (plan_states[s]) plan_states[s] = default_state();
    plan_states[0].depth_enable = 1;
    plan_states[0].depth_write = 1;
    plan_states[0].depth_func = far ? 4 : 1;
    plan_states[1] = plan_states[0];
    plan_states[1].depth_func = far ? 6 : 3;
    plan_states[1].stencil_enable = 1;
    plan_states[1].stencil_func = '{7, 7};
    plan_states[1].write_mask = '{8'hff, 8'hff};
    plan_states[2] = plan_states[0];
    plan_states[2].depth_func = 7;
    plan_states[3] = plan_states[0];
    plan_states[3].depth_func = 0;
    plan_states[4] = plan_states[0];
    plan_states[4].depth_func = 2;
    plan_states[5] = plan_states[0];
    plan_states[5].depth_func = 5;
    plan_states[6] = plan_states[0];
    plan_states[6].depth_func = 1;
    plan_states[6].stencil_enable = 1;
    plan_states[6].stencil_func = '{7, 7};
    plan_states[6].depth_fail_op = '{6, 6};
    plan_states[6].write_mask = '{8'hff, 8'hff};
    plan_states[7] = plan_states[2];
    plan_states[7].depth_write = 0;
    plan_states[8] = plan_states[2];
    plan_states[8].may_discard = 1;
    plan_states[9] = plan_states[0];
    plan_states[9].depth_write = 0;
    plan_pass.state_count = 10;
    plan_pass.stencil_clear = 8'h40;
  endfunction

  // Blocks of a triangle: those with a covered sample, and those of the tiles its box meets
  function automatic void spec_block_counts(triangle_t triangle, output int unsigned covered,
                                            output int unsigned touched);
    longint x[3];
    longint y[3];
    longint area;
    longint edge_dx[3];
    longint edge_dy[3];
    bit top_left[3];
    longint min_x;
    longint max_x;
    longint min_y;
    longint max_y;
    int signed box[4];
    int signed offset_x[4];
    int signed offset_y[4];
    int unsigned samples = sample_count_of(plan_pass);
    covered = 0;
    touched = 0;
    for (int v = 0; v < 3; v++) begin
      x[v] = triangle.x[v];
      y[v] = triangle.y[v];
    end

    // Take the area, and swap to positive area
    area = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0]);
    if (area == 0) return;
    if (area < 0) begin
      longint swap = x[1];
      x[1] = x[2];
      x[2] = swap;
      swap = y[1];
      y[1] = y[2];
      y[2] = swap;
    end
    for (int e = 0; e < 3; e++) begin
      edge_dx[e] = x[(e+1)%3] - x[e];
      edge_dy[e] = y[(e+1)%3] - y[e];
      top_left[e] = edge_dy[e] < 0 || (edge_dy[e] == 0 && edge_dx[e] > 0);
    end

    // Clip the pixel box to the render area
    min_x = x[0];
    max_x = x[0];
    min_y = y[0];
    max_y = y[0];
    for (int v = 1; v < 3; v++) begin
      if (x[v] < min_x) min_x = x[v];
      if (x[v] > max_x) max_x = x[v];
      if (y[v] < min_y) min_y = y[v];
      if (y[v] > max_y) max_y = y[v];
    end
    if (max_x < 0 || max_y < 0 || (min_x >>> 8) >= longint'(plan_pass.width) ||
        (min_y >>> 8) >= longint'(plan_pass.height))
      return;
    box[0] = (min_x < 0) ? 0 : int'(min_x >>> 8);
    box[1] = (min_y < 0) ? 0 : int'(min_y >>> 8);
    box[2] = ((max_x >>> 8) >= longint'(plan_pass.width)) ? int'(plan_pass.width) - 1 :
        int'(max_x >>> 8);
    box[3] = ((max_y >>> 8) >= longint'(plan_pass.height)) ? int'(plan_pass.height) - 1 :
        int'(max_y >>> 8);

    // Every block of the tiles of the tile box may be tested
    for (int tile_y = box[1] / int'(tile_height_of(plan_pass));
         tile_y <= box[3] / int'(tile_height_of(plan_pass)); tile_y++) begin
      for (int tile_x = box[0] / int'(tile_width_of(plan_pass));
           tile_x <= box[2] / int'(tile_width_of(plan_pass)); tile_x++) begin
        int right = (tile_x + 1) * int'(tile_width_of(plan_pass));
        int bottom = (tile_y + 1) * int'(tile_height_of(plan_pass));
        if (right > int'(plan_pass.width)) right = int'(plan_pass.width);
        if (bottom > int'(plan_pass.height)) bottom = int'(plan_pass.height);
        touched += ((right - tile_x * int'(tile_width_of(plan_pass)) + 7) / 8) *
            ((bottom - tile_y * int'(tile_height_of(plan_pass)) + 7) / 8);
      end
    end

    // Sample offsets in 1/256 pixel
    case (samples)
      1: begin
        offset_x = '{0, 0, 0, 0};
        offset_y = '{0, 0, 0, 0};
      end
      2: begin
        offset_x = '{64, -64, 0, 0};
        offset_y = '{64, -64, 0, 0};
      end
      default: begin
        offset_x = '{-32, 96, -96, 32};
        offset_y = '{-96, -32, 32, 96};
      end
    endcase

    // Test every sample of every block of the box
    for (int block_y = box[1] / 8; block_y <= box[3] / 8; block_y++) begin
      for (int block_x = box[0] / 8; block_x <= box[2] / 8; block_x++) begin
        bit hit = 0;
        for (int py = 8 * block_y; py < 8 * block_y + 8 && !hit; py++) begin
          for (int px = 8 * block_x; px < 8 * block_x + 8 && !hit; px++) begin
            if (px < box[0] || px > box[2] || py < box[1] || py > box[3]) continue;
            for (int i = 0; i < samples && !hit; i++) begin
              longint sample_x = 256 * px + 128 + offset_x[i];
              longint sample_y = 256 * py + 128 + offset_y[i];
              bit in_triangle = 1;
              for (int e = 0; e < 3; e++) begin
                longint value = edge_dx[e] * (sample_y - y[e]) - edge_dy[e] * (sample_x - x[e]);
                if (!(value > 0 || (value == 0 && top_left[e]))) in_triangle = 0;
              end
              hit = in_triangle;
            end
          end
        end
        if (hit) covered++;
      end
    end
  endfunction

  // Flat triangle of random size and place, its covered blocks counted when it must be rejected
  function automatic void spec_flat_triangle(int unsigned state, logic [31:0] z, bit counted);
    triangle_t triangle;
    int unsigned size = random.range(4, 40);
    int signed origin_x = random.signed_range(-8, int'(plan_pass.width) - 4) * PIXEL;
    int signed origin_y = random.signed_range(-8, int'(plan_pass.height) - 4) * PIXEL;
    int unsigned covered;
    int unsigned touched;
    for (int v = 0; v < 3; v++) begin
      triangle.x[v] = origin_x + random.signed_range(0, int'(size) * PIXEL);
      triangle.y[v] = origin_y + random.signed_range(0, int'(size) * PIXEL);
    end
    triangle.state_id = state;
    triangle.z = '{z, z, z};
    triangle.prim_id = plan_beats.size();
    plan_beats.push_back(triangle_beat(triangle, 0, 0));
    if (counted) begin
      spec_block_counts(triangle, covered, touched);
      spec_predicted_blocks += covered;
      spec_touched_blocks += touched;
    end
  endfunction

  // Flat triangles: behind the occluder (states 0 and 1, counted), or drawn (state 2)
  function automatic void spec_flat_triangles(int unsigned count, bit far, bit behind);
    for (int i = 0; i < count; i++) begin
      int unsigned state = behind ? random.range(0, 1) : 2;
      logic [31:0] z;
      if (!behind) begin
        z = 32'h3e99_999a + random.range(0, 32'h0099_9999);
      end else begin
        // The first function of the pair also fails on the occluder's own depth
        case (random.range((state == 0) ? 0 : 1, 2))
          0: z = far ? SPEC_FAR : SPEC_CLEAR_NEAR;
          1: z = SPEC_HALF;
          default: z = far ? SPEC_FRONT : SPEC_BACK;
        endcase
      end
      spec_flat_triangle(state, z, behind);
    end
  endfunction

  // Over every block an ALWAYS quad at 0.9 with depth write, early or late, and then a LESS one
  // at 0.5 on the same samples, then functions and stencil states that never reject. The late
  // quad (1x only) discards about one pixel in eight, so some of its samples in each block
  // survive.
  function automatic void spec_zero_scene();
    for (int block = 0; block < 64; block++) begin
      spec_corner(8 * (block % 8), 8 * (block / 8), 16, SPEC_BACK,
                  (block % 2 && plan_pass.samples != 2) ? 8 : 2, 0);
      spec_corner(8 * (block % 8), 8 * (block / 8), 16, SPEC_HALF, 0, 0);
    end
    for (int i = 0; i < 40; i++) begin
      triangle_t triangle;
      int unsigned state = random.range(3, 7);
      int signed origin_x = random.signed_range(-8, 56) * PIXEL;
      int signed origin_y = random.signed_range(-8, 56) * PIXEL;
      logic [31:0] z = (state == 5) ? SPEC_CLEAR_NEAR : ((state == 7) ? SPEC_BACK : SPEC_HALF);
      for (int v = 0; v < 3; v++) begin
        triangle.x[v] = origin_x + random.signed_range(0, 24 * PIXEL);
        triangle.y[v] = origin_y + random.signed_range(0, 24 * PIXEL);
      end
      triangle.state_id = state;
      triangle.z = '{z, z, z};
      triangle.prim_id = plan_beats.size();
      plan_beats.push_back(triangle_beat(triangle, 0, 0));
    end
  endfunction

  // Rejections that the specification makes certain. A pair of a triangle and a block counts
  // once, and only where the triangle covers a sample, so behind the clear value the count is
  // exact. Behind a drawn occluder the occluder's quads may still be in flight.
  function automatic void spec_hiz_bounds_check(int unsigned step, logic [31:0] rejects);
    int unsigned setup = step / 2;
    int unsigned least = spec_predicted_blocks;
    int unsigned most = spec_predicted_blocks;
    string scene = (setup < 8) ? "clear value as occluder, flat triangles behind it" :
        (setup >= 14) ? "clear value as occluder, flat triangles behind it, 32-pixel-wide tiles" :
        (setup < 10) ? "ALWAYS quads then LESS ones over every block, NEVER, EQUAL, NOTEQUAL, stencil writes" :
        (setup < 12) ? "occluder drawn first, flat triangles behind it" :
        "depth loaded, flat triangles at the far end of the range, then ones that write nothing";
    if (setup >= 10 && setup < 12) least = 1;
    if (plan_pass.hiz_off) begin
      least = 0;
      most = 0;
    end
    note("hiz", $sformatf(
         "step %0d (%0s, %0s, %0dx, %0s, hierarchical Z %0s): PERF_HIZ_REJECTS rose by %0d, expected %0d to %0d (blocks of the tiles that the triangles' boxes meet: %0d)",
         step, scene, plan_states[0].depth_func == 1 ? "LESS and LEQUAL" : "GREATER and GEQUAL",
         sample_count_of(plan_pass), plan_pass.depth_format == 1 ? "D24S8" : "D32F_S8X24",
         plan_pass.hiz_off ? "off" : "on", rejects, least, most, spec_touched_blocks));
    if (rejects < least || rejects > most)
      fail("hiz", $sformatf("step %0d: %0d blocks rejected, expected %0d to %0d", step, rejects,
           least, most));
  endfunction

  // In strip binning each strip's units alone force segments
  function automatic int unsigned spec_strip_least_segments(pass_config_t pass);
    int unsigned least = 0;
    int unsigned pool_units = pass.pool_bytes / 512;
    for (int strip = 0; strip < bkn_dpi_domains(); strip++) begin
      bit records[int unsigned];
      int unsigned chunks = 0;
      int unsigned units;
      int count = bkn_dpi_large_count(strip);
      for (int y = strip * pass.strip_rows; y < (strip + 1) * pass.strip_rows && y < tiles_y_of(pass);
           y++) begin
        for (int x = 0; x < tiles_x_of(pass); x++) begin
          int tile_count = bkn_dpi_tile_count(x, y);
          chunks += (tile_count + ENTRIES_PER_CHUNK - 1) / ENTRIES_PER_CHUNK;
          for (int i = 0; i < tile_count; i++) records[bkn_dpi_tile_prim(x, y, i)] = 1;
        end
      end
      chunks += (count + ENTRIES_PER_CHUNK - 1) / ENTRIES_PER_CHUNK;
      for (int i = 0; i < count; i++) records[bkn_dpi_large_prim(strip, i)] = 1;
      units = (chunks + 3) / 4 + (records.size() + RECORDS_PER_BLOCK - 1) / RECORDS_PER_BLOCK;
      note("incremental", $sformatf("strip %0d: %0d pool units needed against %0d", strip, units,
           pool_units));
      least += (units + pool_units - 1) / pool_units - 1;
    end
    return least;
  endfunction

  function automatic void spec_strip_segment_check(int unsigned step, logic [31:0] segments);
    int unsigned least = spec_strip_least_segments(plan_pass);
    note("incremental", $sformatf(
         "step %0d (%0dx, %0s, strip binning): %0d segments ended, %0d SEGMENT_DONE interrupts, %0d STRIP_DONE interrupts, at least %0d segments needed",
         step, sample_count_of(plan_pass), plan_pass.depth_format == 1 ? "D24S8" : "D32F_S8X24",
         segments, segment_interrupts, strip_interrupts, least));
    if (least == 0) fail("incremental", "no strip needs more than the pool, so no segment is forced");
    if (segments < least)
      fail("incremental", $sformatf("SEGMENT_COUNT rose by %0d, at least %0d expected", segments,
           least));
    if (segment_interrupts == 0 || segment_interrupts > segments)
      fail("incremental", $sformatf("%0d SEGMENT_DONE interrupts for %0d segments",
           segment_interrupts, segments));
  endfunction

  function automatic void spec_segment_check(int unsigned step, logic [31:0] segments);
    int unsigned units = pool_units_needed(plan_pass);
    int unsigned least = (units + plan_pass.pool_bytes / 512 - 1) / (plan_pass.pool_bytes / 512) - 1;
    note("incremental", $sformatf(
         "step %0d (%0dx, depth format %0d, %0s): %0d segments ended, %0d SEGMENT_DONE interrupts, %0d pool units needed against %0d, so at least %0d and at most %0d segments",
         step, sample_count_of(plan_pass), plan_pass.depth_format,
         (step < 2) ? "chunks run out inside one triangle" : "record blocks run out",
         segments, segment_interrupts, units, plan_pass.pool_bytes / 512, least, units));
    if (least == 0) fail("incremental", "the scene fits the pool, so it forces no segment");
    if (segments < least || segments > units)
      fail("incremental", $sformatf("SEGMENT_COUNT rose by %0d", segments));
    if (segment_interrupts == 0 || segment_interrupts > segments)
      fail("incremental", $sformatf("%0d SEGMENT_DONE interrupts for %0d segments",
           segment_interrupts, segments));
  endfunction


  // Mode tests: store beats of the colour targets per tile, and the shader hold
  typedef struct {
    int          key;
    int unsigned bytes_per_pixel;
  } store_burst_t;

  store_burst_t store_bursts[2][$];
  longint unsigned store_tile_first[int];
  longint unsigned store_tile_last[int];
  int unsigned store_pixels_total = 0;
  longint unsigned store_window_cycles = 0;
  longint unsigned store_busy_cycles = 0;
  int unsigned hold_until_quads = 0;

  function automatic void store_figures_clear();
    store_tile_first.delete();
    store_tile_last.delete();
    store_pixels_total = 0;
    store_busy_cycles  = 0;
  endfunction

  // Target and tile of a store burst, or -1 for any other write
  function automatic int store_tile_key(addr_t address, axi_id_t id,
                                        output int unsigned bytes_per_pixel);
    bytes_per_pixel = 0;
    if (id != AXI_ID_STORE) return -1;
    for (int t = 0; t < current_pass.targets; t++) begin
      addr_t size = addr_t'(surface_bytes(current_pass.target_pitch[t], current_pass.height,
                                          current_pass.target_layout[t]));
      if (address >= current_pass.target_base[t] && address < current_pass.target_base[t] + size)
      begin
        int unsigned x;
        int unsigned y;
        bytes_per_pixel = format_bytes_of(current_pass.target_format[t]);
        surface_pixel(32'(address - current_pass.target_base[t]), current_pass.target_pitch[t],
                      bytes_per_pixel, current_pass.target_layout[t], x, y);
        return t * 65536 + (y / tile_height_of(current_pass)) * 256 + x / tile_width_of(current_pass);
      end
    end
    return -1;
  endfunction

  // Stored pixels per cycle in which some tile's store is under way. Tiles store interleaved, so
  // the windows from each tile's first to its last write beat are merged before they are counted.
  function automatic real store_pixel_rate();
    longint unsigned first[$];
    longint unsigned last[$];
    longint unsigned covered_to = 0;
    store_window_cycles = 0;
    foreach (store_tile_first[key]) begin
      int position = 0;
      while (position < first.size() && first[position] < store_tile_first[key]) position++;
      first.insert(position, store_tile_first[key]);
      last.insert(position, store_tile_last[key]);
      store_window_cycles += store_tile_last[key] + 1 - store_tile_first[key];
    end
    store_busy_cycles = 0;
    foreach (first[i]) begin
      longint unsigned start = (first[i] > covered_to) ? first[i] : covered_to;
      if (last[i] + 1 > start) begin
        store_busy_cycles += last[i] + 1 - start;
        covered_to = last[i] + 1;
      end
    end
    if (store_busy_cycles == 0) return 0.0;
    return $itor(store_pixels_total) / $itor(store_busy_cycles);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      store_bursts[0].delete();
      store_bursts[1].delete();
    end else begin
      if (hold_until_quads != 0 && shader.quads_dispatched >= hold_until_quads) begin
        shader.hold = 0;
        hold_until_quads = 0;
      end

      // Write data follows the order of the write requests on each manager
      for (int m = 0; m < 2; m++) begin
        if (wvalid[m] && wready[m] && store_bursts[m].size() != 0) begin
          automatic store_burst_t burst = store_bursts[m][0];
          if (burst.key >= 0) begin
            if (!store_tile_first.exists(burst.key)) store_tile_first[burst.key] = cycle;
            store_tile_last[burst.key] = cycle;
            store_pixels_total += $countones(wstrb[m]) / burst.bytes_per_pixel;
          end
          if (wlast[m]) void'(store_bursts[m].pop_front());
        end
        if (awvalid[m] && awready[m]) begin
          automatic store_burst_t burst;
          automatic int unsigned bytes_per_pixel;
          burst.key = store_tile_key(awaddr[m], awid[m], bytes_per_pixel);
          burst.bytes_per_pixel = bytes_per_pixel;
          store_bursts[m].push_back(burst);
        end
      end
    end
  end

  // Mode tests: a pass with new modes starts while the previous one has quads in flight
  function automatic int unsigned copy_in_flight(int unsigned copy);
    int unsigned count = 0;
    for (int lane = 0; lane < LANES; lane++)
    foreach (shader.flight[lane][tag]) if (shader.flight[lane][tag].planes.copy == copy) count++;
    return count;
  endfunction

  task automatic test_pass_change();
    pass_config_t  passes[2];
    state_config_t states[2][STATES];
    stream_beat_t  beats[2][$];
    logic [31:0]   data;
    int unsigned   done_before;
    int unsigned   old_copy = 0;
    int unsigned   overlap = 0;
    bit            new_seen;
    bit            first_done;

    // Let only PASS_DONE and the errors raise the interrupt, which marks the first pass complete
    setup_ring();
    register_write(REG_IRQ_ENABLE, 32'h1 | IRQ_ERRORS);
    shader.latency_min = 200;
    shader.latency_max = 256;
    for (int round = 0; round < 3; round++) begin
      // A 4x pass of interval 2 (RGBA8) or 4 (RGBA16F), then a 1x RGBA8 pass of interval 1. A
      // first pass of one tile leaves the other bank free for the second pass. It gets enough
      // triangles to keep rendering while the second pass is binned and its lists are read,
      // which takes several memory round trips.
      for (int p = 0; p < 2; p++) begin
        bit wide = (p == 0);
        bit one_tile = wide && round != 1;
        passes[p] = pass_builder::make_pass(one_tile ? 16 : 128, one_tile ? 16 : 96, 0, 1,
                                            32'h0000_0200 + 2 * round + p);
        passes[p].samples = wide ? 2 : 0;
        mode_builder::set_target(random, passes[p], 0, (wide && round == 2) ? 2 : 0);
        passes[p].pool_base += addr_t'(p * POOL_BYTES);
        passes[p].header_base += addr_t'(p) << 24;
        passes[p].scratch_base += addr_t'(p) << 26;
        passes[p].depth_base += addr_t'(p) << 24;
        passes[p].target_base[0] += addr_t'(p) * TARGET_STRIDE * MAX_TARGETS;
        passes[p].state_base += addr_t'(p) << 12;
        mode_builder::finish_layout(passes[p]);
        mode_builder::random_states(random, passes[p], states[p], 4);
        // Pass every quad of round 2's first pass through the early test, because with random
        // depth and stencil states that pass rejected nearly all of its quads and was complete
        // before the second pass was submitted
        if (round == 2 && p == 0) begin
          for (int s = 0; s < 4; s++) begin
            states[p][s].depth_func = FUNC_ALWAYS;
            states[p][s].stencil_enable = 1'b0;
          end
        end
        passes[p].state_count = 4;
        beats[p].delete();
        scene_builder::random_scene(random, one_tile ? 400 : (wide ? 200 : 120), passes[p].width,
                                    passes[p].height, 16, 800, 4, beats[p]);
      end
      register_read(REG_PASS_DONE_COUNT, data);
      done_before = data;
      register_write(REG_IRQ_STATUS, 32'h7f);
      change_figures_clear();

      // Submit each pass and stream it
      for (int p = 0; p < 2; p++) begin
        int lasts = last_beats_accepted + 1;
        longint unsigned submitted = watchdog.cycle;
        current_pass = passes[p];
        if (pass_builder::load(passes[p], states[p], ring_tail, random) != 0)
          fail("pass_change", "the model refused a descriptor");
        if (p == 0) begin
          shader.set_modes(0, passes[0], states[0]);
          shader.set_modes(1, passes[0], states[0]);
        end else begin
          shader.set_modes(1 - old_copy, passes[1], states[1]);
        end
        pass_builder::describe(passes[p]);
        ring_tail = (ring_tail + 1) % RING_ENTRIES;
        register_write(REG_RING_TAIL, ring_tail);
        foreach (beats[p][i]) vertex.push(beats[p][i]);
        while (last_beats_accepted < lasts) @(posedge clk);
        void'(bkn_dpi_finish_pass());
        note("pass_change", $sformatf("round %0d: pass %0d's %0d beats accepted %0d cycles after its ring tail write",
             round, p, beats[p].size(), watchdog.cycle - submitted));

        // Learn the copy of the first pass from its quads in flight
        if (p == 0) begin
          repeat (20000) begin
            if (shader.in_flight() >= 8) break;
            @(posedge clk);
          end
          for (int lane = 0; lane < LANES; lane++)
          foreach (shader.flight[lane][tag]) old_copy = shader.flight[lane][tag].planes.copy;
          note("pass_change", $sformatf(
               "first pass renders in copy %0d, %0d quads in flight", old_copy, shader.in_flight()));
          if (old_copy != 0)
            fail("pass_change", $sformatf(
                 "a pass started with no other pass in flight carries copy %0d", old_copy));
        end
      end

      // The first quad of the second pass must find quads of the first still in flight
      new_seen = 0;
      repeat (200000) begin
        if (new_seen) break;
        @(posedge clk);
        for (int lane = 0; lane < LANES; lane++) begin
          if (!new_seen && quad_valid[lane] && quad_ready[lane] &&
              shader.planes[quad[lane].prim_slot].copy == 1 - old_copy) begin
            new_seen = 1;
            overlap  = copy_in_flight(old_copy);
            first_done = irq;
          end
        end
      end
      if (!new_seen) fail("pass_change", "no quad of the second pass named the other copy");
      note("pass_change", $sformatf(
           "round %0d: %0d quads of the first pass in flight at the second pass's first dispatch, first pass %0s",
           round,
           overlap,
           first_done ? "complete" : "still storing"
           ));
      if (new_seen && first_done)
        fail("pass_change", "the second pass dispatched only after the first had completed");
      if (new_seen && overlap == 0)
        fail("pass_change",
             "case not reached: no quad of the first pass was in flight when the second dispatched");

      // Both passes complete, then both images
      do begin
        repeat (100) @(posedge clk);
        register_read(REG_PASS_DONE_COUNT, data);
      end while (data - done_before < 2);
      register_read(REG_IRQ_STATUS, data);
      if (data & IRQ_ERRORS) fail("pass_change", $sformatf("IRQ_STATUS 0x%02h", data));
      register_write(REG_IRQ_STATUS, data);
      register_read(REG_LAST_PASS_ID, data);
      if (data != passes[1].pass_id)
        fail("pass_change", $sformatf(
             "LAST_PASS_ID 0x%0h, expected 0x%0h", data, passes[1].pass_id));
      passes_done += 2;
      for (int p = 0; p < 2; p++) begin
        int unsigned copy = (p == 0) ? old_copy : 1 - old_copy;
        note("pass_change", $sformatf(
             "round %0d: pass %0d issued %0d quads from cycle %0d to %0d, %0d of them with credits, %0d beats parked",
             round, p, change_quads[copy], change_first[copy], change_last[copy],
             change_dependent[copy], change_parked[copy]));
      end
      for (int p = 0; p < 2; p++) void'(check_images(passes[p]));
    end
  endtask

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
      12'h0b4,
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

  // Reset the block, the memory and the shader array together in mid-traffic, check the first
  // cycle after it on every port, then run a clean pass that starts with the beat offered there
  task automatic reset_and_resume();
    stream_beat_t first_beat;
    logic [31:0] data;
    bit error;

    model_enabled = 0;
    model_next_pass.delete();
    group_active = 0;
    gen_memory[0].memory.injections.delete();
    gen_memory[1].memory.injections.delete();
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
    stream_rule_arm();
    rst_n <= 1'b1;
    apb.read(REG_ID, data, error);
    if (error || data != BKN_ID_VALUE) fail("reset", "ID read right after reset");
    if (vertex.pending.size() == 0 || vertex.pending[0] != first_beat)
      fail("reset", "stream beat taken right after reset, before a pass was posted");
    register_read(REG_PASS_DONE_COUNT, data);
    if (data != 0) fail("reset", "PASS_DONE_COUNT not reset");

    // The beat offered after reset is the first of the next pass, which must complete normally
    model_enabled = 1;
    setup_ring();
    execute_plan();
    stream_rule_report("pass after the reset");
    stream_reset_report("pass after the reset");
    stream_rule_disarm();
  endtask

  task automatic test_reset_traffic();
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

      reset_and_resume();
      vertex.gap_percent = 20;
      round++;
    end
    if (reset_check.first_cycles_checked < 2 || reset_check.reset_cycles_checked < 8)
      fail("reset", "reset checks did not run");
  endtask

  // Pool units that the unbroken pass needs at least, from the model's lists
  function automatic int unsigned pool_units_needed(pass_config_t pass);
    bit records[int unsigned];
    int unsigned chunks = 0;
    for (int y = 0; y < tiles_y_of(pass); y++) begin
      for (int x = 0; x < tiles_x_of(pass); x++) begin
        int count = bkn_dpi_tile_count(x, y);
        chunks += (count + ENTRIES_PER_CHUNK - 1) / ENTRIES_PER_CHUNK;
        for (int i = 0; i < count; i++) records[bkn_dpi_tile_prim(x, y, i)] = 1;
      end
    end
    for (int domain = 0; domain < bkn_dpi_domains(); domain++) begin
      int count = bkn_dpi_large_count(domain);
      chunks += (count + ENTRIES_PER_CHUNK - 1) / ENTRIES_PER_CHUNK;
      for (int i = 0; i < count; i++) records[bkn_dpi_large_prim(domain, i)] = 1;
    end
    return (chunks + 3) / 4 + (records.size() + RECORDS_PER_BLOCK - 1) / RECORDS_PER_BLOCK;
  endfunction

  // Incremental render: each step must end at least as many segments as its pool forces
  // Count segment ends that fall inside a triangle's hits, seen at the list writer
  int unsigned split_segments = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_list_writer.segment_end
        && (!dut.u_list_writer.head.first || dut.u_list_writer.s0_part_r))
      split_segments++;
  end

  task automatic test_incremental(string name);
    int unsigned step = 0;
    int unsigned split_total = 0;
    logic [31:0] segments_before;
    logic [31:0] segments_after;
    int unsigned last_step = '1;
    // Run a range of steps, so that the long steps run as tests of their own
    void'($value$plusargs("first_step=%d", step));
    void'($value$plusargs("last_step=%d", last_step));
    setup_ring();
    while (step <= last_step && prepare(
        name, step
    )) begin
      int unsigned units;
      int unsigned least;
      register_read(REG_SEGMENT_COUNT, segments_before);
      segment_interrupts = 0;
      split_segments = 0;
      execute_plan();
      register_read(REG_SEGMENT_COUNT, segments_after);
      split_total += split_segments;
      units = pool_units_needed(plan_pass);
      least = (units + plan_pass.pool_bytes / 512 - 1) / (plan_pass.pool_bytes / 512) - 1;
      note("incremental", $sformatf(
           "step %0d: %0d segments ended (SEGMENT_COUNT), %0d SEGMENT_DONE interrupts, at least %0d needed for %0d pool units against %0d",
           step, segments_after - segments_before, segment_interrupts, least, units, plan_pass.pool_bytes / 512));
      note("incremental", $sformatf("step %0d: %0d segments ended inside a triangle's hits", step,
           split_segments));
      if (least == 0) fail("incremental", "the scene fits the pool, so it forces no segment");
      if (segments_after - segments_before < least)
        fail("incremental", $sformatf("SEGMENT_COUNT rose by %0d, at least %0d expected",
             segments_after - segments_before, least));
      if (segment_interrupts == 0) fail("incremental", "no SEGMENT_DONE interrupt");
      step++;
    end
    if (name == "incremental_split" && split_total == 0)
      fail("incremental", "no segment ended inside a triangle's hits");
  endtask

  // Move pass k of a group to regions of its own and mark its primitive IDs with k
  function automatic void group_place(int unsigned index);
    pass_config_t pass = group_pass[index];
    addr_t offset = addr_t'(index) * 40'h0100_0000;
    pass.state_base = STATE_BASE + addr_t'(index * 32'h1000);
    pass.pool_base = POOL_BASE + offset;
    pass.header_base = HEADER_BASE + offset;
    pass.scratch_base = SCRATCH_BASE + offset;
    pass.depth_base = DEPTH_BASE + offset;
    for (int t = 0; t < MAX_TARGETS; t++)
    pass.target_base[t] = TARGET_BASE + TARGET_STRIDE * t + addr_t'(index) * 40'h0400_0000;
    pass.pass_id = 32'h0000_0200 + passes_done + index;
    pass.header_bytes = header_area_bytes(pass);
    pass.scratch_bytes = scratch_area_bytes(pass);
    group_pass[index] = pass;
    foreach (group_beats[index][i])
    if (!group_beats[index][i].tuser[39]) group_beats[index][i].tuser[27:24] = 4'(index);
  endfunction

  // A pass of a group with a depth test and a random scene
  function automatic void group_member(int unsigned index, int unsigned width, int unsigned height,
                                       int unsigned tile_size, int unsigned depth_format,
                                       int unsigned triangles);
    stream_beat_t frame[$];
    group_pass[index] = pass_builder::make_pass(width, height, tile_size, depth_format, 0);
    foreach (group_states[index][s]) group_states[index][s] = default_state();
    group_states[index][0].depth_enable = 1;
    group_states[index][0].depth_func = 1;
    group_states[index][0].depth_write = 1;
    group_beats[index].delete();
    random_scene(random, triangles, width, height, 16, 1000, 1, frame);
    group_beats[index] = frame;
  endfunction

  // Switch a pass of a group to strip binning and regroup its beats by strip
  function automatic void group_strips(int unsigned index, int unsigned rows);
    stream_beat_t frame[$] = group_beats[index];
    pass_config_t pass = group_pass[index];
    pass.strip_mode = 1;
    pass.strip_rows = rows;
    group_pass[index] = pass;
    group_beats[index].delete();
    strip_scene(frame, rows * tile_height_of(pass), (tiles_y_of(pass) + rows - 1) / rows, 64'h0,
                group_beats[index]);
  endfunction

  // A pass of a group with the clear value as occluder and flat triangles behind it, and the
  // blocks that the specification makes hierarchical Z reject
  int unsigned group_rejects[GROUP_PASSES];

  function automatic void group_hiz_member(int unsigned index, int unsigned tile_size,
                                           int unsigned depth_format, int unsigned samples,
                                           bit far, bit hiz_off);
    plan_defaults(64, 64, tile_size, depth_format);
    plan_pass.samples = samples;
    mode_builder::finish_layout(plan_pass);
    plan_pass.hiz_off = hiz_off;
    plan_pass.depth_clear = far ? SPEC_FAR : SPEC_CLEAR_NEAR;
    spec_predicted_blocks = 0;
    spec_touched_blocks = 0;
    spec_hiz_states(far);
    spec_flat_triangles(120, far, 1);
    spec_flat_triangles(24, far, 0);
    plan_beats[$].tlast = 1;
    group_pass[index] = plan_pass;
    group_states[index] = plan_states;
    group_beats[index] = plan_beats;
    group_rejects[index] = hiz_off ? 0 : spec_predicted_blocks;
  endfunction

  // First dispatch and last store burst of each pass of a group, to show that a pass renders
  // while the one before it stores
  longint unsigned group_first_dispatch[GROUP_PASSES];
  longint unsigned group_last_store[GROUP_PASSES];

  always @(posedge clk) begin
    if (rst_n && group_active) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (quad_valid[lane] && quad_ready[lane]) begin
          // Declare the index automatic, because an initializer of a static variable in an always
          // block runs only once
          automatic int unsigned index = shader.planes[quad[lane].prim_slot].prim_id[27:24];
          if (index < group_size && group_first_dispatch[index] == 0)
            group_first_dispatch[index] = cycle;
        end
      end
      for (int m = 0; m < 2; m++) begin
        if (awvalid[m] && awready[m] && awid[m] == AXI_ID_STORE) begin
          for (int k = 0; k < int'(group_size); k++) begin
            if ((awaddr[m] >= group_pass[k].target_base[0] &&
                 awaddr[m] < group_pass[k].target_base[0] + 40'h0010_0000) ||
                (awaddr[m] >= group_pass[k].depth_base &&
                 awaddr[m] < group_pass[k].depth_base + 40'h0010_0000))
              group_last_store[k] = cycle;
          end
        end
      end
    end
  end

  // Passes of each round of a group test; returns 0 when there are no more rounds
  function automatic bit group_prepare(string name, int unsigned round);
    case (name)
      "pass_modes": begin
        if (round > 1) return 0;
        if (round == 0) begin
          // 1x D24S8 raster frame, 2x two UNORM targets D32F Morton strip, 4x no depth strip order
          group_size = 3;
          group_member(0, 192, 128, 0, 1, 400);
          group_member(1, 192, 128, 2, 2, 300);
          group_pass[1].samples = 1;
          group_pass[1].targets = 2;
          group_pass[1].target_format[1] = 1;
          group_pass[1].tile_order = 2;
          group_strips(1, 2);
          group_member(2, 160, 96, 1, 0, 300);
          group_pass[2].samples = 2;
          group_pass[2].tile_order = 1;
          group_pass[2].strip_rows = 2;
        end else begin
          // 4x RGBA16F D24S8 Morton strip binning, then 1x four targets of every format with D32F
          group_size = 2;
          group_member(0, 128, 96, 0, 1, 300);
          group_pass[0].samples = 2;
          group_pass[0].tile_order = 2;
          group_pass[0].target_format[0] = 2;
          group_pass[0].target_pitch[0] = 128 * 8;
          group_strips(0, 1);
          group_member(1, 128, 96, 1, 2, 300);
          group_pass[1].targets = 4;
          for (int t = 0; t < 4; t++) group_pass[1].target_format[t] = t;
          group_pass[1].target_pitch[2] = 128 * 8;
        end
      end
      "hiz_pass_change": begin
        // Two passes back to back with new tile size, sample count and depth format, the second
        // rendering while the first stores: hierarchical Z on in both, then off in the second,
        // then off in the first
        if (round > 2) return 0;
        group_size = 2;
        group_hiz_member(0, 1, 2, 2, 1, round == 2);
        group_hiz_member(1, 0, 1, 0, 0, round == 1);
        shader.latency_min = 64;
        shader.latency_max = 256;
      end
      "pass_overlap": begin
        if (round > 0) return 0;
        // Pass 1 clears the last four tiles of pass 0's target and draws nothing
        group_size = 2;
        group_member(0, 128, 128, 0, 1, 300);
        for (int i = 0; i < 60; i++) begin
          triangle_t triangle = scene_builder::random_triangle(random, 16, 16, 16, 200, 0, 1);
          for (int v = 0; v < 3; v++) begin
            triangle.x[v] += 112 * PIXEL;
            triangle.y[v] += 112 * PIXEL;
          end
          triangle.prim_id = group_beats[0].size();
          group_beats[0][$].tlast = 0;
          group_beats[0].push_back(triangle_beat(triangle, 0, 1));
        end
        group_pass[1] = pass_builder::make_pass(64, 16, 0, 0, 0);
        foreach (group_states[1][s]) group_states[1][s] = default_state();
        group_beats[1].delete();
        group_beats[1].push_back(marker_beat(0, 1));
        shader.latency_min = 200;
        shader.latency_max = 256;
      end
      default: begin
        fail("test", {"unknown group test ", name});
        return 0;
      end
    endcase
    for (int k = 0; k < group_size; k++) begin
      group_pass[k].color_discard = '0;
      group_place(k);
    end
    if (name == "pass_overlap") begin
      group_pass[1].target_base[0] = group_pass[0].target_base[0] + addr_t'(112 * 512 + 64 * 4);
      group_pass[1].target_pitch[0] = 512;
      group_pass[1].target_clear[0] = 64'h0000_0000_ff00_ff00;
    end
    return 1;
  endfunction

  // Submit every pass of the group at once; the model opens each at the TLAST before it
  task automatic submit_group();
    current_pass = group_pass[0];
    for (int k = 0; k < group_size; k++) begin
      pass_builder::load_memory(group_pass[k], group_states[k], (ring_tail + k) % RING_ENTRIES,
                                random);
      pass_builder::describe(group_pass[k]);
      if (k > 0) model_next_pass.push_back(longint'(RING_BASE + addr_t'(256 * ((ring_tail + k) % RING_ENTRIES))));
    end
    if (bkn_dpi_begin_pass(longint'(RING_BASE + addr_t'(256 * ring_tail))) != 0)
      fail("test", "the model refused the first descriptor of the group");
    foreach (group_copy_pass[c]) group_copy_pass[c] = -1;
    group_active = 1;
    ring_tail = (ring_tail + group_size) % RING_ENTRIES;
    register_write(REG_RING_TAIL, ring_tail);
    for (int k = 0; k < group_size; k++) foreach (group_beats[k][i]) vertex.push(group_beats[k][i]);
  endtask

  // Wait for every pass of the group, then check every image
  task automatic finish_group(int unsigned lasts, logic [31:0] done_before, bit ordered);
    logic [31:0] data;
    logic [31:0] status;
    while (last_beats_accepted < lasts) @(posedge clk);
    void'(bkn_dpi_finish_pass());
    forever begin
      register_read(REG_PASS_DONE_COUNT, data);
      if (data - done_before >= group_size) break;
      if (irq) begin
        register_read(REG_IRQ_STATUS, status);
        if (status & IRQ_ERRORS) begin
          fail("test", $sformatf("IRQ_STATUS 0x%02h", status));
          break;
        end
        register_write(REG_IRQ_STATUS, status);
      end
      repeat (20) @(posedge clk);
    end
    register_read(REG_IRQ_STATUS, status);
    register_write(REG_IRQ_STATUS, status);
    // Passes on separate buffers may complete in either order
    register_read(REG_LAST_PASS_ID, data);
    if (data != group_pass[group_size-1].pass_id &&
        (ordered || data < group_pass[0].pass_id || data > group_pass[group_size-1].pass_id))
      fail("test", $sformatf("LAST_PASS_ID 0x%0h, expected 0x%0h", data,
           group_pass[group_size-1].pass_id));
    group_active = 0;
    passes_done += group_size;
    for (int k = 0; k < group_size; k++) begin
      note("test", $sformatf("pass 0x%0h image", group_pass[k].pass_id));
      void'(check_images(group_pass[k]));
    end
  endtask

  task automatic test_pass_group(string name);
    int unsigned round = 0;
    setup_ring();
    while (group_prepare(
        name, round
    )) begin
      int unsigned lasts = last_beats_accepted + group_size;
      logic [31:0] done_before;
      register_read(REG_PASS_DONE_COUNT, done_before);
      note(name, $sformatf("round %0d: %0d passes back to back", round, group_size));
      submit_group();
      finish_group(lasts, done_before, name == "pass_overlap");
      round++;
    end
  endtask

  // Passes with new modes back to back, hierarchical Z on or off in each: every image from the
  // model, and PERF_HIZ_REJECTS rising by the blocks that the specification makes certain
  task automatic test_hiz_pass_change();
    int unsigned round = 0;
    logic [11:0] address = SPEC_PERF_BASE + 12'(4 * PERF_HIZ_REJECTS);
    setup_ring();
    while (group_prepare(
        "hiz_pass_change", round
    )) begin
      int unsigned lasts = last_beats_accepted + group_size;
      int unsigned expected = 0;
      logic [31:0] done_before;
      logic [31:0] earlier;
      logic [31:0] later;
      register_read(REG_PASS_DONE_COUNT, done_before);
      register_read(address, earlier);
      for (int k = 0; k < int'(group_size); k++) begin
        group_first_dispatch[k] = 0;
        group_last_store[k] = 0;
        expected += group_rejects[k];
      end
      note("hiz", $sformatf(
           "round %0d: 4x D32F_S8X24 32x16 (hierarchical Z %0s), then 1x D24S8 16x16 (hierarchical Z %0s)",
           round, group_pass[0].hiz_off ? "off" : "on", group_pass[1].hiz_off ? "off" : "on"));
      submit_group();
      finish_group(lasts, done_before, 0);
      register_read(address, later);
      note("hiz", $sformatf(
           "round %0d: second pass's first dispatch at cycle %0d, first pass's last store burst at cycle %0d; PERF_HIZ_REJECTS rose by %0d, expected %0d (%0d and %0d)",
           round, group_first_dispatch[1], group_last_store[0], later - earlier, expected,
           group_rejects[0], group_rejects[1]));
      if (group_first_dispatch[1] == 0 || group_first_dispatch[1] >= group_last_store[0])
        fail("hiz", "case not reached: the second pass did not dispatch while the first stored");
      if (later - earlier != expected)
        fail("hiz", $sformatf("round %0d: %0d blocks rejected, expected %0d", round,
             later - earlier, expected));
      round++;
    end
  endtask

  // Abort rounds: CTRL.ABORT in each phase and with two passes, then each error response
  typedef struct packed {
    logic       manager;
    logic       is_write;
    axi_id_t    id;
    logic [1:0] resp;
    logic [2:0] stream;
  } error_case_t;

  localparam error_case_t ERROR_CASES[5] = '{
      '{1'b0, 1'b1, AXI_ID_BIN, AXI_RESP_SLVERR, 3'd3},
      '{1'b1, 1'b0, AXI_ID_LIST, AXI_RESP_DECERR, 3'd1},
      '{1'b0, 1'b1, AXI_ID_STORE, AXI_RESP_SLVERR, 3'd4},
      '{1'b1, 1'b0, AXI_ID_LOAD, AXI_RESP_DECERR, 3'd2},
      '{1'b1, 1'b1, AXI_ID_FLUSH, AXI_RESP_DECERR, 3'd5}
  };
  localparam int unsigned ABORT_ROUNDS = 4 + 5 + 1;

  // No transaction and no quad may be outstanding at ABORT_DONE
  function automatic void abort_quiet_check(string what);
    if (gen_memory[0].memory.writes_outstanding + gen_memory[1].memory.writes_outstanding +
        gen_memory[0].memory.reads_outstanding + gen_memory[1].memory.reads_outstanding != 0)
      fail("abort", $sformatf("%s: transactions outstanding at ABORT_DONE", what));
    if (shader.in_flight() != 0)
      fail("abort", $sformatf("%s: %0d quads in the shader array at ABORT_DONE", what,
           shader.in_flight()));
  endfunction

  // Return one beat on lane 0 with a tag that is not in flight, in an open clock of the frame
  task automatic inject_bad_return();
    shader.hold = 1;
    repeat (8) @(posedge clk);
    while (shader.frame_clock + 4 > RETURN_FRAME_CLOCKS - RETURN_RESERVED_CLOCKS) @(posedge clk);
    injected_return = '0;
    for (int tag = 255; tag >= 0; tag--) begin
      if (!shader.flight[0].exists(tag)) begin
        injected_return.tag = tag_t'(tag);
        break;
      end
    end
    injected_return.last = 1'b1;
    inject_return = 1'b1;
    @(posedge clk);
    inject_return = 1'b0;
    shader.hold = 0;
  endtask

  task automatic abort_round(int unsigned round);
    logic [31:0] data;
    logic [31:0] count_before;
    logic [31:0] status;
    int unsigned beats_before = beats_accepted;
    int unsigned quads_before = shader.quads_dispatched;
    int unsigned stores_first = write_bursts(AXI_ID_STORE, AXI_ID_STORE);
    longint unsigned abort_cycle;
    int unsigned late_stores = 0;
    logic [31:0] done_before;
    int unsigned lasts;
    int unsigned expected_count;
    logic [31:0] expected_info = 0;
    bit bus_error = (round >= 4 && round < 9);
    bit protocol = (round == 9);
    string what;
    int unsigned waited = 0;

    // Traffic
    group_size = (round == 3) ? 2 : 1;
    group_member(0, 128, 96, 0, 1, 400);
    group_pass[0].color_load = (round == 7) ? 4'h1 : 4'h0;
    if (round == 3) group_member(1, 128, 96, 1, 1, 300);
    for (int k = 0; k < group_size; k++) group_place(k);
    expected_count = group_size;
    case (round)
      0: what = "CTRL.ABORT in mid-binning";
      1: what = "CTRL.ABORT in mid-render";
      2: what = "CTRL.ABORT in mid-store";
      3: what = "CTRL.ABORT with one pass rendering and the next binning";
      9: what = "a return beat whose tag is not in flight";
      default: begin
        error_case_t error = ERROR_CASES[round-4];
        what = $sformatf("%s on stream ID %0d of m%0d",
                         (error.resp == AXI_RESP_SLVERR) ? "SLVERR" : "DECERR", error.id,
                         error.manager);
        if (error.manager) gen_memory[1].memory.inject(error.is_write, error.id, error.resp, 1);
        else gen_memory[0].memory.inject(error.is_write, error.id, error.resp, 1);
        expected_info = {1'b1, 13'b0, error.resp, 7'b0, error.manager, 5'b0, error.stream};
      end
    endcase
    note("abort", $sformatf("round %0d: %s", round, what));
    store_aw_cycles.delete();
    register_read(REG_ABORT_COUNT, count_before);
    register_read(REG_PASS_DONE_COUNT, done_before);
    lasts = last_beats_accepted + group_size;
    do register_read(REG_RING_HEAD, data); while (data != ring_tail);
    submit_group();

    // Trigger
    forever begin
      @(posedge clk);
      waited++;
      if (bus_error && ((bvalid[0] && bresp[0] != AXI_RESP_OKAY) ||
                        (bvalid[1] && bresp[1] != AXI_RESP_OKAY) ||
                        (rvalid[0] && rresp[0] != AXI_RESP_OKAY) ||
                        (rvalid[1] && rresp[1] != AXI_RESP_OKAY)))
        break;
      if (round == 0 && beats_accepted - beats_before >= 150) break;
      if (round == 1 && shader.quads_dispatched - quads_before >= 150) break;
      if (round == 2 && write_bursts(AXI_ID_STORE, AXI_ID_STORE) != stores_first) break;
      if (round == 3 && beats_accepted - beats_before >= group_beats[0].size() + 60) break;
      if (round == 9 && shader.quads_dispatched - quads_before >= 100) break;
      if (irq || waited > 400_000) break;
    end
    if (irq) fail("abort", $sformatf("%s: interrupt before the abort started", what));
    abort_cycle = cycle;
    if (protocol) begin
      inject_bad_return();
      abort_cycle = cycle;
    end else if (!bus_error) begin
      register_write(REG_CTRL, 32'h3);
      abort_cycle = cycle;
    end
    note("abort", $sformatf("abort after %0d beats, %0d quads and %0d store bursts of the round",
         beats_accepted - beats_before, shader.quads_dispatched - quads_before,
         write_bursts(AXI_ID_STORE, AXI_ID_STORE) - stores_first));

    // ABORT_DONE, with every transaction and every quad back; BUS_ERROR may come first
    waited = 0;
    status = 0;
    while (!status[IRQ_ABORT_DONE_BIT] && !status[IRQ_PASS_DONE_BIT] && waited < 200_000) begin
      @(posedge clk);
      waited++;
      if (irq) register_read(REG_IRQ_STATUS, status);
    end
    if (!status[IRQ_ABORT_DONE_BIT])
      fail("abort", $sformatf("%s: IRQ_STATUS 0x%02h without ABORT_DONE after %0d cycles", what,
           status, waited));
    if (status[IRQ_PASS_DONE_BIT]) fail("abort", $sformatf("%s: PASS_DONE of a cancelled pass", what));
    if (status[IRQ_BUS_ERROR_BIT] != bus_error)
      fail("abort", $sformatf("%s: BUS_ERROR %0d", what, status[IRQ_BUS_ERROR_BIT]));
    if (status[IRQ_DESC_ERROR_BIT] || status[IRQ_PROTOCOL_ERROR_BIT] != protocol)
      fail("abort", $sformatf("%s: IRQ_STATUS 0x%02h", what, status));
    abort_quiet_check(what);
    foreach (store_aw_cycles[i]) if (store_aw_cycles[i] > abort_cycle + 8) late_stores++;
    if (late_stores != 0)
      fail("abort", $sformatf("%s: %0d tile store bursts presented more than 8 clocks after the abort",
           what, late_stores));

    // Registers
    register_read(REG_ABORT_COUNT, data);
    if (data - count_before != expected_count)
      fail("abort", $sformatf("%s: ABORT_COUNT rose by %0d, expected %0d", what,
           data - count_before, expected_count));
    register_read(REG_ERROR_INFO, data);
    if (data != expected_info) begin
      fail("abort", $sformatf("%s: ERROR_INFO 0x%08h, expected 0x%08h", what, data,
           expected_info));
    end
    register_write(REG_IRQ_STATUS, status);
    register_read(REG_ERROR_INFO, data);
    if (data != 0) fail("abort", $sformatf("%s: ERROR_INFO 0x%08h after BUS_ERROR cleared", what, data));

    // Stream dropped up to the TLAST of the newest pass
    waited = 0;
    while (last_beats_accepted < lasts && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    if (last_beats_accepted < lasts)
      fail("abort", $sformatf("%s: stream not dropped up to TLAST", what));
    register_read(REG_STATUS, data);
    if (data[4:0] != 0) fail("abort", $sformatf("%s: STATUS 0x%02h after the abort", what, data));

    // A pass that was not cancelled must finish before the next round uses the shader modes
    if (!status[IRQ_ABORT_DONE_BIT]) begin
      waited = 0;
      do begin
        repeat (100) @(posedge clk);
        waited += 100;
        register_read(REG_PASS_DONE_COUNT, data);
      end while (data - done_before < group_size && waited < 400_000);
      register_read(REG_IRQ_STATUS, status);
      register_write(REG_IRQ_STATUS, status);
    end

    // The model drops its passes; the next pass loads fresh buffers
    void'(bkn_dpi_finish_pass());
    model_next_pass.delete();
    group_active = 0;
    gen_memory[0].memory.injections.delete();
    gen_memory[1].memory.injections.delete();
    passes_done += group_size;

    // The following pass is checked in full
    note("abort", "following pass");
    plan_defaults(64, 64, 0, 1);
    plan_states[0].depth_enable = 1;
    plan_states[0].depth_func = 1;
    plan_states[0].depth_write = 1;
    random_scene(random, 100, 64, 64, 16, 400, 1, plan_beats);
    execute_plan();
  endtask

  task automatic test_abort();
    setup_ring();
    for (int round = 0; round < ABORT_ROUNDS; round++) abort_round(round);
  endtask

  // Reset in mid-traffic in strip binning, in an incremental render, during an abort and
  // with two passes in flight
  task automatic test_reset_modes();
    for (int round = 0; round < 4; round++) begin
      int unsigned beats_before = beats_accepted;
      setup_ring();
      case (round)
        0: begin
          note("reset", "reset in strip binning");
          group_size = 1;
          group_member(0, 192, 128, 0, 1, 600);
          group_strips(0, 2);
        end
        1: begin
          note("reset", "reset in an incremental render");
          group_size = 1;
          group_member(0, 256, 192, 0, 1, 120);
          group_pass[0].pool_bytes = 8192;
        end
        2: begin
          note("reset", "reset during an abort");
          group_size = 1;
          group_member(0, 256, 192, 0, 1, 800);
        end
        default: begin
          note("reset", "reset with two passes in flight");
          group_size = 2;
          group_member(0, 192, 128, 0, 1, 400);
          group_member(1, 192, 128, 2, 2, 300);
          group_pass[1].samples = 1;
        end
      endcase
      for (int k = 0; k < group_size; k++) group_place(k);
      submit_group();

      // A stalled stream (a hung incremental render) must not keep the reset from coming
      for (int wait_cycles = 0; wait_cycles < 5000 && beats_accepted - beats_before < 60;
           wait_cycles++)
      @(posedge clk);
      if (round == 2) begin
        register_write(REG_CTRL, 32'h3);
        repeat (3) @(posedge clk);
      end else begin
        repeat (round * 700 + 500) @(posedge clk);
      end
      note("reset", $sformatf("%0d beats taken, %0d quads dispatched, %0d writes in flight",
           beats_accepted - beats_before, shader.quads_dispatched, writes_in_flight.size()));
      reset_and_resume();
    end
    if (reset_check.first_cycles_checked < 4)
      fail("reset", "reset checks did not run");
  endtask

  `include "tb_top_perf.svh"
  `include "tb_top_layout.svh"
  `include "tb_top_strip.svh"
  `include "tb_top_strip_ahead.svh"
  `include "tb_top_pass.svh"
  `include "tb_top_strip_trace.svh"
  `include "tb_top_open.svh"
  `include "tb_top_slots.svh"
  `include "tb_top_closure.svh"
  `include "tb_top_checks.svh"
  `include "tb_top_strip_start.svh"
  `include "tb_top_reset.svh"

  initial begin
    int unsigned step = 0;
    random = new({seed_name(), "/test"});
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    note("test", $sformatf("test %s, seed %s", test_name, seed_name()));
    watchdog.max_cycles  = 3_000_000;
    watchdog.idle_cycles = 50_000;
    bkn_dpi_reset();
    memory_clear();

    // Hold the block's assertions off for the first edge of reset only, because no flop holds a
    // value before it. They come on at the falling edge after it, so that the first rising edge
    // is left out whatever the order of processes there. The power-up reset lasts
    // +power_up_edges rising edges.
    void'($value$plusargs("power_up_edges=%d", power_up_edges));
    if (power_up_edges == 0) power_up_edges = 1;
    $assertoff(0, dut);
    rst_n <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    $asserton(0, dut);
    repeat (power_up_edges - 1) @(posedge clk);
    rst_n <= 1'b1;

    if (test_name == "regs") begin
      test_regs();
    end else if (test_name == "reset_traffic") begin
      test_reset_traffic();
    end else if (test_name == "incremental" || test_name == "incremental_split") begin
      test_incremental(test_name);
    end else if (test_name == "pass_modes" || test_name == "pass_overlap") begin
      test_pass_group(test_name);
    end else if (test_name == "abort") begin
      test_abort();
    end else if (test_name == "reset_modes") begin
      test_reset_modes();
    end else if (test_name == "hiz_pass_change") begin
      test_hiz_pass_change();    end else if (test_name == "pass_change") begin
      test_pass_change();
    end else if (test_name == "failed_lanes") begin
      test_failed_lanes();
    end else if (test_name == "regs_counters") begin
      test_spec_regs();
    end else if (test_name == "hiz" || test_name == "incremental_hits" ||
                 test_name == "hiz_bounds" || test_name == "incremental_strip") begin
      test_spec_steps(test_name);
    end else if (test_name == "abort_bus") begin
      test_spec_abort();
    end else if (open_test(test_name)) begin
      open_steps(test_name);
    end else if (test_name == "open_abort") begin
      test_open_abort();
    end else if (test_name == "open_layout_change" || test_name == "open_load_wait") begin
      test_open_group(test_name);
    end else if (test_name == "reset_first_cycle") begin
      test_reset_first_cycle();
    end else if (scene_test(test_name)) begin
      scene_steps(test_name);
    end else if (strip_test(test_name)) begin
      strip_steps(test_name);
    end else if (strip_ahead_test(test_name)) begin
      strip_ahead_steps(test_name);
    end else if (slots_test(test_name)) begin
      slots_steps(test_name);
    end else if (test_name == "slots_pass_change") begin
      test_slots_pass_change();
    end else if (test_name == "slots_rate_2x") begin
      test_slots_rate();
    end else if (closure_test(test_name)) begin
      closure_steps(test_name);
    end else if (checks_test(test_name)) begin
      checks_steps(test_name);
    end else if (strip_start_test(test_name)) begin
      strip_start_steps(test_name);
    end else if (reset_test(test_name)) begin
      reset_steps(test_name);
    end else begin
      bit rendered = 1;
      int unsigned last_step = '1;
      void'($value$plusargs("first_step=%d", step));
      void'($value$plusargs("last_step=%d", last_step));
      setup_ring();
      while (step <= last_step && prepare(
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
        if (test_name.substr(0, 5) == "order_") begin
          logic [31:0] perf_before[SPEC_PERF_COUNTERS];
          logic [31:0] perf_after[SPEC_PERF_COUNTERS];
          for (int i = 0; i < SPEC_PERF_COUNTERS; i++) register_read(SPEC_PERF_BASE + 12'(4 * i), perf_before[i]);
          execute_plan();
          for (int i = 0; i < SPEC_PERF_COUNTERS; i++) register_read(SPEC_PERF_BASE + 12'(4 * i), perf_after[i]);
          foreach (perf_after[i]) order_perf_delta[i] = perf_after[i] - perf_before[i];
        end else begin
          execute_plan();
        end
        measure(test_name);
        order_expect_parked = -1;
        rendered = plan_done;
        step++;
      end
      if (step == 0) fail("test", "no step ran");
    end
    print_memory_figures();
    finish_test();
  end

endmodule
