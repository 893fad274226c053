// Abort phase register

module bkn_abort_stage (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_cancel,
    input  logic i_clear,
    output logic o_cancel,
    output logic o_clear
);

  logic cancel_r;
  logic clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_r <= 1'b0;
      clear_r  <= 1'b0;
    end else begin
      cancel_r <= i_cancel;
      clear_r  <= i_clear;
    end
  end

  assign o_cancel = cancel_r;
  assign o_clear  = clear_r;

`ifdef BKN_ASSERT
  // Clear is a single clock
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear |=> !o_clear);
`endif

endmodule
