// Tile list writer properties as concurrent assertions

module formal_list_writer_sva
  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;
#(
    parameter int unsigned WORDS = 6,
    parameter int unsigned POOL_UNITS = 8,
    localparam int unsigned UNIT_BITS = $clog2(POOL_UNITS),
    parameter logic [15:0] HEADER_END = 16'h8200
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    // List check at the completion of the symbolic tile's domain
    input logic                                      i_check,
    input logic                                      i_first_chunk_case,
    input logic                                      i_second_chunk_case,
    input logic                                      i_second,
    input logic       [          6:0]                i_position,
    input logic       [          6:0]                i_tile_hits,
    input logic       [          7:0]                i_position_triangle,
    input logic       [         31:0]                i_head_expected,
    input logic       [         31:0]                i_entry_expected,
    input logic       [    WORDS-1:0][         31:0] i_word,
    input logic       [    WORDS-1:0]                i_written,
    // Pool units handed out
    input logic                                      i_record_out,
    input logic       [UNIT_BITS-1:0]                i_record_unit,
    input logic       [HIT_LANES-1:0]                i_chunk_out,
    input logic       [HIT_LANES-1:0][UNIT_BITS+1:0] i_chunk_given,
    input chunk_t     [HIT_LANES-1:0]                i_chunk_raw,
    input logic       [UNIT_BITS-1:0]                i_sym_unit,
    input logic                                      i_unit_record,
    input logic       [          3:0]                i_unit_chunks,
    // Write channels, one per manager
    input logic       [          1:0]                i_req_take,
    input mem_wreq_t  [          1:0]                i_req,
    input logic       [          1:0]                i_data_take,
    input logic       [          1:0][         15:0] i_beat_addr,
    input mem_wdata_t [          1:0]                i_data,
    input logic       [          1:0]                i_burst_last,
    input logic       [    WORDS-1:0]                i_strobe_whole,
    // Allocator interface of the list writer
    input logic                                      i_pass_start,
    input logic                                      i_alloc_commit,
    input logic                                      i_alloc_ok,
    input logic                                      i_alloc_record_need,
    input logic       [HIT_LANES-1:0]                i_alloc_chunk_need,
    input logic       [RESERVE_WIDTH-1:0]            i_reserve,
    input logic                                      i_alloc_end,
    input logic                                      i_alloc_release,
    input logic                                      i_domain_take,
    input logic       [         31:0]                i_domain_pool_end,
    input logic       [          2:0]                i_bumps_count,
    input logic       [UNIT_BITS-1:0]                i_bump_head
);

  localparam int unsigned HEAD_WORD = 0;
  localparam int unsigned COUNT_WORD = 1;
  localparam int unsigned ENTRY_WORD = 2;
  localparam int unsigned POINTER_WORD = 3;
  localparam int unsigned NEXT_ENTRY_WORD = 4;
  localparam int unsigned ID_WORD = 5;
  localparam logic [15:0] POOL_END = 16'(POOL_UNITS * POOL_UNIT_BYTES);
  localparam logic [15:0] HEADER_BASE = 16'h8000;

  // Check lists only in runs without segment ends, because the wrapper counts hits per pass
