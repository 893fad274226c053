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
    input logic             i_prim_valid,

    // Sequence
    output abort_t o_abort,
    output logic   o_aborting,
    output logic   o_abort_done
);

  localparam int unsigned SETTLE_WIDTH = $clog2(SETTLE_CLOCKS + 1);

  typedef enum logic [1:0] {
    ABORT_IDLE,
    ABORT_CANCEL,
    ABORT_CLEAR
  } abort_e;

  abort_e state_r;
  logic [SETTLE_WIDTH-1:0] settle_r;
  logic done_r;
  logic aborting_r;
  logic trigger;
  logic quiet;

  assign trigger = i_abort_write || i_bus_error || i_protocol_error;

  // Quiet once no transfer is open at any port of the block. The order unit counts the quads that
  // the shader array still owes, from the dispatch handshake on.
  assign quiet = i_fetch_quiet && i_mem_quiet && i_order_quiet && !i_prim_valid && (i_quad_valid == '0);

  // Sequence the phases. STATUS.ABORTING has a flop of its own, so that the status read path starts
  // at a register. It rises for a trigger while idle too, and stays up in the clock of the done
  // pulse, because IRQ_STATUS shows ABORT_DONE only from the clock after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ABORT_IDLE;
      settle_r   <= '0;
      done_r     <= 1'b0;
      aborting_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ABORT_IDLE: begin
          settle_r   <= '0;
          aborting_r <= trigger;
          if (trigger && !i_busy) begin
            done_r <= 1'b1;
          end else if (trigger) begin
            state_r <= ABORT_CANCEL;
          end
        end

        // Clear once every quiet term has held for SETTLE_CLOCKS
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
  assign o_aborting = aborting_r;
  assign o_abort_done = done_r;

`ifdef BKN_ASSERT
  // Clear is one clock and follows cancel
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort.clear |=> !o_abort.clear);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort.clear |-> $past(o_abort.cancel));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_abort.cancel && o_abort.clear));

  // The status flop follows the phases, the clock after them and the clock after an idle trigger.
  // Skip the clock after reset, whose past values are those before it.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> o_aborting == (o_abort.cancel || o_abort.clear || $past(
      o_abort.clear
  ) || $past(
      state_r == ABORT_IDLE && trigger
  )));
`endif

endmodule
