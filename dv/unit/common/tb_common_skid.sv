// Skid buffer under random traffic and resets

`timescale 1ns / 1ps

module tb_common_skid;

  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int WIDTH = 24;
  localparam int PHASES = 12;
  localparam int PHASE_CYCLES = 800;

  logic clk = 1'b0;
  longint cycle = 0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;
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

  bkn_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  logic [WIDTH-1:0] model[$];
  logic in_waiting = 1'b0;
  int transfers = 0;
  int resets = 0;
  int full_seen = 0;
  int full_rate_cycles = 0;
  int full_rate_pops = 0;

  function automatic void report_error(string what);
    errors++;
    if (errors <= 10) $display("ERROR: %s", what);
  endfunction

  // The skid register holds the second word, so ready is exactly "fewer than two held"
  task automatic check_outputs();
    if (in_ready !== (model.size() < 2))
      report_error($sformatf("ready %b with %0d held", in_ready, model.size()));
    if (out_valid !== (model.size() != 0))
      report_error($sformatf("valid %b with %0d held", out_valid, model.size()));
    if (out_valid && out_data !== model[0])
      report_error($sformatf("data %h, expected %h", out_data, model[0]));
    if (model.size() == 2) full_seen++;
  endtask

  task automatic traffic(input int in_percent, input int out_percent);
    logic in_fire;
    logic out_fire;
    if (!in_waiting) begin
      in_valid = $urandom_range(0, 99) < in_percent;
      in_data  = WIDTH'($urandom);
    end
    out_ready = $urandom_range(0, 99) < out_percent;
    #1;
    in_fire = in_valid && in_ready;
    out_fire = out_valid && out_ready;
    in_waiting = in_valid && !in_fire;
    if (out_fire) void'(model.pop_front());
    if (in_fire) model.push_back(in_data);
    transfers += int'(in_fire);
    if (in_percent == 100 && out_percent == 100) begin
      full_rate_cycles++;
      full_rate_pops += int'(out_fire);
    end
  endtask

  // Reset in mid-traffic, then offer a word in the first clock after it
  task automatic reset_now();
    resets++;
    rst_n = 1'b0;
    repeat ($urandom_range(
        1, 3
    )) begin
      in_valid  = $urandom_range(0, 1);
      out_ready = $urandom_range(0, 1);
      #1;
      if (in_ready || out_valid) report_error("handshake output high during reset");
      @(negedge clk);
    end
    model.delete();
    rst_n = 1'b1;
    in_valid = 1'b1;
    in_data = WIDTH'($urandom);
    out_ready = 1'b1;
    #1;
    if (!in_ready) report_error("input refused in the first clock after reset");
    if (out_valid) report_error("output valid in the first clock after reset");
    model.push_back(in_data);
    transfers++;
    in_waiting = 1'b0;
    @(negedge clk);
  endtask

  function automatic int unsigned hash_name(string name);
    int unsigned value = 32'h811c9dc5;
    foreach (name[index]) value = (value ^ name[index]) * 32'h0100_0193;
    return value;
  endfunction

  initial begin
    int in_percent;
    int out_percent;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "common_skid";
    seed = hash_name(seed_name);
    process::self().srandom(seed);
    $display("[common_skid] seed %s = %0d", seed_name, seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #1;
    for (int phase = 0; phase < PHASES; phase++) begin
      in_percent  = (phase % 3 == 0) ? 100 : $urandom_range(20, 100);
      out_percent = (phase % 3 == 0) ? 100 : $urandom_range(20, 100);
      for (int step = 0; step < PHASE_CYCLES; step++) begin
        check_outputs();
        if (step == PHASE_CYCLES / 2 && phase % 4 == 1) begin
          reset_now();
          continue;
        end
        traffic(in_percent, out_percent);
        @(negedge clk);
      end
      $display("[common_skid] phase %0d (in %0d%%, out %0d%%): %0d transfers so far, %0d errors",
               phase, in_percent, out_percent, transfers, errors);
    end
    if (full_seen == 0) report_error("skid register never used");
    if (full_rate_pops < full_rate_cycles - 8)
      report_error($sformatf("%0d words in %0d full-rate clocks", full_rate_pops, full_rate_cycles
                   ));
    $display("[common_skid] %0d transfers, %0d resets, skid used %0d clocks, full-rate %0d/%0d",
             transfers, resets, full_seen, full_rate_pops, full_rate_cycles);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
