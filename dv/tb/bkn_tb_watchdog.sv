// Cycle watchdog

module bkn_tb_watchdog (
    input logic i_clk
);

  import bkn_tb_pkg::*;

  // Limits from +max_cycles and +idle_cycles, or the test's own
  longint unsigned max_cycles = 1_000_000;
  longint unsigned idle_cycles = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;

  initial begin
    longint unsigned value;
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    if ($value$plusargs("idle_cycles=%d", value)) idle_cycles = value;
  end

  function automatic void progress();
    last_progress = cycle;
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (cycle > max_cycles) begin
      fail("watchdog", $sformatf("no end after %0d cycles", max_cycles));
      finish_test();
    end
    if (idle_cycles != 0 && cycle - last_progress > idle_cycles) begin
      fail("watchdog", $sformatf("no progress for %0d cycles", idle_cycles));
      finish_test();
    end
  end

endmodule
