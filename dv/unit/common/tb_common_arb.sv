// Arbiters under random and starving request patterns

`timescale 1ns / 1ps

module tb_common_arb;

  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int BENCHES = 4;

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

  tb_arb_bench #(
      .N   (5),
      .AGED(1'b0),
      .NAME("round_robin5")
  ) u_round_robin5 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  tb_arb_bench #(
      .N   (1),
      .AGED(1'b0),
      .NAME("round_robin1")
  ) u_round_robin1 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  tb_arb_bench #(
      .N         (6),
      .AGED      (1'b1),
      .PRIO_WIDTH(2),
      .AGE_WIDTH (3),
      .AGE_LIMIT (4),
      .NAME      ("aged6")
  ) u_aged6 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  tb_arb_bench #(
      .N         (3),
      .AGED      (1'b1),
      .PRIO_WIDTH(1),
      .AGE_WIDTH (2),
      .AGE_LIMIT (0),
      .NAME      ("aged3_limit0")
  ) u_aged3 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  function automatic int unsigned hash_name(string name);
    int unsigned value = 32'h811c9dc5;
    foreach (name[index]) value = (value ^ name[index]) * 32'h0100_0193;
    return value;
  endfunction

  initial begin
    int total = 0;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "common_arb";
    seed = hash_name(seed_name);
    process::self().srandom(seed);
    $display("[common_arb] seed %s = %0d", seed_name, seed);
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
