// Two-port RAM, one read and one write port

module bkn_ram_1r1w #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 64,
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

  logic [WIDTH-1:0] memory[DEPTH];

  // Read before write, so a read of the address being written returns the old word
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      o_rd_data <= memory[i_rd_addr];
    end
    if (i_wr_en) begin
      memory[i_wr_addr] <= i_wr_data;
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
