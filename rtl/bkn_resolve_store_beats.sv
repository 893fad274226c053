// Store beat queues of one engine half

module bkn_resolve_store_beats
  import bkn_pkg::*;
#(
    parameter  int unsigned BEAT_DEPTH         = 16,
    parameter  int unsigned FIRST_BEATS        = 32,
    localparam int unsigned CREDIT_WIDTH       = $clog2(BEAT_DEPTH + 1),
    localparam int unsigned FIRST_CREDIT_WIDTH = $clog2(FIRST_BEATS + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_take_valid,
    input  logic                          i_take_first,
    input  logic       [             3:0] i_take_beats,
    output logic       [CREDIT_WIDTH-1:0] o_credit,
    output logic [FIRST_CREDIT_WIDTH-1:0] o_first_credit,
    input  logic                          i_push_valid,
    input  logic                          i_push_first,
    output logic                          o_push_ready,
    input  mem_wdata_t                    i_push_data,
    input  logic                          i_pop_first,
    input  logic                          i_pop_ready,
    output logic                          o_pop_valid,
    output mem_wdata_t                    o_pop_data
);

  logic       push_ready;
  logic       first_push_ready;
  logic       beat_valid;
  logic       first_beat_valid;
  logic       beat_pop;
  logic       first_beat_pop;
  mem_wdata_t beat_head;
  mem_wdata_t first_beat_head;

  // Queue first bursts apart, so that they pass older bursts
  bkn_fifo #(
      .WIDTH($bits(mem_wdata_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid && !i_push_first),
      .o_push_ready(push_ready),
      .i_push_data (i_push_data),
      .o_pop_valid (beat_valid),
      .i_pop_ready (beat_pop),
      .o_pop_data  (beat_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Credits taken at burst start bound the queue
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bkn_fifo #(
      .WIDTH($bits(mem_wdata_t)),
      .DEPTH(FIRST_BEATS)
  ) u_first_beats (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid && i_push_first),
      .o_push_ready(first_push_ready),
      .i_push_data (i_push_data),
      .o_pop_valid (first_beat_valid),
      .i_pop_ready (first_beat_pop),
      .o_pop_data  (first_beat_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Credits taken at burst start bound the queue
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_push_ready = i_push_first ? first_push_ready : push_ready;
  assign o_pop_valid = i_pop_first ? first_beat_valid : beat_valid;
  assign o_pop_data = i_pop_first ? first_beat_head : beat_head;
  assign beat_pop = !i_pop_first && beat_valid && i_pop_ready;
  assign first_beat_pop = i_pop_first && first_beat_valid && i_pop_ready;

  // Count the free places of each queue, taken at burst start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_credit <= CREDIT_WIDTH'(BEAT_DEPTH);
      o_first_credit <= FIRST_CREDIT_WIDTH'(FIRST_BEATS);
    end else begin
      o_credit <= o_credit + CREDIT_WIDTH'(beat_pop)
          - ((i_take_valid && !i_take_first) ? CREDIT_WIDTH'(i_take_beats) : '0);
      o_first_credit <= o_first_credit + FIRST_CREDIT_WIDTH'(first_beat_pop)
          - ((i_take_valid && i_take_first) ? FIRST_CREDIT_WIDTH'(i_take_beats) : '0);
    end
  end

`ifdef BKN_ASSERT
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> o_push_ready);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_credit <= CREDIT_WIDTH'(BEAT_DEPTH) && o_first_credit <= FIRST_CREDIT_WIDTH'(FIRST_BEATS));
`endif

endmodule
