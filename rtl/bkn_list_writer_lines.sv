// List writer line pool

module bkn_list_writer_lines
  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;
#(
    parameter int unsigned LINES   = 80,
    parameter int unsigned RETURNS = 5
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Spare lines, one per lane, taken by the update stage
    input  logic  [HIT_LANES-1:0] i_take,
    output logic  [HIT_LANES-1:0] o_spare_valid,
    output line_t [HIT_LANES-1:0] o_spare,
    // Lines given back
    input  logic  [  RETURNS-1:0] i_return_valid,
    input  line_t [  RETURNS-1:0] i_return
);

  logic [LINES-1:0] free_r;
  logic [HIT_LANES-1:0] spare_valid_r;
  line_t [HIT_LANES-1:0] spare_r;
  logic [LINE_WIDTH:0] first, last;

  function automatic logic [LINE_WIDTH:0] first_line(logic [LINES-1:0] vec);
    for (int i = 0; i < LINES; i++) if (vec[i]) return {1'b1, LINE_WIDTH'(i)};
    return '0;
  endfunction

  function automatic logic [LINE_WIDTH:0] last_line(logic [LINES-1:0] vec);
    for (int i = LINES - 1; i >= 0; i--) if (vec[i]) return {1'b1, LINE_WIDTH'(i)};
    return '0;
  endfunction

  // Pick two free lines at once, from both ends of the pool
  assign first = first_line(free_r);
  assign last  = last_line(free_r);

  // Refill each spare taken or empty, and take back returned lines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r        <= '1;
      spare_valid_r <= '0;
    end else begin
      logic [LINES-1:0] free_next;
      logic [LINE_WIDTH:0] give;
      free_next = free_r;
      give      = first;
      for (int k = 0; k < HIT_LANES; k++) begin
        if (!spare_valid_r[k] || i_take[k]) begin
          spare_valid_r[k] <= give[LINE_WIDTH];
          spare_r[k]       <= give[LINE_WIDTH-1:0];
          if (give[LINE_WIDTH]) free_next[give[LINE_WIDTH-1:0]] = 1'b0;
          give = (last[LINE_WIDTH-1:0] != first[LINE_WIDTH-1:0]) ? last : '0;
        end
      end
      for (int r = 0; r < RETURNS; r++) begin
        if (i_return_valid[r]) free_next[i_return[r]] = 1'b1;
      end
      free_r <= free_next;
    end
  end

  assign o_spare_valid = spare_valid_r;
  assign o_spare       = spare_r;

`ifdef BKN_ASSERT
  // A spare is never also free, and the two spares differ
  for (genvar k = 0; k < HIT_LANES; k++) begin : g_spare
    a_spare_not_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spare_valid_r[k] |-> !free_r[spare_r[k]]);
    a_take_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take[k] |-> spare_valid_r[k]);
  end
  a_spares_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    spare_valid_r == 2'b11 |-> spare_r[0] != spare_r[1]);

  // Only a line in use comes back, and never twice in one clock
  for (genvar r = 0; r < RETURNS; r++) begin : g_return
    a_return_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_return_valid[r] |-> !free_r[i_return[r]] && i_return[r] < LINE_WIDTH'(LINES));
    for (genvar q = r + 1; q < RETURNS; q++) begin : g_other
      a_return_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_return_valid[r] && i_return_valid[q] |-> i_return[r] != i_return[q]);
    end
  end
`endif

endmodule
