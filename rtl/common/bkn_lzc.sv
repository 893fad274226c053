// Leading zero counter

module bkn_lzc #(
    parameter  int WIDTH       = 32,
    localparam int COUNT_WIDTH = $clog2(WIDTH + 1)
) (
    input  logic [      WIDTH-1:0] i_value,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam int LEVELS = COUNT_WIDTH;
  localparam int PADDED = 1 << LEVELS;

  // Append a one so that a zero input counts WIDTH
  logic [PADDED-1:0] padded;
  assign padded = PADDED'({i_value, 1'b1}) << (PADDED - WIDTH - 1);

  // Merge halves level by level
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = PADDED >> level;
    if (level == 0) begin : g_leaf
      /* verilator lint_off UNUSEDSIGNAL */
      logic [NODES-1:0] zero;
      /* verilator lint_on UNUSEDSIGNAL */
      assign zero = ~padded;
    end else begin : g_node
      logic [NODES*level-1:0] count;
      logic [NODES-1:0] upper_zero;
      // Keep no flag at the root, because the padded input is never zero. The level below
      // the root then leaves its lowest flag unread.
      if (level < LEVELS) begin : g_flag
        /* verilator lint_off UNUSEDSIGNAL */
        logic [NODES-1:0] zero;
        /* verilator lint_on UNUSEDSIGNAL */
      end
      for (genvar node = 0; node < NODES; node++) begin : g_merge
        if (level == 1) begin : g_pair
          assign upper_zero[node] = g_level[0].g_leaf.zero[2*node+1];
          assign count[node] = upper_zero[node];
          if (level < LEVELS) begin : g_zero
            assign g_flag.zero[node] = upper_zero[node] & g_level[0].g_leaf.zero[2*node];
          end
        end else begin : g_wide
          localparam int SUB = level - 1;
          logic [SUB-1:0] upper_count;
          logic [SUB-1:0] lower_count;
          assign upper_zero[node] = g_level[SUB].g_node.g_flag.zero[2*node+1];
          assign upper_count = g_level[SUB].g_node.count[(2*node+1)*SUB+:SUB];
          assign lower_count = g_level[SUB].g_node.count[(2*node)*SUB+:SUB];
          assign count[node*level+:level] = upper_zero[node] ? {1'b1, lower_count}
                                                             : {1'b0, upper_count};
          if (level < LEVELS) begin : g_zero
            assign g_flag.zero[node] = upper_zero[node] & g_level[SUB].g_node.g_flag.zero[2*node];
          end
        end
      end
    end
  end

  assign o_count = g_level[LEVELS].g_node.count;

endmodule
