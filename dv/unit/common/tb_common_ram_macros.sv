// RAM wrappers on the register file macro models against a memory model

`timescale 1ns / 1ps

module tb_common_ram_macros;

  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int CASES = 12;

  logic clk = 1'b0;
  longint cycle = 0;
  logic start = 1'b0;
  logic [CASES-1:0] done;
  int errors[CASES];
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

  tb_ram_macro_case #(
      .WIDTH  (563),
      .DEPTH  (23),
      .WRAPPER(0),
      .GROUPS (1),
      .NAME   ("geometry_fifo")
  ) u_geometry_fifo (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  tb_ram_macro_case #(
      .WIDTH  (92),
      .DEPTH  (4096),
      .WRAPPER(0),
      .GROUPS (1),
      .NAME   ("tail_table")
  ) u_tail_table (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  tb_ram_macro_case #(
      .WIDTH  (9),
      .DEPTH  (2048),
      .WRAPPER(0),
      .GROUPS (1),
      .NAME   ("ticket_table")
  ) u_ticket_table (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  tb_ram_macro_case #(
      .WIDTH  (32),
      .DEPTH  (320),
      .WRAPPER(0),
      .GROUPS (1),
      .NAME   ("chunk_image")
  ) u_chunk_image (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  tb_ram_macro_case #(
      .WIDTH  (72),
      .DEPTH  (256),
      .WRAPPER(0),
      .GROUPS (1),
      .NAME   ("tag_table")
  ) u_tag_table (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[4]),
      .o_errors(errors[4])
  );

  tb_ram_macro_case #(
      .WIDTH  (258),
      .DEPTH  (64),
      .WRAPPER(0),
      .GROUPS (1),
      .NAME   ("read_buffer")
  ) u_read_buffer (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[5]),
      .o_errors(errors[5])
  );

  tb_ram_macro_case #(
      .WIDTH  (256),
      .DEPTH  (64),
      .WRAPPER(0),
      .GROUPS (1),
      .NAME   ("record_buffer")
  ) u_record_buffer (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[6]),
      .o_errors(errors[6])
  );

  tb_ram_macro_case #(
      .WIDTH  (16),
      .DEPTH  (256),
      .WRAPPER(0),
      .GROUPS (1),
      .NAME   ("flop_limit")
  ) u_flop_limit (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[7]),
      .o_errors(errors[7])
  );

  tb_ram_macro_case #(
      .WIDTH  (256),
      .DEPTH  (512),
      .WRAPPER(1),
      .GROUPS (8),
      .NAME   ("color_bank")
  ) u_color_bank (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[8]),
      .o_errors(errors[8])
  );

  tb_ram_macro_case #(
      .WIDTH  (256),
      .DEPTH  (128),
      .WRAPPER(1),
      .GROUPS (32),
      .NAME   ("depth_bank")
  ) u_depth_bank (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[9]),
      .o_errors(errors[9])
  );

  tb_ram_macro_case #(
      .WIDTH  (256),
      .DEPTH  (32),
      .WRAPPER(1),
      .GROUPS (32),
      .NAME   ("stencil_bank")
  ) u_stencil_bank (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[10]),
      .o_errors(errors[10])
  );

  tb_ram_macro_case #(
      .WIDTH  (40),
      .DEPTH  (300),
      .WRAPPER(2),
      .GROUPS (1),
      .NAME   ("single_port")
  ) u_single_port (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[11]),
      .o_errors(errors[11])
  );

  function automatic int unsigned hash_name(string name);
    int unsigned value = 32'h811c9dc5;
    foreach (name[index]) value = (value ^ name[index]) * 32'h0100_0193;
    return value;
  endfunction

  initial begin
    int total;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "common_ram_macros";
    seed = hash_name(seed_name);
    process::self().srandom(seed);
    $display("[common_ram_macros] seed %s = %0d, %0d shapes", seed_name, seed, CASES);
    repeat (2) @(negedge clk);
    start = 1'b1;
    wait (&done);

    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total != 0) begin
      $display("TEST FAILED: %0d errors", total);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
