// Handshake outputs around reset

module bkn_tb_reset_check
  import bkn_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_pready,
    input logic             i_irq,
    input logic             i_tri_tready,
    input logic [      1:0] i_awvalid,
    input logic [      1:0] i_wvalid,
    input logic [      1:0] i_bready,
    input logic [      1:0] i_arvalid,
    input logic [      1:0] i_rready,
    input logic [LANES-1:0] i_quad_valid,
    input logic             i_prim_valid
);

  import bkn_tb_pkg::*;

  // Reset seen at the last two edges; nothing is checked before the first reset
  bit started = 0;
  bit reset_1 = 0;
  bit reset_2 = 0;

  // Figures, so that a test can tell the checks ran
  int unsigned reset_cycles_checked = 0;
  int unsigned first_cycles_checked = 0;

  // A cycle after an edge that sampled reset must show every handshake output low
  always @(posedge i_clk) begin
    if (!started) begin
      // Wait for the first reset
    end else if (reset_1) begin
      reset_cycles_checked++;
      if (i_pready || i_tri_tready || i_irq || (|i_awvalid) || (|i_wvalid) || (|i_bready) ||
          (|i_arvalid) || (|i_rready) || (|i_quad_valid) || i_prim_valid)
        fail("reset", $sformatf(
             {
               "output high during reset: pready %b tready %b irq %b awvalid %b wvalid %b",
               " bready %b arvalid %b rready %b quad_valid %b prim_valid %b"
             },
             i_pready,
             i_tri_tready,
             i_irq,
             i_awvalid,
             i_wvalid,
             i_bready,
             i_arvalid,
             i_rready,
             i_quad_valid,
             i_prim_valid
             ));
    end else begin
      if (!i_pready || i_bready != 2'b11 || i_rready != 2'b11)
        fail("reset", $sformatf(
             "outside reset pready %b bready %b rready %b, all must be high",
             i_pready,
             i_bready,
             i_rready
             ));
      // No pass can be open to the stream before a descriptor has been read
      if (reset_2) begin
        first_cycles_checked++;
        if (i_tri_tready) fail("reset", "TREADY high in the first cycle after reset");
      end
    end
    reset_2 = reset_1;
    reset_1 = !i_rst_n;
    if (!i_rst_n) started = 1;
  end

endmodule
