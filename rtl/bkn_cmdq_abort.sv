// Abort sequencer

module bkn_cmdq_abort
  import bkn_pkg::*;
#(
    parameter int unsigned SETTLE_CLOCKS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Triggers
    input logic i_abort_write,
    input logic i_bus_error,
    input logic i_protocol_error,
    input logic i_busy,

    // Quiet terms
    input logic             i_fetch_quiet,
    input logic             i_mem_quiet,
    input logic             i_order_quiet,
    input logic [LANES-1:0] i_quad_valid,
    input logic [LANES-1:0] i_quad_ready,
    input logic             i_prim_valid,
    input logic [LANES-1:0] i_retire_valid,

    // Sequence
    output abort_t o_abort,
    output logic   o_abort_done
);

  localparam int unsigned FLIGHT_WIDTH = $clog2(TAGS_PER_LANE + 1);
  localparam int unsigned SETTLE_WIDTH = $clog2(SETTLE_CLOCKS + 1);

  typedef logic [FLIGHT_WIDTH-1:0] flight_t;

  typedef enum logic [1:0] {
    ABORT_IDLE,
    ABORT_CANCEL,
    ABORT_CLEAR
  } abort_e;

  abort_e state_r;
  logic [SETTLE_WIDTH-1:0] settle_r;
  logic done_r;
  flight_t [LANES-1:0] flight_r;
  logic trigger;
  logic quiet;

  assign trigger = i_abort_write || i_bus_error || i_protocol_error;

  // Count quads in the shader array per lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        flight_r[lane] <= flight_r[lane] + flight_t'(i_quad_valid[lane] && i_quad_ready[lane])
            - flight_t'(i_retire_valid[lane]);
      end
    end
  end

  // Quiet once no transfer is open at any port of the block
  always_comb begin
    quiet = i_fetch_quiet && i_mem_quiet && i_order_quiet && !i_prim_valid && (i_quad_valid == '0);
    for (int lane = 0; lane < LANES; lane++) begin
      quiet = quiet && (flight_r[lane] == '0);
    end
  end

  // Sequence the phases
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ABORT_IDLE;
      settle_r <= '0;
      done_r   <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ABORT_IDLE: begin
          settle_r <= '0;
          if (trigger && !i_busy) done_r <= 1'b1;
          else if (trigger) state_r <= ABORT_CANCEL;
        end

        // A quad still inside dispatch leaves within a few clocks of the last retire, so
        // the port must stay quiet for SETTLE_CLOCKS before the units are cleared.
        ABORT_CANCEL: begin
          if (!quiet) settle_r <= '0;
          else if (settle_r != SETTLE_WIDTH'(SETTLE_CLOCKS)) settle_r <= settle_r + 1'b1;
          else state_r <= ABORT_CLEAR;
        end

        default: begin
          done_r  <= 1'b1;
          state_r <= ABORT_IDLE;
        end
      endcase
    end
  end

  assign o_abort.cancel = (state_r == ABORT_CANCEL);
  assign o_abort.clear = (state_r == ABORT_CLEAR);
  assign o_abort_done = done_r;

`ifdef BKN_ASSERT
  // Retires never outnumber dispatches
  for (genvar lane = 0; lane < LANES; lane++) begin : g_assert_lane
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid[lane] |-> (flight_r[lane] != '0) || (i_quad_valid[lane] && i_quad_ready[lane]));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flight_r[lane] <= flight_t'(TAGS_PER_LANE));
  end

  // Clear is one clock and follows cancel
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort.clear |=> !o_abort.clear);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort.clear |-> $past(o_abort.cancel));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_abort.cancel && o_abort.clear));
`endif

endmodule
