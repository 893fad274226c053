// One arbiter against a reference model

`timescale 1ns / 1ps

module tb_arb_bench #(
    parameter int    N          = 4,
    parameter bit    AGED       = 1'b0,
    parameter int    PRIO_WIDTH = 2,
    parameter int    AGE_WIDTH  = 3,
    parameter int    AGE_LIMIT  = 4,
    parameter string NAME       = "arb"
) (
    input  logic i_clk,
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);

  localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;
  localparam int PHASES = 10;
  localparam int PHASE_CYCLES = 1000;
  // Worst-case wait, in grants to other requesters
  localparam int BOUND = AGED ? AGE_LIMIT + N - 1 : N - 1;

  logic rst_n = 1'b0;
  logic [N-1:0] req = '0;
  logic [N-1:0][PRIO_WIDTH-1:0] prio = '0;
  logic accept = 1'b0;
  logic [N-1:0] grant;
  logic [INDEX_WIDTH-1:0] grant_index;

  if (AGED) begin : g_aged
    bkn_arb_age #(
        .N         (N),
        .PRIO_WIDTH(PRIO_WIDTH),
        .AGE_WIDTH (AGE_WIDTH),
        .AGE_LIMIT (AGE_LIMIT)
    ) u_arb (
        .i_clk        (i_clk),
        .i_rst_n      (rst_n),
        .i_req        (req),
        .i_prio       (prio),
        .i_accept     (accept),
        .o_grant      (grant),
        .o_grant_index(grant_index)
    );
  end else begin : g_round_robin
    bkn_arb_rr #(
        .N(N)
    ) u_arb (
        .i_clk        (i_clk),
        .i_rst_n      (rst_n),
        .i_req        (req),
        .i_accept     (accept),
        .o_grant      (grant),
        .o_grant_index(grant_index)
    );
  end

  int pointer = 0;
  int age[N];
  int waited[N];
  int worst_wait = 0;
  int grants[N];
  int accepted = 0;
  int resets = 0;

  initial o_done = 1'b0;
  initial o_errors = 0;

  function automatic void report_error(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR: [%s] %s", NAME, what);
  endfunction

  // Aged requesters all share one level above every priority
  function automatic int promoted_level(int index);
    if (!AGED) return 0;
    if (age[index] >= AGE_LIMIT) return 1 << PRIO_WIDTH;
    return int'(prio[index]);
  endfunction

  // Reference choice: highest level, then the first at or after the pointer
  function automatic int expected_grant();
    int top = -1;
    int level;
    for (int index = 0; index < N; index++) begin
      level = promoted_level(index);
      if (req[index] && level > top) top = level;
    end
    for (int step = 0; step < N; step++) begin
      int index = (pointer + step) % N;
      level = promoted_level(index);
      if (req[index] && level == top) return index;
    end
    return -1;
  endfunction

  task automatic clear_model();
    pointer = 0;
    for (int index = 0; index < N; index++) begin
      age[index] = 0;
      waited[index] = 0;
    end
  endtask

  // Drive one clock: new requests, the check, the accept and the model update
  task automatic step(input int load, input bit starve);
    int chosen;
    for (int index = 0; index < N; index++) begin
      if (!req[index] && $urandom_range(0, 99) < load) begin
        req[index] = 1'b1;
        prio[index] = starve ? ((index == 0) ? '0 : '1) : PRIO_WIDTH'($urandom);
        waited[index] = 0;
      end
    end
    #1;
    chosen = expected_grant();
    if (chosen < 0 && grant !== '0) report_error($sformatf("grant %b without requests", grant));
    if (chosen >= 0 && (grant !== N'(1) << chosen || grant_index !== INDEX_WIDTH'(chosen)))
      report_error($sformatf(
                   "grant %b index %0d, expected %0d (requests %b)", grant, grant_index, chosen, req
                   ));
    accept = (chosen >= 0) && ($urandom_range(0, 99) < 80);
    if (accept) begin
      accepted++;
      grants[chosen]++;
      for (int index = 0; index < N; index++) begin
        if (index != chosen && req[index]) begin
          waited[index]++;
          if (waited[index] > worst_wait) worst_wait = waited[index];
          if (waited[index] > BOUND)
            report_error($sformatf(
                         "requester %0d waited %0d grants, bound %0d", index, waited[index], BOUND
                         ));
          if (age[index] < AGE_LIMIT) age[index]++;
        end
      end
      age[chosen] = 0;
      waited[chosen] = 0;
      pointer = (chosen + 1) % N;
    end
    for (int index = 0; index < N; index++) if (!req[index]) age[index] = 0;
    @(negedge i_clk);
    // The accepted requester drops its request after the clock edge
    if (accept) req[chosen] = 1'b0;
    accept = 1'b0;
  endtask

  task automatic reset_now();
    resets++;
    rst_n = 1'b0;
    repeat ($urandom_range(
        1, 3
    )) begin
      req = N'($urandom);
      #1;
      if (grant !== '0) report_error("grant during reset");
      @(negedge i_clk);
    end
    clear_model();
    rst_n = 1'b1;
  endtask

  initial begin
    int load;
    bit starve;
    clear_model();
    foreach (grants[index]) grants[index] = 0;
    wait (i_start);
    repeat (3) @(negedge i_clk);
    rst_n = 1'b1;
    for (int phase = 0; phase < PHASES; phase++) begin
      load   = (phase % 2 == 0) ? 100 : $urandom_range(10, 90);
      starve = AGED && (phase % 3 == 0);
      for (int cycle_index = 0; cycle_index < PHASE_CYCLES; cycle_index++) begin
        if (cycle_index == PHASE_CYCLES / 2 && phase % 4 == 3) begin
          reset_now();
          continue;
        end
        step(load, starve);
      end
    end
    $display(
        "[common_arb] %s: %0d accepted grants, %0d resets, worst wait %0d of bound %0d, %0d errors",
        NAME, accepted, resets, worst_wait, BOUND, o_errors);
    o_done = 1'b1;
  end

endmodule
