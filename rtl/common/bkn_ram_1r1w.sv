// Two-port RAM, one read and one write port

module bkn_ram_1r1w #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 64,
    // The layout flow defines BKN_MACROS. Simulation and Yosys elaboration keep flops.
`ifdef BKN_MACROS
    parameter  bit MACROS     = 1'b1,
`else
    parameter  bit MACROS     = 1'b0,
`endif
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data
);

  // Arrays of up to 4096 bits stay in flops
  localparam bit MAPPED = MACROS && (WIDTH * DEPTH > 4096);

  logic [WIDTH-1:0] memory[DEPTH];

  if (MAPPED) begin : g_macros
    bkn_ram_regfile #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_regfile (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(o_rd_data),
        .i_wr_en  (i_wr_en),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(i_wr_data),
        .i_wr_mask('1)
    );
  end else begin : g_flops
    // Read before write, so a read of the address being written returns the old word
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        o_rd_data <= memory[i_rd_addr];
      end
      if (i_wr_en) begin
        memory[i_wr_addr] <= i_wr_data;
      end
    end
  end

`ifdef BKN_ASSERT
  a_read_range :
  assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH))
  else $error("bkn_ram_1r1w: read address %0d out of range", i_rd_addr);

  a_write_range :
  assert property (@(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH))
  else $error("bkn_ram_1r1w: write address %0d out of range", i_wr_addr);
`endif

endmodule
