// List writer chunk images

module bkn_list_writer_image
  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;
#(
    parameter int unsigned LINES = 80
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Entry writes, one per lane
    input  logic        [   HIT_LANES-1:0]       i_write_valid,
    input  line_t       [   HIT_LANES-1:0]       i_write_line,
    input  fill_t       [   HIT_LANES-1:0]       i_write_slot,
    input  list_entry_t [   HIT_LANES-1:0]       i_write_entry,
    // Beat reads, one port per manager, data on the next clock
    input  logic        [             1:0]                         i_read_valid,
    input  line_t       [             1:0]                         i_read_line,
    input  logic        [             1:0][                   1:0] i_read_beat,
    output logic        [             1:0][BEAT_ENTRIES-1:0][31:0] o_read_data
);

  // Each lane writes its own set of RAMs, one RAM per word of a beat, so that
  // two lanes and a full-beat read never meet on a port. A bit per slot
  // records which set holds the word. Every RAM is kept twice, one copy per
  // read port, so that both managers write back chunks at once.
  localparam int unsigned WORDS = LINES * CHUNK_BEATS;
  localparam int unsigned ADDR_WIDTH = $clog2(WORDS);

  logic [LINES-1:0][CHUNK_SLOTS-1:0] set_r;
  logic [1:0][HIT_LANES-1:0][BEAT_ENTRIES-1:0][31:0] bank_data;
  logic [1:0][BEAT_ENTRIES-1:0] select_r;

  function automatic logic [ADDR_WIDTH-1:0] word_addr(line_t line, logic [1:0] beat);
    return ADDR_WIDTH'({line, beat});
  endfunction

  // No RAM access while reset is held, when the requesters' state is not yet known
  logic [1:0] read;
  assign read = i_read_valid & {2{i_rst_n}};

  for (genvar p = 0; p < 2; p++) begin : g_port
    for (genvar k = 0; k < HIT_LANES; k++) begin : g_set
      for (genvar j = 0; j < BEAT_ENTRIES; j++) begin : g_bank
        logic write;
        assign write = i_write_valid[k] && i_rst_n && i_write_slot[k][2:0] == 3'(j);
        bkn_ram_1r1w #(
            .WIDTH(32),
            .DEPTH(WORDS)
        ) u_ram (
            .i_clk    (i_clk),
            .i_rd_en  (read[p]),
            .i_rd_addr(word_addr(i_read_line[p], i_read_beat[p])),
            .o_rd_data(bank_data[p][k][j]),
            .i_wr_en  (write),
            .i_wr_addr(word_addr(i_write_line[k], i_write_slot[k][4:3])),
            .i_wr_data(i_write_entry[k])
        );
      end
    end
  end

  // Remember the set of each slot
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < HIT_LANES; k++) begin
      if (i_write_valid[k]) set_r[i_write_line[k]][i_write_slot[k]] <= 1'(k);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      if (i_read_valid[p]) select_r[p] <= set_r[i_read_line[p]][BEAT_ENTRIES*i_read_beat[p]+:BEAT_ENTRIES];
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int j = 0; j < BEAT_ENTRIES; j++) begin
        o_read_data[p][j] = select_r[p][j] ? bank_data[p][1][j] : bank_data[p][0][j];
      end
    end
  end

`ifdef BKN_ASSERT
  // The two lanes never write one slot of one line together
  a_lanes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_valid == 2'b11 |-> i_write_line[0] != i_write_line[1]);

  // Lines and slots stay in range
  for (genvar k = 0; k < HIT_LANES; k++) begin : g_range
    a_line_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid[k] |-> i_write_line[k] < LINE_WIDTH'(LINES));
    a_slot_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid[k] |-> i_write_slot[k] != POINTER_SLOT);
  end
  for (genvar p = 0; p < 2; p++) begin : g_read_range
    a_read_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid[p] |-> i_read_line[p] < LINE_WIDTH'(LINES));
  end
`endif

endmodule