`ifndef FORMAL_SEGMENTS
  // The symbolic tile's header counts its hits and points to its first chunk
  p_header_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check |-> i_written[COUNT_WORD] && i_written[HEAD_WORD]);
  p_header_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check |-> i_word[COUNT_WORD] == 32'(i_tile_hits));
  p_header_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check |-> i_word[HEAD_WORD][31] == (i_tile_hits != '0));
  p_pointer_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check && i_second && i_position < i_tile_hits && i_word[HEAD_WORD] == i_head_expected |->
      i_written[POINTER_WORD] && i_word[POINTER_WORD][31]);

  // The entry at the symbolic position names a record of the triangle of that hit
  p_entry_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check && i_first_chunk_case |-> i_written[ENTRY_WORD]);
  p_next_entry_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check && i_second_chunk_case |-> i_written[NEXT_ENTRY_WORD]);
  p_entry_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check && i_first_chunk_case && i_word[ENTRY_WORD] == i_entry_expected |->
      i_written[ID_WORD] && i_word[ID_WORD] == 32'(i_position_triangle));
  p_next_entry_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check && i_second_chunk_case && i_word[NEXT_ENTRY_WORD] == i_entry_expected |->
      i_written[ID_WORD] && i_word[ID_WORD] == 32'(i_position_triangle));
  p_entry_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check && i_first_chunk_case |-> i_word[ENTRY_WORD][31:28] == '0 && i_word[ENTRY_WORD][3:0] < 4'(RECORDS_PER_BLOCK));
`endif

  // No pool unit or chunk is handed out twice before its release
  p_record_unit_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_out && i_record_unit == i_sym_unit |-> !i_unit_record && i_unit_chunks == '0);
  for (genvar k = 0; k < HIT_LANES; k++) begin : g_chunk
    p_chunk_fresh :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_chunk_out[k] && i_chunk_given[k][UNIT_BITS+1:2] == i_sym_unit |-> !i_unit_record && !i_unit_chunks[i_chunk_given[k][1:0]]);
    p_chunk_not_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_chunk_out[k] && i_record_out |-> i_chunk_given[k][UNIT_BITS+1:2] != i_record_unit);
    p_chunk_in_pool :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chunk_out[k] |-> i_chunk_raw[k] < chunk_t'(4 * POOL_UNITS));
  end
  p_chunks_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chunk_out == 2'b11 |-> i_chunk_given[0] != i_chunk_given[1]);

  // Writes land in handed-out units of the pool or in the header areas, on their manager's channel, in whole words
  for (genvar m = 0; m < 2; m++) begin : g_write
    p_write_in_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_data_take[m] && i_beat_addr[m] < POOL_END && i_beat_addr[m][9+UNIT_BITS-1:9] == i_sym_unit |->
        i_unit_record || i_unit_chunks[i_beat_addr[m][8:7]]);
    p_write_region :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_data_take[m] |-> i_beat_addr[m] < POOL_END || (i_beat_addr[m] >= HEADER_BASE && i_beat_addr[m] < HEADER_END));
    p_write_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_take[m] |-> i_req[m].addr[8] == 1'(m));
    p_data_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_take[m] |-> i_data[m].last == i_burst_last[m]);
  end
  p_strobe_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_strobe_whole == '1);

  // The list writer keeps the allocator's interface rules
  p_alloc_end_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_end |-> !i_alloc_commit && !i_pass_start);
  p_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_commit && (i_record_out || i_chunk_out != '0) |-> i_alloc_ok);
  p_alloc_record_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_record_need |-> i_alloc_commit);
  p_alloc_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_commit |-> RESERVE_WIDTH'(i_alloc_record_need) + RESERVE_WIDTH'(i_alloc_chunk_need[0]) +
      RESERVE_WIDTH'(i_alloc_chunk_need[1]) <= i_reserve);
  p_alloc_start_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_start |-> !i_alloc_commit && !i_alloc_release);
  p_domain_end_bump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_domain_take |-> i_bumps_count != '0 && UNIT_BITS'(i_domain_pool_end) == i_bump_head &&
      i_domain_pool_end < 32'(POOL_UNITS));

endmodule

bind formal_list_writer formal_list_writer_sva #(
    .WORDS     (WORDS),
    .POOL_UNITS(POOL_UNITS),
    .HEADER_END(HEADER_BASE + 16'(2 * STRIP_STRIDE))
) u_sva (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_check            (check),
    .i_first_chunk_case (first_chunk_case),
    .i_second_chunk_case(second_chunk_case),
    .i_second           (i_sym_second),
    .i_position         (position),
    .i_tile_hits        (tile_hits_r),
    .i_position_triangle(position_triangle_r),
    .i_head_expected    (head_expected),
    .i_entry_expected   (entry_expected),
    .i_word             (word_r),
    .i_written          (written_r),
    .i_record_out       (record_out),
    .i_record_unit      (record_unit),
    .i_chunk_out        (chunk_out),
    .i_chunk_given      (chunk_given),
    .i_chunk_raw        (chunk_raw),
    .i_sym_unit         (i_sym_unit),
    .i_unit_record      (unit_record_r),
    .i_unit_chunks      (unit_chunks_r),
    .i_req_take         (req_take),
    .i_req              (req),
    .i_data_take        (data_take),
    .i_beat_addr        (beat_addr),
    .i_data             (data),
    .i_burst_last       (burst_last),
    .i_strobe_whole     (word_strobe_whole),
    .i_pass_start       (pass_start),
    .i_alloc_commit     (alloc_commit),
    .i_alloc_ok         (u_lw.u_alloc.o_ok),
    .i_alloc_record_need(u_lw.u_alloc.i_record_need),
    .i_alloc_chunk_need (u_lw.u_alloc.i_chunk_need),
    .i_reserve          (u_lw.reserve_r),
    .i_alloc_end        (alloc_end),
    .i_alloc_release    (u_lw.u_alloc.i_release_valid),
    .i_domain_take      (domain_take),
    .i_domain_pool_end  (domain.pool_end),
    .i_bumps_count      (bumps_count_r),
    .i_bump_head        (bumps_r[0])
);
