// Two-port RAM with group write enables

module bkn_ram_1r1w_mask #(
    parameter  int WIDTH       = 256,
    parameter  int DEPTH       = 512,
    parameter  int GROUPS      = 8,
`ifdef BKN_MACROS
    parameter  bit MACROS      = 1'b1,
`else
    parameter  bit MACROS      = 1'b0,
`endif
    localparam int GROUP_WIDTH = WIDTH / GROUPS,
    localparam int ADDR_WIDTH  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    input  logic [    GROUPS-1:0] i_wr_groups
);

  if (GROUP_WIDTH * GROUPS != WIDTH) begin : g_width_check
    $error("bkn_ram_1r1w_mask: WIDTH must be a multiple of GROUPS");
  end

  if (MACROS && (WIDTH * DEPTH > 4096)) begin : g_macros
    // Widen each group enable to a bit mask
    logic [WIDTH-1:0] write_mask;

    for (genvar group = 0; group < GROUPS; group++) begin : g_mask
      assign write_mask[GROUP_WIDTH*group+:GROUP_WIDTH] = {GROUP_WIDTH{i_wr_groups[group]}};
    end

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
        .i_wr_mask(write_mask)
    );
  end else begin : g_groups
    // Keep one flop array per group, because the flop RAM has no write mask
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      bkn_ram_1r1w #(
          .WIDTH (GROUP_WIDTH),
          .DEPTH (DEPTH),
          .MACROS(1'b0)
      ) u_ram (
          .i_clk    (i_clk),
          .i_rd_en  (i_rd_en),
          .i_rd_addr(i_rd_addr),
          .o_rd_data(o_rd_data[GROUP_WIDTH*group+:GROUP_WIDTH]),
          .i_wr_en  (i_wr_en && i_wr_groups[group]),
          .i_wr_addr(i_wr_addr),
          .i_wr_data(i_wr_data[GROUP_WIDTH*group+:GROUP_WIDTH])
      );
    end
  end

endmodule
