// Fused depth sum against exact rational vectors

`timescale 1ns / 1ps

module tb_common_depth;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int LATENCY = 3;
  localparam int RASTER_WIDTH = 15;
  localparam int SETUP_WIDTH = 26;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  string vector_dir;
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

  logic [31:0] c, a, b;
  logic int_mode;
  logic [SETUP_WIDTH-1:0] dx, dy;
  logic        raster_valid = 1'b0;
  logic        setup_valid = 1'b0;
  logic        raster_out_valid;
  logic        setup_out_valid;
  logic [31:0] raster_result;
  logic [31:0] setup_result;

  bkn_depth_sum #(
      .OFFSET_WIDTH(RASTER_WIDTH)
  ) u_raster (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (raster_valid),
      .i_c       (c),
      .i_a       (a),
      .i_b       (b),
      .i_dx      (dx[RASTER_WIDTH-1:0]),
      .i_dy      (dy[RASTER_WIDTH-1:0]),
      .i_int_mode(int_mode),
      .o_valid   (raster_out_valid),
      .o_result  (raster_result)
  );

  bkn_depth_sum #(
      .OFFSET_WIDTH(SETUP_WIDTH)
  ) u_setup (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (setup_valid),
      .i_c       (c),
      .i_a       (a),
      .i_b       (b),
      .i_dx      (dx),
      .i_dy      (dy),
      .i_int_mode(int_mode),
      .o_valid   (setup_out_valid),
      .o_result  (setup_result)
  );

  typedef struct {
    longint      issued;
    logic [31:0] expected;
    string       stimulus;
  } pending_t;

  pending_t queue[$];
  int checked = 0;
  int float_count = 0;
  int integer_count = 0;

  function automatic void report_error(string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endfunction

  // Compare outputs between clock edges; only one instance runs at a time
  always @(negedge clk) begin
    pending_t head;
    if (!rst_n) begin
      if (raster_out_valid || setup_out_valid) report_error("output valid during reset");
    end else if (raster_out_valid || setup_out_valid) begin
      if (raster_out_valid && setup_out_valid) report_error("both instances valid");
      if (queue.size() == 0) begin
        report_error("output with nothing pending");
      end else begin
        head = queue.pop_front();
        checked++;
        if (cycle - head.issued != LATENCY)
          report_error($sformatf("latency %0d, expected %0d", cycle - head.issued, LATENCY));
        if ((raster_out_valid ? raster_result : setup_result) !== head.expected)
          report_error($sformatf(
                       "%s gave %h, expected %h",
                       head.stimulus,
                       raster_out_valid ? raster_result : setup_result,
                       head.expected
                       ));
      end
    end
  end

  task automatic run_width(input int width);
    string name = $sformatf("depth_sum_%0d", width);
    string path = {vector_dir, "/", name, ".vec"};
    int fd, code, count = 0;
    logic [31:0] vector_c, vector_a, vector_b, expected;
    logic [SETUP_WIDTH-1:0] vector_dx, vector_dy;
    logic vector_mode;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $fatal(1, "missing vectors");
    end
    checked = 0;
    forever begin
      code = $fscanf(
          fd,
          "%h %h %h %h %h %h %h\n",
          vector_c,
          vector_a,
          vector_b,
          vector_dx,
          vector_dy,
          vector_mode,
          expected
      );
      if (code != 7) break;
      raster_valid = 1'b0;
      setup_valid  = 1'b0;
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
      c = vector_c;
      a = vector_a;
      b = vector_b;
      // Sign-extend the offsets from the vector width
      dx = SETUP_WIDTH'($signed(vector_dx << (SETUP_WIDTH - width)) >>> (SETUP_WIDTH - width));
      dy = SETUP_WIDTH'($signed(vector_dy << (SETUP_WIDTH - width)) >>> (SETUP_WIDTH - width));
      int_mode = vector_mode;
      raster_valid = width == RASTER_WIDTH;
      setup_valid = width == SETUP_WIDTH;
      queue.push_back('{cycle, expected,
                      $sformatf(
                          "%s c=%h a=%h b=%h dx=%h dy=%h %s",
                          name,
                          vector_c,
                          vector_a,
                          vector_b,
                          vector_dx,
                          vector_dy,
                          vector_mode
                          ?
                          "int"
                          : "float"
                      )
                      });
      if (vector_mode) integer_count++;
      else float_count++;
      @(negedge clk);
      count++;
    end
    raster_valid = 1'b0;
    setup_valid  = 1'b0;
    repeat (LATENCY + 2) @(negedge clk);
    $fclose(fd);
    if (code != -1) begin
      $display("TEST FAILED: %s: unparsed line after %0d vectors", name, count);
      $fatal(1, "bad vector file");
    end
    if (count < 100000) begin
      $display("TEST FAILED: %s: only %0d vectors", name, count);
      $fatal(1, "short vector file");
    end
    if (checked != count || queue.size() != 0) report_error($sformatf("%s: results missing", name));
    $display("[common_depth] %s: %0d vectors checked, %0d errors so far", name, count, errors);
  endtask

  function automatic int unsigned hash_name(string name);
    int unsigned value = 32'h811c9dc5;
    foreach (name[index]) value = (value ^ name[index]) * 32'h0100_0193;
    return value;
  endfunction

  initial begin
    if (!$value$plusargs("vector_dir=%s", vector_dir)) vector_dir = "build/vectors/common";
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "common_depth";
    seed = hash_name(seed_name);
    void'($urandom(seed));
    $display("[common_depth] seed %s = %0d, vectors from %s", seed_name, seed, vector_dir);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_width(RASTER_WIDTH);
    run_width(SETUP_WIDTH);

    $display("[common_depth] %0d FP32 and %0d integer results", float_count, integer_count);
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "mismatches");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
