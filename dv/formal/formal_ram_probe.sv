// RAM contents for proof invariants

module formal_ram_probe #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input logic [WIDTH-1:0] i_memory[DEPTH]
);

  // Show every word as a packed array, which hierarchical references can read
  logic [DEPTH-1:0][WIDTH-1:0] words;

  for (genvar index = 0; index < DEPTH; index++) begin : g_word
    assign words[index] = i_memory[index];
  end

endmodule

bind bkn_ram_1r1w formal_ram_probe #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_probe (.i_memory(memory));
