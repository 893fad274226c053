// Tile buffer bank of one lane

module bkn_tile_buffer_bank
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
#(
    parameter  int unsigned DEPTH        = COLOR_BANK_WORDS,
    parameter  int unsigned GROUPS       = 8,
    parameter  int unsigned REGIONS      = MAX_TARGETS,
    parameter  bit          MIRROR       = 1'b0,
    parameter  int unsigned PARTS        = BANK_SLOTS,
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
    input  logic                                          i_c_rd_en,
    input  logic       [     ADDR_WIDTH-1:0]              i_c_rd_addr,
    output logic                                          o_c_rd_grant,
    output ram_word_t                                     o_a_rd_data,
    output ram_word_t                                     o_b_rd_data,
    output ram_word_t                                     o_c_rd_data,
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

  // Split the bank into one RAM per smallest slot, so that a slot being stored or loaded never
  // shares a RAM port with a slot that is rendering
  localparam int unsigned PART_BITS = (PARTS > 1) ? $clog2(PARTS) : 1;
  localparam int unsigned LOCAL_WIDTH = ADDR_WIDTH - $clog2(PARTS);
  localparam int unsigned PART_DEPTH = DEPTH / PARTS;

  localparam int unsigned PART_LOW = (PARTS > 1) ? LOCAL_WIDTH : 0;

  typedef logic [PART_BITS-1:0] part_t;

  // Spread the words of a slot of two or more parts over pairs of parts. The lowest part bit
  // becomes w[0] xor w[1] of the word, and the word index keeps that part bit in place of w[0],
  // so the neighbouring words of a store step lie in different parts. The mapping changes with
  // the bank's layout, which is taken only while every slot of the bank is free.
  logic interleave;

  assign interleave = (PARTS > 1) && (32'(i_slots_log2) < $clog2(PARTS));

  /* verilator lint_off UNUSEDSIGNAL */
  // Each half of an address is used by one of the two helpers
  function automatic part_t part_of(logic [ADDR_WIDTH-1:0] addr, logic spread);
    part_t part;
    part = (PARTS > 1) ? part_t'(addr >> LOCAL_WIDTH) : '0;
    if (spread) part[0] = addr[0] ^ addr[1];
    return part;
  endfunction

  function automatic logic [LOCAL_WIDTH-1:0] local_of(logic [ADDR_WIDTH-1:0] addr, logic spread);
    logic [LOCAL_WIDTH-1:0] word;
    word = addr[LOCAL_WIDTH-1:0];
    if (spread) word[0] = addr[PART_LOW];
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
  logic [DEPTH-1:0] cleared_r;

  // Grant the read ports: retire reads always, store reads where retire leaves the part free
  logic   rd_conflict;
  logic   c_conflict;
  part_t  a_rd_part;
  part_t  b_rd_part;
  part_t  c_rd_part;

  assign a_rd_part = part_of(i_a_rd_addr, interleave);
  assign b_rd_part = part_of(i_b_rd_addr, interleave);
  assign c_rd_part = part_of(i_c_rd_addr, interleave);
  assign rd_conflict = !MIRROR && i_a_rd_en && i_b_rd_en && (a_rd_part == b_rd_part);
  assign o_a_rd_grant = i_rst_n && i_a_rd_en;
  assign o_b_rd_grant = i_rst_n && i_b_rd_en && !rd_conflict;

  // Grant the second store read in a part that neither other reader asks for. A mirrored bank
  // has no second store port.
  assign c_conflict = MIRROR || (i_a_rd_en && (a_rd_part == c_rd_part))
      || (i_b_rd_en && (b_rd_part == c_rd_part));
  assign o_c_rd_grant = i_rst_n && i_c_rd_en && !c_conflict;

  // Keep the flag, source and part of each word read, as of the clock it was read in
  logic                 a_cleared_r;
  logic                 b_cleared_r;
  logic                 c_cleared_r;
  source_t              a_source_r;
  source_t              b_source_r;
  source_t              c_source_r;
  part_t                a_part_r;
  part_t                b_part_r;
  part_t                c_part_r;
  ram_word_t [PARTS-1:0] part_data;
  ram_word_t [PARTS-1:0] b_part_data;

  always_ff @(posedge i_clk) begin
    if (o_a_rd_grant) begin
      a_cleared_r <= cleared_r[i_a_rd_addr];
      a_source_r  <= source_of(i_a_rd_addr, i_slots_log2, i_slot_copy, i_region_base);
      a_part_r    <= a_rd_part;
    end
    if (o_b_rd_grant) begin
      b_cleared_r <= cleared_r[i_b_rd_addr];
      b_source_r  <= source_of(i_b_rd_addr, i_slots_log2, i_slot_copy, i_region_base);
      b_part_r    <= b_rd_part;
    end
    if (o_c_rd_grant) begin
      c_cleared_r <= cleared_r[i_c_rd_addr];
      c_source_r  <= source_of(i_c_rd_addr, i_slots_log2, i_slot_copy, i_region_base);
      c_part_r    <= c_rd_part;
    end
  end

  assign o_a_rd_data = a_cleared_r ? i_pattern[a_source_r.copy][a_source_r.region] : part_data[a_part_r];
  assign o_b_rd_data = b_cleared_r ? i_pattern[b_source_r.copy][b_source_r.region] : b_part_data[b_part_r];
  assign o_c_rd_data = c_cleared_r ? i_pattern[c_source_r.copy][c_source_r.region] : part_data[c_part_r];

  // Arbitrate the write port of each part
  logic                    wr_conflict;
  part_t                   a_wr_part;
  part_t                   b_wr_part;
  logic                    a_write;
  logic                    b_write;
  ram_word_t               a_wr_data;
  ram_word_t               b_wr_data;
  logic       [GROUPS-1:0] a_wr_groups;
  logic       [GROUPS-1:0] b_wr_groups;

  assign a_wr_part = part_of(i_a_wr_addr, interleave);
  assign b_wr_part = part_of(i_b_wr_addr, interleave);
  assign wr_conflict = i_a_wr_en && i_b_wr_en && (a_wr_part == b_wr_part);
  assign o_b_wr_grant = i_rst_n && i_b_wr_en && !wr_conflict;
  assign a_write = i_rst_n && i_a_wr_en;
  assign b_write = o_b_wr_grant;

  // The first write of a cleared word fills its other bytes with the clear value
  function automatic ram_word_t fill_word(ram_word_t data, word_mask_t mask, logic cleared,
                                          ram_word_t pattern);
    ram_word_t word;
    for (int index = 0; index < WORD_BYTES; index++) begin
      word[8*index+:8] = (mask[index] || !cleared) ? data[8*index+:8] : pattern[8*index+:8];
    end
    return word;
  endfunction

  function automatic logic [GROUPS-1:0] groups_of(word_mask_t mask, logic cleared);
    logic [GROUPS-1:0] groups;
    for (int group = 0; group < GROUPS; group++) begin
      groups[group] = cleared || mask[GROUP_BYTES*group];
    end
    return groups;
  endfunction

  always_comb begin
    source_t a_source;
    source_t b_source;
    a_source = source_of(i_a_wr_addr, i_slots_log2, i_slot_copy, i_region_base);
    b_source = source_of(i_b_wr_addr, i_slots_log2, i_slot_copy, i_region_base);
    a_wr_data = fill_word(i_a_wr_data, i_a_wr_mask, cleared_r[i_a_wr_addr],
                          i_pattern[a_source.copy][a_source.region]);
    b_wr_data = fill_word(i_b_wr_data, i_b_wr_mask, cleared_r[i_b_wr_addr],
                          i_pattern[b_source.copy][b_source.region]);
    a_wr_groups = groups_of(i_a_wr_mask, cleared_r[i_a_wr_addr]);
    b_wr_groups = groups_of(i_b_wr_mask, cleared_r[i_b_wr_addr]);
  end

  // One RAM per part
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    logic rd_a;
    logic rd_b;
    logic rd_c;
    logic wr_a;
    logic wr_b;
    logic [LOCAL_WIDTH-1:0] rd_addr;
    logic [LOCAL_WIDTH-1:0] wr_addr;

    assign rd_a = o_a_rd_grant && (a_rd_part == part_t'(part));
    assign rd_b = o_b_rd_grant && (b_rd_part == part_t'(part));
    assign rd_c = o_c_rd_grant && (c_rd_part == part_t'(part));
    assign wr_a = a_write && (a_wr_part == part_t'(part));
    assign wr_b = b_write && (b_wr_part == part_t'(part));

    // Pick the reader and writer of the part
    always_comb begin
      if (rd_a) rd_addr = local_of(i_a_rd_addr, interleave);
      else if (rd_c) rd_addr = local_of(i_c_rd_addr, interleave);
      else rd_addr = local_of(i_b_rd_addr, interleave);
      wr_addr = wr_a ? local_of(i_a_wr_addr, interleave) : local_of(i_b_wr_addr, interleave);
    end

    bkn_tile_buffer_ram #(
        .GROUPS(GROUPS),
        .DEPTH (PART_DEPTH)
    ) u_ram (
        .i_clk      (i_clk),
        .i_rd_en    (rd_a || rd_c || (!MIRROR && rd_b)),
        .i_rd_addr  (rd_addr),
        .o_rd_data  (part_data[part]),
        .i_wr_en    (wr_a || wr_b),
        .i_wr_addr  (wr_addr),
        .i_wr_data  (wr_a ? a_wr_data : b_wr_data),
        .i_wr_groups(wr_a ? a_wr_groups : b_wr_groups)
    );

    // Give store reads a copy of their own that takes every write, so that they never wait
    // for the depth tests. A late test cannot wait, and retiring quads could hold off a
    // shared port without bound.
    if (MIRROR) begin : g_mirror
      bkn_tile_buffer_ram #(
          .GROUPS(GROUPS),
          .DEPTH (PART_DEPTH)
      ) u_mirror (
          .i_clk      (i_clk),
          .i_rd_en    (rd_b),
          .i_rd_addr  (local_of(i_b_rd_addr, interleave)),
          .o_rd_data  (b_part_data[part]),
          .i_wr_en    (wr_a || wr_b),
          .i_wr_addr  (wr_addr),
          .i_wr_data  (wr_a ? a_wr_data : b_wr_data),
          .i_wr_groups(wr_a ? a_wr_groups : b_wr_groups)
      );
    end else begin : g_single
      assign b_part_data[part] = part_data[part];
    end
  end

  // Set the flags of a cleared slot, drop the flags of written words
  logic [DEPTH-1:0] clear_words;
  logic [DEPTH-1:0] written_words;

  always_comb begin
    logic [DEPTH-1:0] slot_mask;
    slot_mask = '1;
    if (i_slots_log2 != '0) slot_mask = ~({DEPTH{1'b1}} << (DEPTH >> i_slots_log2));
    clear_words = i_clear_valid ? (slot_mask << (32'(i_clear_slot) << (ADDR_WIDTH - 32'(i_slots_log2)))) : '0;
    written_words = '0;
    if (a_write) written_words = written_words | (DEPTH'(1) << i_a_wr_addr);
    if (b_write) written_words = written_words | (DEPTH'(1) << i_b_wr_addr);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cleared_r <= '0;
    end else begin
      cleared_r <= (cleared_r & ~written_words) | clear_words;
    end
  end

`ifdef BKN_ASSERT
  // Masks follow the RAM groups
  for (genvar group = 0; group < GROUPS; group++) begin : g_check
    a_group_mask :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_a_wr_en |-> (i_a_wr_mask[GROUP_BYTES*group+:GROUP_BYTES] == '0)
                      || (i_a_wr_mask[GROUP_BYTES*group+:GROUP_BYTES] == '1))
    else $error("bkn_tile_buffer_bank: write mask %h splits a RAM group", i_a_wr_mask);

    b_group_mask :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_b_wr_grant |-> (i_b_wr_mask[GROUP_BYTES*group+:GROUP_BYTES] == '0)
                         || (i_b_wr_mask[GROUP_BYTES*group+:GROUP_BYTES] == '1))
    else $error("bkn_tile_buffer_bank: write mask %h splits a RAM group", i_b_wr_mask);
  end

  // Two grants of one clock go to different parts unless the store reads a mirror
  a_rd_grant_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_a_rd_grant && o_b_rd_grant && !MIRROR |-> a_rd_part != b_rd_part);

  a_c_rd_grant_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_c_rd_grant |-> (!o_a_rd_grant || (a_rd_part != c_rd_part))
                       && (!o_b_rd_grant || (b_rd_part != c_rd_part)));

  a_wr_grant_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_a_wr_en && o_b_wr_grant
      |-> a_wr_part != b_wr_part);

  a_priority_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_a_rd_en |-> o_a_rd_grant);

  if (MIRROR) begin : g_mirror_check
    a_mirror_reader :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_rd_en |-> o_b_rd_grant);
  end

  a_clear_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid |-> (32'(i_clear_slot) >> i_slots_log2) == 0);
`endif

endmodule
