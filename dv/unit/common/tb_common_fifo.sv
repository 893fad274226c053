// FIFO configurations under random traffic and resets

`timescale 1ns / 1ps

module tb_common_fifo;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int BENCHES = 6;

  logic clk = 1'b0;
  longint cycle = 0;
  logic start = 1'b0;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];
  string seed_name;
  int unsigned seed;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  tb_fifo_bench #(
      .WIDTH(8),
      .DEPTH(2),
      .NAME ("depth2")
  ) u_depth2 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  tb_fifo_bench #(
      .WIDTH(16),
      .DEPTH(5),
      .NAME ("depth5")
  ) u_depth5 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  tb_fifo_bench #(
      .WIDTH(33),
      .DEPTH(16),
      .NAME ("depth16")
  ) u_depth16 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  tb_fifo_bench #(
      .WIDTH(64),
      .DEPTH(100),
      .NAME ("ram100")
  ) u_ram100 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  tb_fifo_bench #(
      .WIDTH(600),
      .DEPTH(8),
      .NAME ("ram8")
  ) u_ram8 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[4]),
      .o_errors(errors[4])
  );

  tb_fifo_bench #(
      .WIDTH(2100),
      .DEPTH(3),
      .NAME ("wide3")
  ) u_wide3 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[5]),
      .o_errors(errors[5])
  );

  function automatic int unsigned hash_name(string name);
    int unsigned value = 32'h811c9dc5;
    foreach (name[index]) value = (value ^ name[index]) * 32'h0100_0193;
    return value;
  endfunction

  initial begin
    int total = 0;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "common_fifo";
    seed = hash_name(seed_name);
    process::self().srandom(seed);
    $display("[common_fifo] seed %s = %0d", seed_name, seed);
    start = 1'b1;
    wait (&done);
    foreach (errors[index]) total += errors[index];
    if (total != 0) begin
      $display("TEST FAILED: %0d errors", total);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
