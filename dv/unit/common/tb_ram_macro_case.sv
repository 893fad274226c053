// One RAM shape on macros and on flops against a memory model

`timescale 1ns / 1ps

module tb_ram_macro_case #(
    parameter  int    WIDTH      = 32,
    parameter  int    DEPTH      = 64,
    // 0: bkn_ram_1r1w, 1: bkn_ram_1r1w_mask, 2: bkn_ram_1rw
    parameter  int    WRAPPER    = 0,
    parameter  int    GROUPS     = 1,
    parameter  int    CYCLES     = 20_000,
    parameter  string NAME       = "case",
    localparam int    ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic i_clk,
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);

  localparam int GROUP_WIDTH = WIDTH / GROUPS;
  localparam int RECENT = 16;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [ADDR_WIDTH-1:0] addr_t;

  logic               rd_en = 1'b0;
  addr_t              rd_addr = '0;
  logic               wr_en = 1'b0;
  addr_t              wr_addr = '0;
  word_t              wr_data = '0;
  logic  [GROUPS-1:0] wr_groups = '1;
  word_t              mapped_data;
  word_t              flops_data;

  // Instantiate the wrapper twice, once on macros and once on flops
  if (WRAPPER == 0) begin : g_dut
    bkn_ram_1r1w #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .MACROS(1'b1)
    ) u_mapped (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(mapped_data),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data)
    );

    bkn_ram_1r1w #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .MACROS(1'b0)
    ) u_flops (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(flops_data),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data)
    );
  end else if (WRAPPER == 1) begin : g_dut
    bkn_ram_1r1w_mask #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .GROUPS(GROUPS),
        .MACROS(1'b1)
    ) u_mapped (
        .i_clk      (i_clk),
        .i_rd_en    (rd_en),
        .i_rd_addr  (rd_addr),
        .o_rd_data  (mapped_data),
        .i_wr_en    (wr_en),
        .i_wr_addr  (wr_addr),
        .i_wr_data  (wr_data),
        .i_wr_groups(wr_groups)
    );

    bkn_ram_1r1w_mask #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .GROUPS(GROUPS),
        .MACROS(1'b0)
    ) u_flops (
        .i_clk      (i_clk),
        .i_rd_en    (rd_en),
        .i_rd_addr  (rd_addr),
        .o_rd_data  (flops_data),
        .i_wr_en    (wr_en),
        .i_wr_addr  (wr_addr),
        .i_wr_data  (wr_data),
        .i_wr_groups(wr_groups)
    );
  end else begin : g_dut
    // The single port reads or writes, driven from the read and write lines of the bench
    logic  port_en;
    logic  port_we;
    addr_t port_addr;
    assign port_en   = rd_en || wr_en;
    assign port_we   = wr_en;
    assign port_addr = wr_en ? wr_addr : rd_addr;

    bkn_ram_1rw #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .MACROS(1'b1)
    ) u_mapped (
        .i_clk  (i_clk),
        .i_en   (port_en),
        .i_we   (port_we),
        .i_addr (port_addr),
        .i_wdata(wr_data),
        .o_rdata(mapped_data)
    );

    bkn_ram_1rw #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .MACROS(1'b0)
    ) u_flops (
        .i_clk  (i_clk),
        .i_en   (port_en),
        .i_we   (port_we),
        .i_addr (port_addr),
        .i_wdata(wr_data),
        .o_rdata(flops_data)
    );
  end

  // Show the macro shape that the wrapper chose
  if (WIDTH * DEPTH > 4096) begin : g_shape
    initial begin
      wait (i_start);
      $display(
          "[common_ram_macros] %s: %0d x %0d on fakeregfile_%0dx%0d, folded by %0d, %0d x %0d macros",
          NAME, DEPTH, WIDTH, g_dut.u_mapped.g_macros.u_regfile.MACRO_DEPTH,
          g_dut.u_mapped.g_macros.u_regfile.MACRO_WIDTH, g_dut.u_mapped.g_macros.u_regfile.FOLD,
          g_dut.u_mapped.g_macros.u_regfile.DEPTH_TILES,
          g_dut.u_mapped.g_macros.u_regfile.WIDTH_TILES);
    end
  end

  // Model words, and which of their groups have been written
  word_t              model              [ DEPTH];
  logic  [GROUPS-1:0] known              [ DEPTH];
  word_t              expected;
  bit                 expected_known = 0;
  addr_t              recent             [RECENT];
  int                 reads = 0;
  int                 collisions = 0;
  int                 partial_writes = 0;
  int                 held_checks = 0;
  bit                 read_pending = 0;

  function automatic void report_error(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR: [%s] %s", NAME, what);
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = (word << 32) | word_t'($urandom);
    end
    return word;
  endfunction

  // Pick a random address, or one written lately so that reads find known words
  function automatic addr_t pick_address();
    if ($urandom_range(0, 1) == 0) return addr_t'($urandom_range(0, DEPTH - 1));
    return recent[$urandom_range(0, RECENT-1)];
  endfunction

  function automatic word_t known_bits(logic [GROUPS-1:0] groups);
    word_t bits;
    for (int group = 0; group < GROUPS; group++) begin
      bits[group*GROUP_WIDTH+:GROUP_WIDTH] = {GROUP_WIDTH{groups[group]}};
    end
    return bits;
  endfunction

  word_t expected_mask;

  initial begin
    o_done   = 1'b0;
    o_errors = 0;
    foreach (known[index]) known[index] = '0;
    foreach (recent[index]) recent[index] = addr_t'($urandom_range(0, DEPTH - 1));
    expected_mask = '0;
    wait (i_start);
    @(negedge i_clk);

    for (int step = 0; step < CYCLES; step++) begin
      // Compare both wrappers with the model, including data held from an older read
      if (expected_known) begin
        if ((mapped_data & expected_mask) !== (expected & expected_mask))
          report_error($sformatf("macros read %h, expected %h", mapped_data, expected));
        if ((flops_data & expected_mask) !== (expected & expected_mask))
          report_error($sformatf("flops read %h, expected %h", flops_data, expected));
        if (!read_pending) held_checks++;
      end

      // Drive a read, a write or both, often to one address
      rd_en = $urandom_range(0, 99) < 60;
      wr_en = $urandom_range(0, 99) < 50;
      rd_addr = pick_address();
      wr_addr = ($urandom_range(0, 99) < 25) ? rd_addr : pick_address();
      wr_data = random_word();
      wr_groups = (GROUPS > 1 && $urandom_range(0, 1) == 0) ? GROUPS'($urandom) : {GROUPS{1'b1}};
      if (WRAPPER == 2 && rd_en && wr_en) rd_en = 1'b0;

      read_pending = rd_en;
      if (rd_en) begin
        expected = model[rd_addr];
        expected_mask = known_bits(known[rd_addr]);
        expected_known = known[rd_addr] != '0;
        reads += int'(expected_known);
        if (wr_en && wr_addr == rd_addr && expected_known) collisions++;
      end

      if (wr_en) begin
        for (int group = 0; group < GROUPS; group++) begin
          if (wr_groups[group]) begin
            model[wr_addr][group*GROUP_WIDTH+:GROUP_WIDTH] = wr_data[group*GROUP_WIDTH+:GROUP_WIDTH];
          end
        end
        known[wr_addr] |= wr_groups;
        partial_writes += int'(wr_groups != {GROUPS{1'b1}});
        recent[$urandom_range(0, RECENT-1)] = wr_addr;
      end

      @(negedge i_clk);
    end

    rd_en = 1'b0;
    wr_en = 1'b0;
    $display(
        "[common_ram_macros] %s: %0d reads, %0d read-during-write, %0d held, %0d partial writes, %0d errors",
        NAME, reads, collisions, held_checks, partial_writes, o_errors);
    if (reads < CYCLES / 10) report_error("too few reads of known words");
    if (WRAPPER != 2 && collisions < CYCLES / 100) report_error("too few read-during-write cases");
    if (GROUPS > 1 && partial_writes < CYCLES / 10) report_error("too few partial writes");
    o_done = 1'b1;
  end

endmodule
