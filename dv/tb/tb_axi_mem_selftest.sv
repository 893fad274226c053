// Memory model against the AXI driver

module tb_axi_mem_selftest;

  import bkn_pkg::*;
  import bkn_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // One driver and one memory model per manager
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

  for (genvar m = 0; m < 2; m++) begin : gen_manager
    bkn_tb_axi_driver #(
        .MANAGER(m)
    ) driver (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .o_awvalid(awvalid[m]),
        .i_awready(awready[m]),
        .o_awid(awid[m]),
        .o_awaddr(awaddr[m]),
        .o_awlen(awlen[m]),
        .o_awsize(awsize[m]),
        .o_awburst(awburst[m]),
        .o_awlock(awlock[m]),
        .o_awcache(awcache[m]),
        .o_awprot(awprot[m]),
        .o_awqos(awqos[m]),
        .o_wvalid(wvalid[m]),
        .i_wready(wready[m]),
        .o_wdata(wdata[m]),
        .o_wstrb(wstrb[m]),
        .o_wlast(wlast[m]),
        .i_bvalid(bvalid[m]),
        .o_bready(bready[m]),
        .i_bid(bid[m]),
        .i_bresp(bresp[m]),
        .o_arvalid(arvalid[m]),
        .i_arready(arready[m]),
        .o_arid(arid[m]),
        .o_araddr(araddr[m]),
        .o_arlen(arlen[m]),
        .o_arsize(arsize[m]),
        .o_arburst(arburst[m]),
        .o_arlock(arlock[m]),
        .o_arcache(arcache[m]),
        .o_arprot(arprot[m]),
        .o_arqos(arqos[m]),
        .i_rvalid(rvalid[m]),
        .o_rready(rready[m]),
        .i_rid(rid[m]),
        .i_rdata(rdata[m]),
        .i_rresp(rresp[m]),
        .i_rlast(rlast[m])
    );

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

  bkn_tb_watchdog watchdog (.i_clk(clk));

  localparam addr_t WINDOW_BASE = 40'h12_3400_0000;
  localparam int unsigned WINDOW_BYTES = 8192;
  localparam axi_id_t READ_IDS[3] = '{AXI_ID_CMD, AXI_ID_LIST, AXI_ID_LOAD};
  localparam axi_id_t WRITE_IDS[3] = '{AXI_ID_BIN, AXI_ID_FLUSH, AXI_ID_STORE};

  random_source random;

  // Independent copy of the window, and the expected data of each read by serial and manager
  logic [7:0] shadow[addr_t];
  logic [7:0] expected[longint unsigned][$];

  typedef struct {
    addr_t           low;
    addr_t           high;
    bit              is_write;
    longint unsigned serial;
    int unsigned     manager;
  } busy_t;
  busy_t busy[$];

  int unsigned reads_checked = 0;
  int unsigned writes_checked = 0;
  int unsigned short_latency = 0;

  function automatic logic [3:0] default_qos(axi_id_t id);
    case (id)
      AXI_ID_LIST: return QOS_LIST;
      AXI_ID_LOAD: return QOS_LOAD;
      AXI_ID_FLUSH: return QOS_FLUSH;
      AXI_ID_STORE: return QOS_STORE;
      default: return 4'd0;
    endcase
  endfunction

  function automatic longint unsigned issue_write(int unsigned manager, axi_id_t id, addr_t addr,
                                                  int unsigned len, axi_data_t data[AXI_MAX_BEATS],
                                                  axi_strb_t strobes[AXI_MAX_BEATS]);
    if (manager == 0)
      return gen_manager[0].driver.write(id, addr, len, data, strobes, default_qos(id));
    return gen_manager[1].driver.write(id, addr, len, data, strobes, default_qos(id));
  endfunction

  function automatic longint unsigned issue_read(int unsigned manager, axi_id_t id, addr_t addr,
                                                 int unsigned len);
    if (manager == 0) return gen_manager[0].driver.read(id, addr, len, default_qos(id));
    return gen_manager[1].driver.read(id, addr, len, default_qos(id));
  endfunction

  function automatic bit drivers_idle();
    return gen_manager[0].driver.idle() && gen_manager[1].driver.idle();
  endfunction

  function automatic bit conflicts(addr_t low, addr_t high, bit is_write);
    foreach (busy[i]) begin
      if (overlaps(low, high, busy[i].low, busy[i].high) && (is_write || busy[i].is_write))
        return 1;
    end
    return 0;
  endfunction

  task automatic collect();
    for (int m = 0; m < 2; m++) begin
      while (1) begin
        axi_completion_t done;
        int unsigned latency_min;
        if (m == 0) begin
          if (gen_manager[0].driver.completions.size() == 0) break;
          done = gen_manager[0].driver.completions.pop_front();
          latency_min = gen_manager[0].memory.latency_min;
        end else begin
          if (gen_manager[1].driver.completions.size() == 0) break;
          done = gen_manager[1].driver.completions.pop_front();
          latency_min = gen_manager[1].memory.latency_min;
        end
        if (done.resp != AXI_RESP_OKAY)
          fail("selftest", $sformatf("response %0d without an injected error", done.resp));
        if (done.done_cycle - done.issue_cycle < latency_min) short_latency++;
        if (done.request.is_write) begin
          writes_checked++;
        end else begin
          for (int beat = 0; beat <= done.request.len; beat++) begin
            for (int b = 0; b < 32; b++) begin
              logic [7:0] want = expected[2*done.request.serial+m][32*beat+b];
              if (done.data[beat][8*b+:8] !== want) begin
                fail("selftest", $sformatf(
                     "read 0x%010h byte %0d: 0x%02h, expected 0x%02h",
                     done.request.addr,
                     32 * beat + b,
                     done.data[beat][8*b+:8],
                     want
                     ));
                break;
              end
            end
          end
          expected.delete(2 * done.request.serial + m);
          reads_checked++;
        end
        foreach (busy[i]) begin
          if (busy[i].serial == done.request.serial && busy[i].manager == m) begin
            busy.delete(i);
            break;
          end
        end
      end
    end
  endtask

  task automatic random_traffic(int unsigned count);
    for (int i = 0; i < count; i++) begin
      bit is_write = random.chance(50);
      int unsigned first_line = random.range(0, WINDOW_BYTES / 32 - 1);
      int unsigned len = random.range(0, 7 - first_line % 8);
      addr_t addr = WINDOW_BASE + addr_t'(32 * first_line);
      addr_t high = addr + addr_t'(32 * (len + 1) - 1);
      int unsigned manager = addr[8];
      axi_id_t id = is_write ? WRITE_IDS[random.range(0, 2)] : READ_IDS[random.range(0, 2)];
      busy_t entry;
      while (conflicts(
          addr, high, is_write
      )) begin
        @(posedge clk);
        collect();
      end
      if (is_write) begin
        axi_data_t data[AXI_MAX_BEATS];
        axi_strb_t strobes[AXI_MAX_BEATS];
        for (int beat = 0; beat <= len; beat++) begin
          for (int word = 0; word < 8; word++) data[beat][32*word+:32] = random.next();
          strobes[beat] = random.chance(70) ? '1 : {random.next(), random.next()} >> 32;
          for (int b = 0; b < 32; b++) begin
            if (strobes[beat][b]) shadow[addr+addr_t'(32*beat+b)] = data[beat][8*b+:8];
          end
        end
        entry.serial = issue_write(manager, id, addr, len, data, strobes);
      end else begin
        entry.serial = issue_read(manager, id, addr, len);
        for (int b = 0; b < 32 * (len + 1); b++) begin
          expected[2*entry.serial+manager].push_back(shadow[addr+addr_t'(b)]);
        end
      end
      entry.low = addr;
      entry.high = high;
      entry.is_write = is_write;
      entry.manager = manager;
      busy.push_back(entry);
      if (random.chance(30)) begin
        @(posedge clk);
        collect();
      end
    end
    while (!drivers_idle()) begin
      @(posedge clk);
      collect();
    end
    @(posedge clk);
    collect();
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Issue one bad request and expect the subordinate to flag it
  task automatic provoke(string what, int unsigned manager, axi_request_t request,
                         int unsigned count);
    int unsigned violations_before = gen_manager[0].memory.violations + gen_manager[1].memory.violations;
    int unsigned violations_after;
    gen_manager[0].memory.expect_violations = 1;
    gen_manager[1].memory.expect_violations = 1;
    for (int i = 0; i < count; i++) begin
      if (manager == 0) void'(gen_manager[0].driver.raw(request));
      else void'(gen_manager[1].driver.raw(request));
      request.addr += 40'h200;
    end
    repeat (400) @(posedge clk);
    violations_after = gen_manager[0].memory.violations + gen_manager[1].memory.violations;
    if (violations_after == violations_before)
      fail("selftest", $sformatf("no violation reported for %s", what));
    else
      note("selftest", $sformatf(
           "%s: %0d violations reported", what, violations_after - violations_before));
    apply_reset();
    gen_manager[0].memory.expect_violations = 0;
    gen_manager[1].memory.expect_violations = 0;
  endtask

  initial begin
    axi_request_t request;
    longint unsigned serial;
    axi_data_t data[AXI_MAX_BEATS];
    axi_strb_t strobes[AXI_MAX_BEATS];

    random = new({seed_name(), "/selftest"});
    watchdog.max_cycles = 400_000;
    note("selftest", $sformatf("seed %s", seed_name()));

    // Fill the window with known bytes
    for (int b = 0; b < WINDOW_BYTES; b++) begin
      automatic logic [7:0] value = 8'(random.next());
      shadow[WINDOW_BASE+addr_t'(b)] = value;
      memory_write_byte(WINDOW_BASE + addr_t'(b), value);
    end

    apply_reset();

    // Random traffic over both managers
    note("selftest", "random traffic, latency 20 to 120, ready 70%");
    random_traffic(3000);
    note("selftest", "random traffic, latency 100, ready 100%");
    for (int m = 0; m < 2; m++) begin
      if (m == 0) begin
        gen_manager[0].memory.latency_min   = 100;
        gen_manager[0].memory.latency_max   = 100;
        gen_manager[0].memory.ready_percent = 100;
      end else begin
        gen_manager[1].memory.latency_min   = 100;
        gen_manager[1].memory.latency_max   = 100;
        gen_manager[1].memory.ready_percent = 100;
      end
    end
    random_traffic(1000);

    // Traffic figures
    for (int m = 0; m < 2; m++) begin
      automatic
      int unsigned
      reordered = m ? gen_manager[1].memory.reordered_responses
                                 : gen_manager[0].memory.reordered_responses;
      automatic
      int unsigned
      most_reads = m ? gen_manager[1].memory.max_reads_outstanding
                                  : gen_manager[0].memory.max_reads_outstanding;
      automatic
      int unsigned
      most_writes = m ? gen_manager[1].memory.max_writes_outstanding
                                   : gen_manager[0].memory.max_writes_outstanding;
      automatic
      int unsigned
      stalled = m ? gen_manager[1].driver.stalled_cycles : gen_manager[0].driver.stalled_cycles;
      note("selftest", $sformatf(
           "m%0d: %0d responses reordered, up to %0d reads and %0d writes outstanding, %0d stalled cycles",
           m,
           reordered,
           most_reads,
           most_writes,
           stalled
           ));
      if (reordered == 0) fail("selftest", $sformatf("m%0d never reordered a response", m));
      if (most_reads < 8 || most_writes < 4)
        fail("selftest", $sformatf("m%0d reached too few transfers outstanding", m));
      if (stalled == 0) fail("selftest", $sformatf("m%0d never applied backpressure", m));
    end
    note("selftest", $sformatf("%0d reads and %0d writes checked", reads_checked, writes_checked));
    if (reads_checked < 1000 || writes_checked < 1000)
      fail("selftest", "too few transfers checked");
    if (short_latency != 0)
      fail("selftest", $sformatf("%0d responses came before the minimum latency", short_latency));

    // Memory against the copy
    foreach (shadow[address]) begin
      if (memory_read_byte(address) !== shadow[address]) begin
        fail("selftest", $sformatf("memory at 0x%010h differs from the copy", address));
        break;
      end
    end

    // Injected error responses
    note("selftest", "error injection");
    gen_manager[0].memory.inject(0, AXI_ID_LIST, AXI_RESP_SLVERR, 1);
    gen_manager[1].memory.inject(1, AXI_ID_FLUSH, AXI_RESP_DECERR, 1);
    void'(gen_manager[0].driver.read(AXI_ID_LIST, WINDOW_BASE, 3, QOS_LIST));
    foreach (data[beat]) begin
      data[beat] = '0;
      strobes[beat] = '1;
    end
    void'(gen_manager[1].driver.write(
        AXI_ID_FLUSH, WINDOW_BASE + 40'h100, 0, data, strobes, QOS_FLUSH
    ));
    while (!drivers_idle()) @(posedge clk);
    @(posedge clk);
    if (gen_manager[0].driver.completions.size() != 1 ||
        gen_manager[0].driver.completions[0].resp != AXI_RESP_SLVERR)
      fail("selftest", "read did not return the injected SLVERR");
    if (gen_manager[1].driver.completions.size() != 1 ||
        gen_manager[1].driver.completions[0].resp != AXI_RESP_DECERR)
      fail("selftest", "write did not return the injected DECERR");
    gen_manager[0].driver.completions.delete();
    gen_manager[1].driver.completions.delete();

    // Requests the block must never make
    note("selftest", "protocol checks");
    request.is_write = 0;
    request.id = AXI_ID_LIST;
    request.addr = WINDOW_BASE + 40'he0;
    request.len = 1;
    request.size = AXI_SIZE_32B;
    request.burst = AXI_BURST_INCR;
    request.qos = QOS_LIST;
    provoke("256-byte boundary", 0, request, 1);

    request.addr = WINDOW_BASE;
    request.len  = 0;
    request.size = 3'd4;
    provoke("AxSIZE 4", 0, request, 1);

    request.size  = AXI_SIZE_32B;
    request.burst = 2'b00;
    provoke("FIXED burst", 0, request, 1);

    request.burst = AXI_BURST_INCR;
    request.addr  = WINDOW_BASE + 40'h100;
    provoke("address bit 8 on m0", 0, request, 1);

    request.addr = WINDOW_BASE;
    request.qos  = 4'd3;
    provoke("AxQOS", 0, request, 1);

    request.qos = 4'd0;
    request.id  = 4'd5;
    provoke("unknown read ID", 0, request, 1);

    request.id = AXI_ID_LIST;
    request.qos = QOS_LIST;
    gen_manager[0].memory.latency_min = 2000;
    gen_manager[0].memory.latency_max = 2000;
    gen_manager[0].driver.max_reads = AXI_READS_OUTSTANDING + 1;
    provoke("33 reads outstanding", 0, request, AXI_READS_OUTSTANDING + 1);

    request.is_write = 1;
    request.id = AXI_ID_STORE;
    request.qos = QOS_STORE;
    request.strobes = strobes;
    request.data = data;
    gen_manager[0].driver.max_writes = AXI_WRITES_OUTSTANDING + 1;
    provoke("17 writes outstanding", 0, request, AXI_WRITES_OUTSTANDING + 1);

    gen_manager[0].memory.latency_min = 20;
    gen_manager[0].memory.latency_max = 120;
    gen_manager[0].memory.ready_percent = 0;
    gen_manager[0].driver.data_before_address = 1;
    provoke("WVALID before AW", 0, request, 1);
    gen_manager[0].driver.data_before_address = 0;
    gen_manager[0].memory.ready_percent = 70;

    // Overlap rules of the shared memory
    note("selftest", "address ordering checks");
    errors_expected = 1;
    void'(write_issued(40'h1000, 40'h103f, 0));
    void'(write_issued(40'h1020, 40'h105f, 1));
    read_issued(40'h1010, 40'h1010, 0);
    errors_expected = 0;
    writes_forget(0);
    writes_forget(1);
    if (expected_error_count != 2) fail("selftest", "overlapping write or read not reported");

    finish_test();
  end

endmodule
