// RAM wrappers against a memory model

`timescale 1ns / 1ps

module tb_common_ram;

  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int CYCLES = 30_000;
  localparam int SINGLE_WIDTH = 16;
  localparam int SINGLE_DEPTH = 40;
  localparam int DUAL_WIDTH = 12;
  localparam int DUAL_DEPTH = 37;

  logic clk = 1'b0;
  longint cycle = 0;
  string seed_name;
  int unsigned seed;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  logic                    single_en = 1'b0;
  logic                    single_we = 1'b0;
  logic [             5:0] single_addr = '0;
  logic [SINGLE_WIDTH-1:0] single_wdata = '0;
  logic [SINGLE_WIDTH-1:0] single_rdata;

  bkn_ram_1rw #(
      .WIDTH(SINGLE_WIDTH),
      .DEPTH(SINGLE_DEPTH)
  ) u_ram_1rw (
      .i_clk  (clk),
      .i_en   (single_en),
      .i_we   (single_we),
      .i_addr (single_addr),
      .i_wdata(single_wdata),
      .o_rdata(single_rdata)
  );

  logic                  dual_rd_en = 1'b0;
  logic [           5:0] dual_rd_addr = '0;
  logic [DUAL_WIDTH-1:0] dual_rd_data;
  logic                  dual_wr_en = 1'b0;
  logic [           5:0] dual_wr_addr = '0;
  logic [DUAL_WIDTH-1:0] dual_wr_data = '0;

  bkn_ram_1r1w #(
      .WIDTH(DUAL_WIDTH),
      .DEPTH(DUAL_DEPTH)
  ) u_ram_1r1w (
      .i_clk    (clk),
      .i_rd_en  (dual_rd_en),
      .i_rd_addr(dual_rd_addr),
      .o_rd_data(dual_rd_data),
      .i_wr_en  (dual_wr_en),
      .i_wr_addr(dual_wr_addr),
      .i_wr_data(dual_wr_data)
  );

  // Models track which words have been written since time zero
  logic [SINGLE_WIDTH-1:0] single_memory[SINGLE_DEPTH];
  bit single_known[SINGLE_DEPTH];
  logic [SINGLE_WIDTH-1:0] single_expected;
  bit single_expected_known = 0;
  logic [DUAL_WIDTH-1:0] dual_memory[DUAL_DEPTH];
  bit dual_known[DUAL_DEPTH];
  logic [DUAL_WIDTH-1:0] dual_expected;
  bit dual_expected_known = 0;
  int single_reads = 0;
  int dual_reads = 0;
  int collisions = 0;

  function automatic void report_error(string what);
    errors++;
    if (errors <= 10) $display("ERROR: %s", what);
  endfunction

  function automatic int unsigned hash_name(string name);
    int unsigned value = 32'h811c9dc5;
    foreach (name[index]) value = (value ^ name[index]) * 32'h0100_0193;
    return value;
  endfunction

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "common_ram";
    seed = hash_name(seed_name);
    process::self().srandom(seed);
    $display("[common_ram] seed %s = %0d", seed_name, seed);
    @(negedge clk);

    for (int step = 0; step < CYCLES; step++) begin
      // Read data holds from the last read, whatever happened since
      if (single_expected_known && single_rdata !== single_expected)
        report_error($sformatf("1rw read %h, expected %h", single_rdata, single_expected));
      if (dual_expected_known && dual_rd_data !== dual_expected)
        report_error($sformatf("1r1w read %h, expected %h", dual_rd_data, dual_expected));

      // Single port: read or write
      single_en = $urandom_range(0, 99) < 70;
      single_we = $urandom_range(0, 1);
      single_addr = 6'($urandom_range(0, SINGLE_DEPTH - 1));
      single_wdata = SINGLE_WIDTH'($urandom);
      if (single_en && single_we) begin
        single_memory[single_addr] = single_wdata;
        single_known[single_addr]  = 1;
      end else if (single_en) begin
        single_expected = single_memory[single_addr];
        single_expected_known = single_known[single_addr];
        single_reads += int'(single_known[single_addr]);
      end

      // Two ports: often the same address, to read the old word
      dual_rd_en = $urandom_range(0, 99) < 70;
      dual_wr_en = $urandom_range(0, 99) < 60;
      dual_rd_addr = 6'($urandom_range(0, DUAL_DEPTH - 1));
      dual_wr_addr = ($urandom_range(0, 99) < 30) ? dual_rd_addr :
          6'($urandom_range(0, DUAL_DEPTH - 1));
      dual_wr_data = DUAL_WIDTH'($urandom);
      if (dual_rd_en) begin
        dual_expected = dual_memory[dual_rd_addr];
        dual_expected_known = dual_known[dual_rd_addr];
        dual_reads += int'(dual_known[dual_rd_addr]);
        if (dual_wr_en && dual_wr_addr == dual_rd_addr && dual_known[dual_rd_addr]) collisions++;
      end
      if (dual_wr_en) begin
        dual_memory[dual_wr_addr] = dual_wr_data;
        dual_known[dual_wr_addr]  = 1;
      end

      @(negedge clk);
      if (step % 10000 == 9999)
        $display(
            "[common_ram] %0d clocks: %0d and %0d reads checked, %0d read-during-write, %0d errors",
            step + 1,
            single_reads,
            dual_reads,
            collisions,
            errors
        );
    end

    if (collisions < 100) report_error("too few read-during-write cases");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
