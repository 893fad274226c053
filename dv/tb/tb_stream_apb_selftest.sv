// Vertex stage and APB driver against small receivers

module tb_stream_apb_selftest;

  import bkn_pkg::*;
  import bkn_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Stream and its receiver
  logic tvalid;
  logic tready;
  logic [TRI_TDATA_WIDTH-1:0] tdata;
  logic [TRI_TUSER_WIDTH-1:0] tuser;
  logic tlast;

  bkn_tb_vertex vertex (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_tvalid(tvalid),
      .i_tready(tready),
      .o_tdata(tdata),
      .o_tuser(tuser),
      .o_tlast(tlast)
  );

  // APB and a register file with wait states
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

  bkn_tb_watchdog watchdog (.i_clk(clk));

  random_source random;

  // Receiver
  int unsigned ready_percent = 100;
  stream_beat_t received[$];
  bit held = 0;
  stream_beat_t held_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      tready <= 1'b0;
      held = 0;
    end else begin
      if (held && (!tvalid || {tdata, tuser, tlast} != held_beat))
        fail("selftest", "TVALID dropped or payload changed before TREADY");
      held = 0;
      if (tvalid && tready) begin
        stream_beat_t beat;
        beat.tdata = tdata;
        beat.tuser = tuser;
        beat.tlast = tlast;
        received.push_back(beat);
      end else if (tvalid) begin
        held = 1;
        held_beat = {tdata, tuser, tlast};
      end
      tready <= random.chance(ready_percent);
    end
  end

  // Registers: 0x000-0x03C read-write, 0x040 read-only, the rest undefined
  logic [31:0] registers[16];
  int unsigned wait_percent = 0;

  // Answer in the cycle after the setup phase, or later with wait states
  always @(posedge clk) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
      foreach (registers[i]) registers[i] <= '0;
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
      if (psel && !(penable && pready) && !random.chance(wait_percent)) begin
        pready <= 1'b1;
        if (paddr < 12'h040) begin
          if (pwrite) begin
            for (int b = 0; b < 4; b++) begin
              if (pstrb[b]) registers[paddr[5:2]][8*b+:8] <= pwdata[8*b+:8];
            end
          end else begin
            prdata <= registers[paddr[5:2]];
          end
        end else if (paddr == 12'h040) begin
          pslverr <= pwrite;
          prdata  <= pwrite ? 32'h0 : 32'hc0ff_ee00;
        end else begin
          pslverr <= 1'b1;
        end
      end
    end
  end

  task automatic check_parser();
    stream_beat_t beats[$];
    triangle_t triangle;
    note("selftest", "scene parser");
    if (load_scene("dv/tests/cases/scene_parser.scene", beats) != 4) begin
      fail("selftest", "parser scene did not give 4 beats");
      return;
    end
    triangle = beat_triangle(beats[0]);
    if (triangle.x[0] != -8388608 || triangle.y[0] != -8388608 || triangle.x[1] != 8388607 ||
        triangle.y[2] != 8388607 || triangle.x[2] != 128 || triangle.z[1] != 32'h3f80_0000 ||
        triangle.prim_id != 7 || triangle.state_id != 3)
      fail("selftest", "first triangle parsed wrongly");
    if (beats[0].tuser[39:38] != 2'b00 || beats[0].tlast) fail("selftest", "first beat flags");
    if (beats[0].tdata[255:240] != 0) fail("selftest", "reserved TDATA bits set");
    triangle = beat_triangle(beats[1]);
    if (triangle.x[0] != 320 || triangle.y[0] != 640 || triangle.y[1] != 1 ||
        triangle.x[2] != -1216 || triangle.z[2] != 32'h7fc0_0000 || triangle.state_id != 63)
      fail("selftest", "second triangle parsed wrongly");
    if (beats[1].tuser[39:38] != 2'b01) fail("selftest", "end_of_strip not set on the second beat");
    if (beats[2].tuser[39:38] != 2'b11 || beats[2].tlast) fail("selftest", "marker with eos");
    if (beats[3].tuser[39:38] != 2'b10 || !beats[3].tlast) fail("selftest", "marker with last");

    // Values that are not exact 16.8 numbers or lie out of range are refused
    begin
      int signed value;
      if (parse_coordinate("0.001", value)) fail("selftest", "0.001 accepted as a 16.8 value");
      if (parse_coordinate("32768", value)) fail("selftest", "32768 accepted as a 16.8 value");
      if (parse_coordinate("-32768.00390625", value))
        fail("selftest", "value below the range accepted");
      if (!parse_coordinate("-0.00390625", value) || value != -1)
        fail("selftest", "-1/256 refused");
    end
  endtask

  task automatic stream_run(int unsigned count, int unsigned gap, int unsigned ready,
                            output real rate);
    stream_beat_t sent[$];
    received.delete();
    vertex.clear_figures();
    vertex.gap_percent = gap;
    ready_percent = ready;
    for (int i = 0; i < count; i++) begin
      triangle_t triangle;
      for (int v = 0; v < 3; v++) begin
        triangle.x[v] = random.signed_range(COORD_MIN, COORD_MAX);
        triangle.y[v] = random.signed_range(COORD_MIN, COORD_MAX);
        triangle.z[v] = random.next();
      end
      triangle.prim_id  = i;
      triangle.state_id = random.range(0, 63);
      if (random.chance(5)) sent.push_back(marker_beat(random.chance(50), i == count - 1));
      else sent.push_back(triangle_beat(triangle, random.chance(10), i == count - 1));
      vertex.push(sent[$]);
    end
    vertex.wait_idle();
    repeat (2) @(posedge clk);
    if (received.size() != sent.size())
      fail("selftest", $sformatf("%0d beats received of %0d", received.size(), sent.size()));
    foreach (sent[i]) begin
      if (i < received.size() && received[i] != sent[i]) begin
        fail("selftest", $sformatf("beat %0d differs", i));
        break;
      end
    end
    rate = vertex.rate(0);
    note("selftest", $sformatf(
         "%0d beats, gap %0d%%, ready %0d%%: %0.3f beats per clock", count, gap, ready, rate));
  endtask

  // Expected register contents, from the writes issued
  logic [31:0] shadow[16] = '{default: '0};

  task automatic apb_run(int unsigned count);
    for (int i = 0; i < count; i++) begin
      logic [APB_ADDR_WIDTH-1:0] address;
      logic [31:0] data;
      logic [3:0] strobes;
      bit error;
      int unsigned kind = random.range(0, 9);
      if (kind < 7) address = 12'(4 * random.range(0, 15));
      else if (kind == 7) address = 12'h040;
      else address = 12'(4 * random.range(17, 1023));
      if (random.chance(50)) begin
        data = random.next();
        strobes = random.chance(70) ? 4'hf : 4'(random.next());
        apb.write_strobed(address, data, strobes, error);
        if (error != (address >= 12'h040))
          fail("selftest", $sformatf("write to 0x%03h: PSLVERR %0d", address, error));
        if (address < 12'h040) begin
          for (int b = 0; b < 4; b++) begin
            if (strobes[b]) shadow[address[5:2]][8*b+:8] = data[8*b+:8];
          end
        end
      end else begin
        apb.read(address, data, error);
        if (error != (address > 12'h040))
          fail("selftest", $sformatf("read of 0x%03h: PSLVERR %0d", address, error));
        if (address < 12'h040 && data != shadow[address[5:2]])
          fail("selftest", $sformatf(
               "read of 0x%03h: 0x%08h, expected 0x%08h", address, data, shadow[address[5:2]]));
        if (address == 12'h040 && data != 32'hc0ff_ee00)
          fail("selftest", $sformatf("read-only register: 0x%08h", data));
      end
      repeat (random.range(0, 2)) @(posedge clk);
    end
  endtask

  initial begin
    real rate;
    random = new({seed_name(), "/selftest"});
    watchdog.max_cycles = 200_000;
    note("selftest", $sformatf("seed %s", seed_name()));

    check_parser();

    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Stream rules and rate figures
    note("selftest", "vertex stage");
    stream_run(2000, 0, 100, rate);
    if (rate != 1.0)
      fail("selftest", "a gap-free stream into a ready receiver is not one beat per clock");
    stream_run(2000, 30, 60, rate);
    if (rate > 0.6) fail("selftest", "gaps and backpressure did not slow the stream");
    if (vertex.stall_cycles == 0) fail("selftest", "the receiver never stalled the stream");

    // Beats not yet sent are dropped by a reset
    vertex.gap_percent = 0;
    ready_percent = 0;
    for (int i = 0; i < 10; i++) vertex.push_marker(0, 0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b0;
    vertex.flush();
    repeat (2) @(posedge clk);
    if (tvalid) fail("selftest", "TVALID high during reset");
    rst_n <= 1'b1;
    ready_percent = 100;
    repeat (5) @(posedge clk);
    if (!vertex.idle()) fail("selftest", "vertex stage still busy after a reset");

    // APB accesses with and without wait states
    note("selftest", "APB driver");
    apb.allow_wait_states = 1;
    wait_percent = 40;
    apb_run(400);
    wait_percent = 0;
    apb_run(400);
    note("selftest", $sformatf("%0d APB accesses", apb.accesses));
    apb.allow_wait_states = 0;
    wait_percent = 100;
    apb.wait_limit = 4;
    errors_expected = 1;
    expected_error_count = 0;
    begin
      logic [31:0] data;
      bit error;
      apb.read(12'h000, data, error);
    end
    errors_expected = 0;
    if (expected_error_count == 0) fail("selftest", "a wait state was not reported");
    wait_percent = 0;

    finish_test();
  end

endmodule
