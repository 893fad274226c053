// One FIFO configuration against a queue model

`timescale 1ns / 1ps

module tb_fifo_bench #(
    parameter int    WIDTH = 8,
    parameter int    DEPTH = 4,
    parameter string NAME  = "fifo"
) (
    input  logic i_clk,
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam bit USE_RAM = ((WIDTH * DEPTH) > 4096) && (DEPTH >= 8);
  localparam int PHASES = 12;
  localparam int PHASE_CYCLES = 600;

  logic                   rst_n = 1'b0;
  logic                   push_valid = 1'b0;
  logic                   push_ready;
  logic [      WIDTH-1:0] push_data = '0;
  logic                   pop_valid;
  logic                   pop_ready = 1'b0;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  bkn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

  logic [WIDTH-1:0] model[$];
  logic push_waiting = 1'b0;
  int transfers = 0;
  int resets = 0;
  int full_seen = 0;
  int bubble = 0;
  int bubble_worst = 0;
  int full_rate_pops = 0;
  int full_rate_cycles = 0;

  initial o_done = 1'b0;
  initial o_errors = 0;

  function automatic void report_error(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR: [%s] %s", NAME, what);
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int index = 0; index < WIDTH; index += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  // Compare the outputs with the model while reset is high
  task automatic check_outputs();
    if (count !== COUNT_WIDTH'(model.size()))
      report_error($sformatf("count %0d, model holds %0d", count, model.size()));
    if (push_ready !== (model.size() < DEPTH))
      report_error($sformatf("push ready %b with %0d stored", push_ready, model.size()));
    if (pop_valid && model.size() == 0) report_error("pop valid while empty");
    if (pop_valid && pop_data !== model[0])
      report_error($sformatf("pop data %h, expected %h", pop_data, model[0]));
    // The RAM form may lag behind its count while it refills the output queue
    if (!USE_RAM && pop_valid !== (model.size() != 0))
      report_error($sformatf("pop valid %b with %0d stored", pop_valid, model.size()));
    if (model.size() != 0 && !pop_valid) begin
      bubble++;
      if (bubble > bubble_worst) bubble_worst = bubble;
      if (bubble > 1) report_error("stored word not presented within one clock");
    end else begin
      bubble = 0;
    end
    if (model.size() == DEPTH) full_seen++;
  endtask

  // Drive one clock of traffic and apply its transfers to the model
  task automatic traffic(input int push_percent, input int pop_percent);
    logic push_fire;
    logic pop_fire;
    // Hold an offered word until it is taken
    if (!push_waiting) begin
      push_valid = $urandom_range(0, 99) < push_percent;
      push_data  = random_word();
    end
    pop_ready = $urandom_range(0, 99) < pop_percent;
    #1;
    push_fire = push_valid && push_ready;
    pop_fire = pop_valid && pop_ready;
    push_waiting = push_valid && !push_fire;
    if (pop_fire) void'(model.pop_front());
    if (push_fire) model.push_back(push_data);
    transfers += int'(push_fire) + int'(pop_fire);
    if (push_percent == 100 && pop_percent == 100) begin
      full_rate_cycles++;
      full_rate_pops += int'(pop_fire);
    end
  endtask

  // Reset in mid-traffic, then push in the first clock after it
  task automatic reset_now();
    int cycles = $urandom_range(1, 3);
    resets++;
    rst_n = 1'b0;
    repeat (cycles) begin
      push_valid = $urandom_range(0, 1);
      push_data  = random_word();
      pop_ready  = $urandom_range(0, 1);
      #1;
      if (push_ready || pop_valid) report_error("handshake output high during reset");
      @(negedge i_clk);
    end
    model.delete();
    rst_n = 1'b1;
    push_valid = 1'b1;
    push_data = random_word();
    pop_ready = 1'b1;
    #1;
    if (!push_ready) report_error("push refused in the first clock after reset");
    if (pop_valid) report_error("pop valid in the first clock after reset");
    model.push_back(push_data);
    transfers++;
    @(negedge i_clk);
    push_valid   = 1'b0;
    push_waiting = 1'b0;
  endtask

  initial begin
    int push_percent;
    int pop_percent;
    string storage = USE_RAM ? "RAM" : "registers";
    wait (i_start);
    @(negedge i_clk);
    repeat (3) @(negedge i_clk);
    rst_n = 1'b1;
    #1;
    for (int phase = 0; phase < PHASES; phase++) begin
      case (phase % 4)
        0: begin
          push_percent = 100;
          pop_percent  = 100;
        end
        1: begin
          push_percent = 90;
          pop_percent  = 30;
        end
        2: begin
          push_percent = 30;
          pop_percent  = 90;
        end
        default: begin
          push_percent = $urandom_range(10, 100);
          pop_percent  = $urandom_range(10, 100);
        end
      endcase
      for (int step = 0; step < PHASE_CYCLES; step++) begin
        check_outputs();
        if (step == PHASE_CYCLES / 2 && phase % 3 == 1) begin
          reset_now();
          continue;
        end
        traffic(push_percent, pop_percent);
        @(negedge i_clk);
      end
    end
    if (full_seen == 0) report_error("never filled");
    if (full_rate_pops < full_rate_cycles - 8)
      report_error($sformatf("%0d pops in %0d full-rate clocks", full_rate_pops, full_rate_cycles));
    $display("[common_fifo] %s (width %0d, depth %0d, %s): %0d transfers, %0d resets", NAME, WIDTH,
             DEPTH, storage, transfers, resets);
    $display("[common_fifo] %s: full %0d clocks, full-rate %0d/%0d, worst refill gap %0d", NAME,
             full_seen, full_rate_pops, full_rate_cycles, bubble_worst);
    o_done = 1'b1;
  end

endmodule
