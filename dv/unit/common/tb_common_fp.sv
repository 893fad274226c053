// Arithmetic blocks against SoftFloat and exact vectors

`timescale 1ns / 1ps

module tb_common_fp;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int ADD_LATENCY = 2;
  localparam int MUL_LATENCY = 2;
  localparam int RECIP_LATENCY = 8;
  localparam int UNORM_BITS[3] = '{2, 8, 10};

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

  // Combinational blocks
  logic [15:0] add_a, add_b, add_result;
  logic add_sub;
  logic [15:0] mul_a, mul_b, mul_result;
  logic [15:0] lt_a, lt_b;
  logic lt_result;
  logic [15:0] mm_a, mm_b, mm_min, mm_max;
  logic [31:0] narrow_in;
  logic [15:0] narrow_result;
  logic [50:0] int_in;
  logic [31:0] int_result;
  logic [ 1:0] unorm2_in;
  logic [ 7:0] unorm8_in;
  logic [ 9:0] unorm10_in;
  logic [15:0] unorm2_half, unorm8_half, unorm10_half;
  logic [15:0] half_in;
  logic [ 1:0] half_unorm2;
  logic [ 7:0] half_unorm8;
  logic [ 9:0] half_unorm10;

  bkn_f16_add u_f16_add (
      .i_a     (add_a),
      .i_b     (add_b),
      .i_sub   (add_sub),
      .o_result(add_result)
  );

  bkn_f16_mul u_f16_mul (
      .i_a     (mul_a),
      .i_b     (mul_b),
      .o_result(mul_result)
  );

  bkn_f16_lt u_f16_lt (
      .i_a   (lt_a),
      .i_b   (lt_b),
      .o_less(lt_result)
  );

  bkn_f16_minmax u_f16_minmax (
      .i_a  (mm_a),
      .i_b  (mm_b),
      .o_min(mm_min),
      .o_max(mm_max)
  );

  bkn_f32_to_f16 u_f32_to_f16 (
      .i_value (narrow_in),
      .o_result(narrow_result)
  );

  bkn_i64_to_f32 u_i64_to_f32 (
      .i_value (int_in),
      .o_result(int_result)
  );

  bkn_unorm_to_f16 #(
      .BITS(2)
  ) u_unorm2_to_f16 (
      .i_value (unorm2_in),
      .o_result(unorm2_half)
  );

  bkn_unorm_to_f16 #(
      .BITS(8)
  ) u_unorm8_to_f16 (
      .i_value (unorm8_in),
      .o_result(unorm8_half)
  );

  bkn_unorm_to_f16 #(
      .BITS(10)
  ) u_unorm10_to_f16 (
      .i_value (unorm10_in),
      .o_result(unorm10_half)
  );

  bkn_f16_to_unorm #(
      .BITS(2)
  ) u_f16_to_unorm2 (
      .i_value (half_in),
      .o_result(half_unorm2)
  );

  bkn_f16_to_unorm #(
      .BITS(8)
  ) u_f16_to_unorm8 (
      .i_value (half_in),
      .o_result(half_unorm8)
  );

  bkn_f16_to_unorm #(
      .BITS(10)
  ) u_f16_to_unorm10 (
      .i_value (half_in),
      .o_result(half_unorm10)
  );

  // Pipelined blocks
  logic add32_valid = 1'b0;
  logic [31:0] add32_a, add32_b;
  logic        add32_sub;
  logic        add32_out_valid;
  logic [31:0] add32_result;
  logic        mul32_valid = 1'b0;
  logic [31:0] mul32_a, mul32_b;
  logic        mul32_out_valid;
  logic [31:0] mul32_result;
  logic        recip_valid = 1'b0;
  logic [31:0] recip_x;
  logic        recip_out_valid;
  logic [31:0] recip_result;

  bkn_f32_add u_f32_add (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (add32_valid),
      .i_a     (add32_a),
      .i_b     (add32_b),
      .i_sub   (add32_sub),
      .o_valid (add32_out_valid),
      .o_result(add32_result)
  );

  bkn_f32_mul u_f32_mul (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (mul32_valid),
      .i_a     (mul32_a),
      .i_b     (mul32_b),
      .o_valid (mul32_out_valid),
      .o_result(mul32_result)
  );

  bkn_f32_recip u_f32_recip (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (recip_valid),
      .i_x     (recip_x),
      .o_valid (recip_out_valid),
      .o_result(recip_result)
  );

  // Expected results of the pipelined blocks, with their issue cycle
  typedef struct {
    longint      issued;
    logic [31:0] expected;
    string       stimulus;
  } pending_t;

  pending_t add32_queue[$];
  pending_t mul32_queue[$];
  pending_t recip_queue[$];
  int add32_checked = 0;
  int mul32_checked = 0;
  int recip_checked = 0;

  function automatic void report_error(string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endfunction

  task automatic check_pipe(input string name, input int latency, input logic out_valid,
                            input logic [31:0] result, ref pending_t queue[$], ref int checked);
    pending_t head;
    if (!out_valid) return;
    if (queue.size() == 0) begin
      report_error($sformatf("%s: output with nothing pending", name));
      return;
    end
    head = queue.pop_front();
    checked++;
    if (cycle - head.issued != latency) begin
      report_error($sformatf("%s: latency %0d, expected %0d", name, cycle - head.issued, latency));
    end
    if (result !== head.expected) begin
      report_error($sformatf(
                   "%s: %s gave %h, expected %h", name, head.stimulus, result, head.expected));
    end
  endtask

  // Compare the pipelined outputs between clock edges
  always @(negedge clk) begin
    if (rst_n) begin
      check_pipe("f32_add", ADD_LATENCY, add32_out_valid, add32_result, add32_queue, add32_checked);
      check_pipe("f32_mul", MUL_LATENCY, mul32_out_valid, mul32_result, mul32_queue, mul32_checked);
      check_pipe("f32_recip", RECIP_LATENCY, recip_out_valid, recip_result, recip_queue,
                 recip_checked);
    end else if (add32_out_valid || mul32_out_valid || recip_out_valid) begin
      report_error("output valid during reset");
    end
  end

  function automatic int open_vectors(string name);
    int fd;
    string path = {vector_dir, "/", name, ".vec"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $fatal(1, "missing vectors");
    end
    return fd;
  endfunction

  function automatic void finish_file(string name, int fd, int code, int count, int minimum);
    $fclose(fd);
    if (code != -1) begin
      $display("TEST FAILED: %s: unparsed line after %0d vectors", name, count);
      $fatal(1, "bad vector file");
    end
    if (count < minimum) begin
      $display("TEST FAILED: %s: only %0d vectors, expected at least %0d", name, count, minimum);
      $fatal(1, "short vector file");
    end
    $display("[common_fp] %-14s %0d vectors checked, %0d errors so far", name, count, errors);
  endfunction

  // Pause the pipelined streams now and then
  task automatic random_gap();
    if ($urandom_range(0, 3) == 0) begin
      repeat ($urandom_range(1, 3)) @(negedge clk);
    end
  endtask

  task automatic run_f16_add();
    int fd = open_vectors("f16_add");
    int code, count = 0;
    logic [15:0] a, b, expected;
    logic sub;
    forever begin
      code = $fscanf(fd, "%h %h %h %h\n", a, b, sub, expected);
      if (code != 4) break;
      add_a   = a;
      add_b   = b;
      add_sub = sub;
      #1;
      if (add_result !== expected)
        report_error(
            $sformatf(
            "f16_add %h %s %h gave %h, expected %h", a, sub ? "-" : "+", b, add_result, expected));
      count++;
    end
    finish_file("f16_add", fd, code, count, 60000);
  endtask

  task automatic run_f16_mul();
    int fd = open_vectors("f16_mul");
    int code, count = 0;
    logic [15:0] a, b, expected;
    forever begin
      code = $fscanf(fd, "%h %h %h\n", a, b, expected);
      if (code != 3) break;
      mul_a = a;
      mul_b = b;
      #1;
      if (mul_result !== expected)
        report_error($sformatf("f16_mul %h * %h gave %h, expected %h", a, b, mul_result, expected));
      count++;
    end
    finish_file("f16_mul", fd, code, count, 30000);
  endtask

  task automatic run_f16_lt();
    int fd = open_vectors("f16_lt");
    int code, count = 0;
    logic [15:0] a, b;
    logic expected;
    forever begin
      code = $fscanf(fd, "%h %h %h\n", a, b, expected);
      if (code != 3) break;
      lt_a = a;
      lt_b = b;
      #1;
      if (lt_result !== expected)
        report_error($sformatf("f16_lt %h < %h gave %b, expected %b", a, b, lt_result, expected));
      count++;
    end
    finish_file("f16_lt", fd, code, count, 30000);
  endtask

  task automatic run_f16_minmax();
    int fd = open_vectors("f16_minmax");
    int code, count = 0;
    logic [15:0] a, b, expected_min, expected_max;
    forever begin
      code = $fscanf(fd, "%h %h %h %h\n", a, b, expected_min, expected_max);
      if (code != 4) break;
      mm_a = a;
      mm_b = b;
      #1;
      if (mm_min !== expected_min || mm_max !== expected_max)
        report_error($sformatf(
                     "f16_minmax %h %h gave %h %h, expected %h %h",
                     a,
                     b,
                     mm_min,
                     mm_max,
                     expected_min,
                     expected_max
                     ));
      count++;
    end
    finish_file("f16_minmax", fd, code, count, 30000);
  endtask

  task automatic run_f32_to_f16();
    int fd = open_vectors("f32_to_f16");
    int code, count = 0;
    logic [31:0] value;
    logic [15:0] expected;
    forever begin
      code = $fscanf(fd, "%h %h\n", value, expected);
      if (code != 2) break;
      narrow_in = value;
      #1;
      if (narrow_result !== expected)
        report_error($sformatf("f32_to_f16 %h gave %h, expected %h", value, narrow_result, expected
                     ));
      count++;
    end
    finish_file("f32_to_f16", fd, code, count, 30000);
  endtask

  task automatic run_i64_to_f32();
    int fd = open_vectors("i64_to_f32");
    int code, count = 0;
    logic [50:0] value;
    logic [31:0] expected;
    forever begin
      code = $fscanf(fd, "%h %h\n", value, expected);
      if (code != 2) break;
      int_in = value;
      #1;
      if (int_result !== expected)
        report_error($sformatf("i64_to_f32 %h gave %h, expected %h", value, int_result, expected));
      count++;
    end
    finish_file("i64_to_f32", fd, code, count, 30000);
  endtask

  task automatic run_unorm_to_f16(input int bits);
    string name = $sformatf("unorm%0d_to_f16", bits);
    int fd = open_vectors(name);
    int code, count = 0;
    logic [9:0] value;
    logic [15:0] expected, seen;
    forever begin
      code = $fscanf(fd, "%h %h\n", value, expected);
      if (code != 2) break;
      unorm2_in  = value[1:0];
      unorm8_in  = value[7:0];
      unorm10_in = value;
      #1;
      seen = (bits == 2) ? unorm2_half : (bits == 8) ? unorm8_half : unorm10_half;
      if (seen !== expected)
        report_error($sformatf("%s %h gave %h, expected %h", name, value, seen, expected));
      count++;
    end
    finish_file(name, fd, code, count, 1 << bits);
  endtask

  task automatic run_f16_to_unorm(input int bits);
    string name = $sformatf("f16_to_unorm%0d", bits);
    int fd = open_vectors(name);
    int code, count = 0;
    logic [15:0] value;
    logic [9:0] expected, seen;
    forever begin
      code = $fscanf(fd, "%h %h\n", value, expected);
      if (code != 2) break;
      half_in = value;
      #1;
      seen = (bits == 2) ? 10'(half_unorm2) : (bits == 8) ? 10'(half_unorm8) : half_unorm10;
      if (seen !== expected)
        report_error($sformatf("%s %h gave %h, expected %h", name, value, seen, expected));
      count++;
    end
    finish_file(name, fd, code, count, 65536);
  endtask

  task automatic drain_pipes();
    add32_valid = 1'b0;
    mul32_valid = 1'b0;
    recip_valid = 1'b0;
    repeat (RECIP_LATENCY + 2) @(negedge clk);
    if (add32_queue.size() != 0 || mul32_queue.size() != 0 || recip_queue.size() != 0)
      report_error("pipelined results missing at the end of a stream");
  endtask

  task automatic run_f32_add();
    int fd = open_vectors("f32_add");
    int code, count = 0;
    logic [31:0] a, b, expected;
    logic sub;
    forever begin
      code = $fscanf(fd, "%h %h %h %h\n", a, b, sub, expected);
      if (code != 4) break;
      add32_valid = 1'b0;
      random_gap();
      add32_valid = 1'b1;
      add32_a = a;
      add32_b = b;
      add32_sub = sub;
      add32_queue.push_back('{cycle, expected, $sformatf("%h %s %h", a, sub ? "-" : "+", b)});
      @(negedge clk);
      count++;
    end
    drain_pipes();
    finish_file("f32_add", fd, code, count, 60000);
    if (add32_checked != count) report_error("f32_add: results missing");
  endtask

  task automatic run_f32_mul();
    int fd = open_vectors("f32_mul");
    int code, count = 0;
    logic [31:0] a, b, expected;
    forever begin
      code = $fscanf(fd, "%h %h %h\n", a, b, expected);
      if (code != 3) break;
      mul32_valid = 1'b0;
      random_gap();
      mul32_valid = 1'b1;
      mul32_a = a;
      mul32_b = b;
      mul32_queue.push_back('{cycle, expected, $sformatf("%h * %h", a, b)});
      @(negedge clk);
      count++;
    end
    drain_pipes();
    finish_file("f32_mul", fd, code, count, 30000);
    if (mul32_checked != count) report_error("f32_mul: results missing");
  endtask

  task automatic run_f32_recip();
    int fd = open_vectors("f32_recip");
    int code, count = 0;
    logic [31:0] value, expected;
    forever begin
      code = $fscanf(fd, "%h %h\n", value, expected);
      if (code != 2) break;
      recip_valid = 1'b0;
      random_gap();
      recip_valid = 1'b1;
      recip_x = value;
      recip_queue.push_back('{cycle, expected, $sformatf("1 / %h", value)});
      @(negedge clk);
      count++;
    end
    drain_pipes();
    finish_file("f32_recip", fd, code, count, 30000);
    if (recip_checked != count) report_error("f32_recip: results missing");
  endtask

  function automatic int unsigned hash_name(string name);
    int unsigned value = 32'h811c9dc5;
    foreach (name[index]) value = (value ^ name[index]) * 32'h0100_0193;
    return value;
  endfunction

  initial begin
    if (!$value$plusargs("vector_dir=%s", vector_dir)) vector_dir = "build/vectors/common";
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "common_fp";
    seed = hash_name(seed_name);
    void'($urandom(seed));
    $display("[common_fp] seed %s = %0d, vectors from %s", seed_name, seed, vector_dir);

    // Hold reset and check that the pipelines stay quiet
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_f16_add();
    run_f16_mul();
    run_f16_lt();
    run_f16_minmax();
    run_f32_to_f16();
    run_i64_to_f32();
    foreach (UNORM_BITS[index]) begin
      run_unorm_to_f16(UNORM_BITS[index]);
      run_f16_to_unorm(UNORM_BITS[index]);
    end
    run_f32_add();
    run_f32_mul();
    run_f32_recip();

    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "mismatches");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
