// Tile buffer bank of one lane

module bkn_tile_buffer_bank
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
#(
    parameter  int unsigned DEPTH        = COLOR_BANK_WORDS,
    parameter  int unsigned GROUPS       = 8,
    parameter  int unsigned REGIONS      = MAX_TARGETS,
    parameter  bit          SHARED       = 1'b0,
    localparam int unsigned ADDR_WIDTH   = $clog2(DEPTH),
    localparam int unsigned GROUP_BYTES  = WORD_BYTES / GROUPS,
    localparam int unsigned REGION_WIDTH = (REGIONS > 1) ? $clog2(REGIONS) : 1
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic       [                2:0]              i_slots_log2,
    input  copy_t      [     BANK_SLOTS-1:0]              i_slot_copy,
    input  region_t    [    PASS_COPIES-1:0][REGIONS-1:0] i_region_base,
    input  ram_word_t  [    PASS_COPIES-1:0][REGIONS-1:0] i_pattern,
    input  logic                                          i_clear_valid,
    input  logic       [BANK_SLOT_WIDTH-1:0]              i_clear_slot,
    input  logic                                          i_a_rd_en,
    input  logic       [     ADDR_WIDTH-1:0]              i_a_rd_addr,
    output logic                                          o_a_rd_grant,
    input  logic                                          i_b_rd_en,
    input  logic       [     ADDR_WIDTH-1:0]              i_b_rd_addr,
    output logic                                          o_b_rd_grant,
    output ram_word_t                                     o_rd_data,
    input  logic                                          i_a_wr_en,
    input  logic       [     ADDR_WIDTH-1:0]              i_a_wr_addr,
    input  ram_word_t                                     i_a_wr_data,
    input  word_mask_t                                    i_a_wr_mask,
    input  logic                                          i_b_wr_en,
    input  logic       [     ADDR_WIDTH-1:0]              i_b_wr_addr,
    input  ram_word_t                                     i_b_wr_data,
    input  word_mask_t                                    i_b_wr_mask,
    output logic                                          o_b_wr_grant
);

  typedef struct packed {
    copy_t                   copy;
    logic [REGION_WIDTH-1:0] region;
  } source_t;

  // Slot of a word under the bank's layout
  function automatic logic [BANK_SLOT_WIDTH-1:0] slot_of(logic [ADDR_WIDTH-1:0] addr,
                                                         logic [2:0] slots_log2);
    if (slots_log2 == '0) return '0;
    return BANK_SLOT_WIDTH'(addr >> (ADDR_WIDTH - 32'(slots_log2)));
  endfunction

  // Pass copy and clear region of a word
  function automatic source_t source_of(logic [ADDR_WIDTH-1:0] addr, logic [2:0] slots_log2,
                                        copy_t [BANK_SLOTS-1:0] slot_copy,
                                        region_t [PASS_COPIES-1:0][REGIONS-1:0] region_base);
    source_t                  source;
    logic    [ADDR_WIDTH-1:0] offset;
    source.copy = slot_copy[slot_of(addr, slots_log2)];
    offset = addr & ADDR_WIDTH'((32'd1 << (ADDR_WIDTH - 32'(slots_log2))) - 1);
    source.region = '0;
    for (int region = 1; region < REGIONS; region++) begin
      if (region_t'(offset) >= region_base[source.copy][region])
        source.region = REGION_WIDTH'(region);
    end
    return source;
  endfunction

  // Cleared words read as the clear value until their first write
  logic [     DEPTH-1:0] cleared_r;

  // Arbitrate the read port
  logic                  prefer_b_r;
  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;

  if (SHARED) begin : g_shared
    assign o_a_rd_grant = i_rst_n && i_a_rd_en && (!i_b_rd_en || !prefer_b_r);
    assign o_b_rd_grant = i_rst_n && i_b_rd_en && (!i_a_rd_en || prefer_b_r);
  end else begin : g_priority
    assign o_a_rd_grant = i_rst_n && i_a_rd_en;
    assign o_b_rd_grant = i_rst_n && i_b_rd_en && !i_a_rd_en;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_b_r <= 1'b0;
    end else if (i_a_rd_en && i_b_rd_en) begin
      prefer_b_r <= !prefer_b_r;
    end
  end

  assign rd_en   = i_rst_n && (o_a_rd_grant || o_b_rd_grant);
  assign rd_addr = o_a_rd_grant ? i_a_rd_addr : i_b_rd_addr;

  // Keep the flag of the word read, as of the clock it was read in
  logic      rd_cleared_r;
  source_t   rd_source_r;
  ram_word_t ram_data;

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      rd_cleared_r <= cleared_r[rd_addr];
      rd_source_r  <= source_of(rd_addr, i_slots_log2, i_slot_copy, i_region_base);
    end
  end

  assign o_rd_data = rd_cleared_r ? i_pattern[rd_source_r.copy][rd_source_r.region] : ram_data;

  // Arbitrate the write port
  logic                        wr_en;
  logic       [ADDR_WIDTH-1:0] wr_addr;
  ram_word_t                   wr_data;
  word_mask_t                  wr_mask;
  source_t                     wr_source;
  ram_word_t                   wr_pattern;
  ram_word_t                   ram_wr_data;
  logic       [    GROUPS-1:0] ram_wr_groups;

  assign o_b_wr_grant = i_rst_n && i_b_wr_en && !i_a_wr_en;
  assign wr_en = i_rst_n && (i_a_wr_en || i_b_wr_en);
  assign wr_addr = i_a_wr_en ? i_a_wr_addr : i_b_wr_addr;
  assign wr_data = i_a_wr_en ? i_a_wr_data : i_b_wr_data;
  assign wr_mask = i_a_wr_en ? i_a_wr_mask : i_b_wr_mask;
  assign wr_source = source_of(wr_addr, i_slots_log2, i_slot_copy, i_region_base);
  assign wr_pattern = i_pattern[wr_source.copy][wr_source.region];

  // The first write of a cleared word fills its other bytes with the clear value
  always_comb begin
    for (int index = 0; index < WORD_BYTES; index++) begin
      ram_wr_data[8*index+:8] = (wr_mask[index] || !cleared_r[wr_addr]) ? wr_data[8*index+:8]
          : wr_pattern[8*index+:8];
    end
    for (int group = 0; group < GROUPS; group++) begin
      ram_wr_groups[group] = cleared_r[wr_addr] || wr_mask[GROUP_BYTES*group];
    end
  end

  bkn_tile_buffer_ram #(
      .GROUPS(GROUPS),
      .DEPTH (DEPTH)
  ) u_ram (
      .i_clk      (i_clk),
      .i_rd_en    (rd_en),
      .i_rd_addr  (rd_addr),
      .o_rd_data  (ram_data),
      .i_wr_en    (wr_en),
      .i_wr_addr  (wr_addr),
      .i_wr_data  (ram_wr_data),
      .i_wr_groups(ram_wr_groups)
  );

  // Set the flags of a cleared slot, drop the flag of a written word
  logic [DEPTH-1:0] clear_words;
  logic [DEPTH-1:0] written_word;

  always_comb begin
    logic [DEPTH-1:0] slot_mask;
    slot_mask = '1;
    if (i_slots_log2 != '0) slot_mask = ~({DEPTH{1'b1}} << (DEPTH >> i_slots_log2));
    clear_words = i_clear_valid ? (slot_mask << (32'(i_clear_slot) << (ADDR_WIDTH - 32'(i_slots_log2)))) : '0;
    written_word = wr_en ? (DEPTH'(1) << wr_addr) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cleared_r <= '0;
    end else begin
      cleared_r <= (cleared_r & ~written_word) | clear_words;
    end
  end

`ifdef BKN_ASSERT
  // Masks follow the RAM groups
  for (genvar group = 0; group < GROUPS; group++) begin : g_check
    a_group_mask :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_en |-> (wr_mask[GROUP_BYTES*group+:GROUP_BYTES] == '0)
                  || (wr_mask[GROUP_BYTES*group+:GROUP_BYTES] == '1))
    else $error("bkn_tile_buffer_bank: write mask %h splits a RAM group", wr_mask);
  end

  a_rd_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_a_rd_grant && o_b_rd_grant));

  if (!SHARED) begin : g_priority_check
    a_priority_reader :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_a_rd_en |-> o_a_rd_grant);
  end

  a_clear_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid |-> (32'(i_clear_slot) >> i_slots_log2) == 0);
`endif

endmodule
