// Single-port RAM

module bkn_ram_1rw #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 64,
`ifdef BKN_MACROS
    parameter  bit MACROS     = 1'b1,
`else
    parameter  bit MACROS     = 1'b0,
`endif
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  if (MACROS && (WIDTH * DEPTH > 4096)) begin : g_macros
    // Use the two-port register file macros, which are denser than the single-port SRAMs
    bkn_ram_regfile #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_regfile (
        .i_clk    (i_clk),
        .i_rd_en  (i_en && !i_we),
        .i_rd_addr(i_addr),
        .o_rd_data(o_rdata),
        .i_wr_en  (i_en && i_we),
        .i_wr_addr(i_addr),
        .i_wr_data(i_wdata),
        .i_wr_mask('1)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    // Write, or read with one clock of latency
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          memory[i_addr] <= i_wdata;
        end else begin
          o_rdata <= memory[i_addr];
        end
      end
    end
  end

`ifdef BKN_ASSERT
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("bkn_ram_1rw: address %0d out of range", i_addr);
`endif

endmodule
