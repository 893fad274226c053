// Tile buffer

module bkn_tile_buffer
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic          [PASS_COPIES-1:0] i_rnd_valid,
    input  pass_t         [PASS_COPIES-1:0] i_rnd_pass,
    input  logic          [      LANES-1:0] i_color_rd_en,
    input  color_addr_t   [      LANES-1:0] i_color_rd_addr,
    output ram_word_t     [      LANES-1:0] o_color_rd_data,
    input  logic          [      LANES-1:0] i_color_wr_en,
    input  color_addr_t   [      LANES-1:0] i_color_wr_addr,
    input  ram_word_t     [      LANES-1:0] i_color_wr_data,
    input  word_mask_t    [      LANES-1:0] i_color_wr_mask,
    input  logic          [      LANES-1:0] i_zs_depth_rd_en,
    output logic          [      LANES-1:0] o_zs_depth_rd_grant,
    input  depth_addr_t   [      LANES-1:0] i_zs_depth_rd_addr,
    output ram_word_t     [      LANES-1:0] o_zs_depth_rd_data,
    input  logic          [      LANES-1:0] i_zs_depth_wr_en,
    input  depth_addr_t   [      LANES-1:0] i_zs_depth_wr_addr,
    input  ram_word_t     [      LANES-1:0] i_zs_depth_wr_data,
    input  word_mask_t    [      LANES-1:0] i_zs_depth_wr_mask,
    input  logic          [      LANES-1:0] i_zs_stencil_rd_en,
    output logic          [      LANES-1:0] o_zs_stencil_rd_grant,
    input  stencil_addr_t [      LANES-1:0] i_zs_stencil_rd_addr,
    output ram_word_t     [      LANES-1:0] o_zs_stencil_rd_data,
    input  logic          [      LANES-1:0] i_zs_stencil_wr_en,
    input  stencil_addr_t [      LANES-1:0] i_zs_stencil_wr_addr,
    input  ram_word_t     [      LANES-1:0] i_zs_stencil_wr_data,
    input  word_mask_t    [      LANES-1:0] i_zs_stencil_wr_mask,
    input  logic          [      LANES-1:0] i_store_color_rd_en,
    output logic          [      LANES-1:0] o_store_color_rd_grant,
    input  color_addr_t   [      LANES-1:0] i_store_color_rd_addr,
    output ram_word_t     [      LANES-1:0] o_store_color_rd_data,
    input  logic          [      LANES-1:0] i_store_color2_rd_en,
    output logic          [      LANES-1:0] o_store_color2_rd_grant,
    input  color_addr_t   [      LANES-1:0] i_store_color2_rd_addr,
    output ram_word_t     [      LANES-1:0] o_store_color2_rd_data,
    input  logic          [      LANES-1:0] i_store_depth_rd_en,
    output logic          [      LANES-1:0] o_store_depth_rd_grant,
    input  depth_addr_t   [      LANES-1:0] i_store_depth_rd_addr,
    output ram_word_t     [      LANES-1:0] o_store_depth_rd_data,
    input  logic          [      LANES-1:0] i_store_stencil_rd_en,
    output logic          [      LANES-1:0] o_store_stencil_rd_grant,
    input  stencil_addr_t [      LANES-1:0] i_store_stencil_rd_addr,
    output ram_word_t     [      LANES-1:0] o_store_stencil_rd_data,
    input  logic          [      LANES-1:0] i_load_color_wr_en,
    output logic          [      LANES-1:0] o_load_color_wr_grant,
    input  color_addr_t   [      LANES-1:0] i_load_color_wr_addr,
    input  ram_word_t     [      LANES-1:0] i_load_color_wr_data,
    input  word_mask_t    [      LANES-1:0] i_load_color_wr_mask,
    input  logic          [      LANES-1:0] i_load_depth_wr_en,
    output logic          [      LANES-1:0] o_load_depth_wr_grant,
    input  depth_addr_t   [      LANES-1:0] i_load_depth_wr_addr,
    input  ram_word_t     [      LANES-1:0] i_load_depth_wr_data,
    input  word_mask_t    [      LANES-1:0] i_load_depth_wr_mask,
    input  logic          [      LANES-1:0] i_load_stencil_wr_en,
    output logic          [      LANES-1:0] o_load_stencil_wr_grant,
    input  stencil_addr_t [      LANES-1:0] i_load_stencil_wr_addr,
    input  ram_word_t     [      LANES-1:0] i_load_stencil_wr_data,
    input  word_mask_t    [      LANES-1:0] i_load_stencil_wr_mask,
    input  logic                            i_clear_valid,
    input  tile_slot_t                      i_clear_slot,
    input  tile_slot_t                      i_clear_zs_slot,
    input  copy_t                           i_clear_copy
);

  localparam int unsigned COLOR_GROUPS = NARROW_SLOTS;
  localparam int unsigned DS_GROUPS = WORD_BYTES;

  // Placement and clear values of each rendering copy
  layout_t   [PASS_COPIES-1:0]                  layout_r;
  fp32_t     [PASS_COPIES-1:0]                  depth_clear_r;
  region_t   [PASS_COPIES-1:0][MAX_TARGETS-1:0] color_base;
  ram_word_t [PASS_COPIES-1:0][MAX_TARGETS-1:0] color_pattern;
  region_t   [PASS_COPIES-1:0][            0:0] single_base;
  ram_word_t [PASS_COPIES-1:0][            0:0] depth_pattern;
  ram_word_t [PASS_COPIES-1:0][            0:0] stencil_pattern;

  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      layout_r[copy] <= layout_of(i_rnd_pass[copy]);
      if (i_rnd_pass[copy].desc.depth_format == DEPTH_D32F_S8) begin
        depth_clear_r[copy] <= depth_clamp(i_rnd_pass[copy].desc.depth_clear);
      end else begin
        depth_clear_r[copy] <= {
          i_rnd_pass[copy].desc.stencil_clear, depth_to_d24(i_rnd_pass[copy].desc.depth_clear)
        };
      end
    end
  end

  // Repeat each clear value over a word
  always_comb begin
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      for (int target = 0; target < MAX_TARGETS; target++) begin
        color_base[copy][target] = layout_r[copy].target_base[target];
        if (is_wide(layout_r[copy].format[target])) begin
          color_pattern[copy][target] = {WIDE_SLOTS{i_rnd_pass[copy].desc.target[target].clear}};
        end else begin
          color_pattern[copy][target] = {NARROW_SLOTS{i_rnd_pass[copy].desc.target[target].clear[31:0]}};
        end
      end
      single_base[copy][0] = '0;
      depth_pattern[copy][0] = {NARROW_SLOTS{depth_clear_r[copy]}};
      stencil_pattern[copy][0] = {WORD_BYTES{i_rnd_pass[copy].desc.stencil_clear}};
    end
  end

  // Slot layout and owner copy of each bank, taken at the clear of a slot. Colour banks follow
  // the colour slot of the clear and depth and stencil banks its depth-stencil slot.
  localparam int unsigned KINDS = 2;
  localparam int unsigned KIND_COLOR = 0;
  localparam int unsigned KIND_ZS = 1;

  logic  [KINDS-1:0][          BANKS-1:0][           2:0] slots_log2_r;
  copy_t [KINDS-1:0][          BANKS-1:0][BANK_SLOTS-1:0] slot_copy_r;
  logic  [KINDS-1:0][          BANKS-1:0][           2:0] slots_log2;
  copy_t [KINDS-1:0][          BANKS-1:0][BANK_SLOTS-1:0] slot_copy;
  logic  [KINDS-1:0][          BANKS-1:0]                 bank_clear;
  logic  [KINDS-1:0][BANK_SLOT_WIDTH-1:0]                 clear_index;
  tile_slot_t [KINDS-1:0]                                 clear_slot;
  logic  [KINDS-1:0][                2:0]                 clear_slots_log2;

  assign clear_slot[KIND_COLOR] = i_clear_slot;
  assign clear_slot[KIND_ZS] = i_clear_zs_slot;
  assign clear_slots_log2[KIND_COLOR] = layout_r[i_clear_copy].slots_log2;
  assign clear_slots_log2[KIND_ZS] = layout_r[i_clear_copy].zs_slots_log2;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      clear_index[kind] = clear_slot[kind][BANK_SLOT_WIDTH-1:0];
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_clear[kind][bank] = i_rst_n && i_clear_valid
            && (clear_slot[kind][TILE_SLOT_WIDTH-1] == 1'(bank));
        slots_log2[kind][bank] = bank_clear[kind][bank] ? clear_slots_log2[kind]
            : slots_log2_r[kind][bank];
        slot_copy[kind][bank] = slot_copy_r[kind][bank];
        if (bank_clear[kind][bank]) slot_copy[kind][bank][clear_index[kind]] = i_clear_copy;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_log2_r <= '0;
      slot_copy_r  <= '0;
    end else begin
      slots_log2_r <= slots_log2;
      slot_copy_r  <= slot_copy;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [BANKS-1:0] color_b_rd_grant;
    logic [BANKS-1:0] color_c_rd_grant;
    logic [BANKS-1:0] color_b_wr_grant;
    ram_word_t [BANKS-1:0] color_a_data;
    ram_word_t [BANKS-1:0] color_b_data;
    ram_word_t [BANKS-1:0] color_c_data;
    logic [BANKS-1:0] depth_a_rd_grant;
    logic [BANKS-1:0] depth_b_rd_grant;
    logic [BANKS-1:0] depth_b_wr_grant;
    ram_word_t [BANKS-1:0] depth_a_data;
    ram_word_t [BANKS-1:0] depth_b_data;
    logic [BANKS-1:0] stencil_a_rd_grant;
    logic [BANKS-1:0] stencil_b_rd_grant;
    logic [BANKS-1:0] stencil_b_wr_grant;
    ram_word_t [BANKS-1:0] stencil_a_data;
    ram_word_t [BANKS-1:0] stencil_b_data;
    logic color_a_bank_r;
    logic color_b_bank_r;
    logic color_c_bank_r;
    logic depth_a_bank_r;
    logic depth_b_bank_r;
    logic stencil_a_bank_r;
    logic stencil_b_bank_r;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      // Colour: retire has priority over store reads and load writes of its part
      bkn_tile_buffer_bank #(
          .DEPTH  (COLOR_BANK_WORDS),
          .GROUPS (COLOR_GROUPS),
          .REGIONS(MAX_TARGETS),
          .MIRROR (1'b0)
      ) u_color (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_slots_log2(slots_log2[KIND_COLOR][bank]),
          .i_slot_copy(slot_copy[KIND_COLOR][bank]),
          .i_region_base(color_base),
          .i_pattern(color_pattern),
          .i_clear_valid(bank_clear[KIND_COLOR][bank]),
          .i_clear_slot(clear_index[KIND_COLOR]),
          .i_a_rd_en(i_color_rd_en[lane] && (i_color_rd_addr[lane][COLOR_BANK_BITS] == 1'(bank))),
          .i_a_rd_addr(i_color_rd_addr[lane][COLOR_BANK_BITS-1:0]),
          /* verilator lint_off PINCONNECTEMPTY */
          // Retire reads are always granted
          .o_a_rd_grant(),
          /* verilator lint_on PINCONNECTEMPTY */
          .i_b_rd_en    (i_store_color_rd_en[lane] && (i_store_color_rd_addr[lane][COLOR_BANK_BITS] == 1'(bank))),
          .i_b_rd_addr(i_store_color_rd_addr[lane][COLOR_BANK_BITS-1:0]),
          .o_b_rd_grant(color_b_rd_grant[bank]),
          .i_c_rd_en    (i_store_color2_rd_en[lane] && (i_store_color2_rd_addr[lane][COLOR_BANK_BITS] == 1'(bank))),
          .i_c_rd_addr(i_store_color2_rd_addr[lane][COLOR_BANK_BITS-1:0]),
          .o_c_rd_grant(color_c_rd_grant[bank]),
          .o_a_rd_data(color_a_data[bank]),
          .o_b_rd_data(color_b_data[bank]),
          .o_c_rd_data(color_c_data[bank]),
          .i_a_wr_en(i_color_wr_en[lane] && (i_color_wr_addr[lane][COLOR_BANK_BITS] == 1'(bank))),
          .i_a_wr_addr(i_color_wr_addr[lane][COLOR_BANK_BITS-1:0]),
          .i_a_wr_data(i_color_wr_data[lane]),
          .i_a_wr_mask(i_color_wr_mask[lane]),
          .i_b_wr_en    (i_load_color_wr_en[lane] && (i_load_color_wr_addr[lane][COLOR_BANK_BITS] == 1'(bank))),
          .i_b_wr_addr(i_load_color_wr_addr[lane][COLOR_BANK_BITS-1:0]),
          .i_b_wr_data(i_load_color_wr_data[lane]),
          .i_b_wr_mask(i_load_color_wr_mask[lane]),
          .o_b_wr_grant(color_b_wr_grant[bank])
      );

      // Depth and stencil: store reads take a mirror, so no read waits
      bkn_tile_buffer_bank #(
          .DEPTH  (DEPTH_BANK_WORDS),
          .GROUPS (DS_GROUPS),
          .REGIONS(1),
          .MIRROR (1'b1),
          .PARTS  (1)
      ) u_depth (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_slots_log2(slots_log2[KIND_ZS][bank]),
          .i_slot_copy(slot_copy[KIND_ZS][bank]),
          .i_region_base(single_base),
          .i_pattern(depth_pattern),
          .i_clear_valid(bank_clear[KIND_ZS][bank]),
          .i_clear_slot(clear_index[KIND_ZS]),
          .i_a_rd_en    (i_zs_depth_rd_en[lane] && (i_zs_depth_rd_addr[lane][DEPTH_BANK_BITS] == 1'(bank))),
          .i_a_rd_addr(i_zs_depth_rd_addr[lane][DEPTH_BANK_BITS-1:0]),
          .o_a_rd_grant(depth_a_rd_grant[bank]),
          .i_b_rd_en    (i_store_depth_rd_en[lane] && (i_store_depth_rd_addr[lane][DEPTH_BANK_BITS] == 1'(bank))),
          .i_b_rd_addr(i_store_depth_rd_addr[lane][DEPTH_BANK_BITS-1:0]),
          .o_b_rd_grant(depth_b_rd_grant[bank]),
          .i_c_rd_en(1'b0),
          .i_c_rd_addr('0),
          /* verilator lint_off PINCONNECTEMPTY */
          // A mirrored bank has no second store port
          .o_c_rd_grant(),
          .o_c_rd_data(),
          /* verilator lint_on PINCONNECTEMPTY */
          .o_a_rd_data(depth_a_data[bank]),
          .o_b_rd_data(depth_b_data[bank]),
          .i_a_wr_en    (i_zs_depth_wr_en[lane] && (i_zs_depth_wr_addr[lane][DEPTH_BANK_BITS] == 1'(bank))),
          .i_a_wr_addr(i_zs_depth_wr_addr[lane][DEPTH_BANK_BITS-1:0]),
          .i_a_wr_data(i_zs_depth_wr_data[lane]),
          .i_a_wr_mask(i_zs_depth_wr_mask[lane]),
          .i_b_wr_en    (i_load_depth_wr_en[lane] && (i_load_depth_wr_addr[lane][DEPTH_BANK_BITS] == 1'(bank))),
          .i_b_wr_addr(i_load_depth_wr_addr[lane][DEPTH_BANK_BITS-1:0]),
          .i_b_wr_data(i_load_depth_wr_data[lane]),
          .i_b_wr_mask(i_load_depth_wr_mask[lane]),
          .o_b_wr_grant(depth_b_wr_grant[bank])
      );

      bkn_tile_buffer_bank #(
          .DEPTH  (STENCIL_BANK_WORDS),
          .GROUPS (DS_GROUPS),
          .REGIONS(1),
          .MIRROR (1'b1),
          .PARTS  (1)
      ) u_stencil (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_slots_log2(slots_log2[KIND_ZS][bank]),
          .i_slot_copy(slot_copy[KIND_ZS][bank]),
          .i_region_base(single_base),
          .i_pattern(stencil_pattern),
          .i_clear_valid(bank_clear[KIND_ZS][bank]),
          .i_clear_slot(clear_index[KIND_ZS]),
          .i_a_rd_en    (i_zs_stencil_rd_en[lane] && (i_zs_stencil_rd_addr[lane][STENCIL_BANK_BITS] == 1'(bank))),
          .i_a_rd_addr(i_zs_stencil_rd_addr[lane][STENCIL_BANK_BITS-1:0]),
          .o_a_rd_grant(stencil_a_rd_grant[bank]),
          .i_b_rd_en    (i_store_stencil_rd_en[lane] && (i_store_stencil_rd_addr[lane][STENCIL_BANK_BITS] == 1'(bank))),
          .i_b_rd_addr(i_store_stencil_rd_addr[lane][STENCIL_BANK_BITS-1:0]),
          .o_b_rd_grant(stencil_b_rd_grant[bank]),
          .i_c_rd_en(1'b0),
          .i_c_rd_addr('0),
          /* verilator lint_off PINCONNECTEMPTY */
          // A mirrored bank has no second store port
          .o_c_rd_grant(),
          .o_c_rd_data(),
          /* verilator lint_on PINCONNECTEMPTY */
          .o_a_rd_data(stencil_a_data[bank]),
          .o_b_rd_data(stencil_b_data[bank]),
          .i_a_wr_en    (i_zs_stencil_wr_en[lane] && (i_zs_stencil_wr_addr[lane][STENCIL_BANK_BITS] == 1'(bank))),
          .i_a_wr_addr(i_zs_stencil_wr_addr[lane][STENCIL_BANK_BITS-1:0]),
          .i_a_wr_data(i_zs_stencil_wr_data[lane]),
          .i_a_wr_mask(i_zs_stencil_wr_mask[lane]),
          .i_b_wr_en    (i_load_stencil_wr_en[lane]
                         && (i_load_stencil_wr_addr[lane][STENCIL_BANK_BITS] == 1'(bank))),
          .i_b_wr_addr(i_load_stencil_wr_addr[lane][STENCIL_BANK_BITS-1:0]),
          .i_b_wr_data(i_load_stencil_wr_data[lane]),
          .i_b_wr_mask(i_load_stencil_wr_mask[lane]),
          .o_b_wr_grant(stencil_b_wr_grant[bank])
      );
    end

    // Route grants and read data by bank
    assign o_store_color_rd_grant[lane] = |color_b_rd_grant;
    assign o_store_color2_rd_grant[lane] = |color_c_rd_grant;
    assign o_load_color_wr_grant[lane] = |color_b_wr_grant;
    assign o_zs_depth_rd_grant[lane] = |depth_a_rd_grant;
    assign o_store_depth_rd_grant[lane] = |depth_b_rd_grant;
    assign o_load_depth_wr_grant[lane] = |depth_b_wr_grant;
    assign o_zs_stencil_rd_grant[lane] = |stencil_a_rd_grant;
    assign o_store_stencil_rd_grant[lane] = |stencil_b_rd_grant;
    assign o_load_stencil_wr_grant[lane] = |stencil_b_wr_grant;

    always_ff @(posedge i_clk) begin
      if (i_color_rd_en[lane]) color_a_bank_r <= i_color_rd_addr[lane][COLOR_BANK_BITS];
      if (o_store_color_rd_grant[lane])
        color_b_bank_r <= i_store_color_rd_addr[lane][COLOR_BANK_BITS];
      if (o_store_color2_rd_grant[lane])
        color_c_bank_r <= i_store_color2_rd_addr[lane][COLOR_BANK_BITS];
      if (o_zs_depth_rd_grant[lane]) depth_a_bank_r <= i_zs_depth_rd_addr[lane][DEPTH_BANK_BITS];
      if (o_store_depth_rd_grant[lane])
        depth_b_bank_r <= i_store_depth_rd_addr[lane][DEPTH_BANK_BITS];
      if (o_zs_stencil_rd_grant[lane])
        stencil_a_bank_r <= i_zs_stencil_rd_addr[lane][STENCIL_BANK_BITS];
      if (o_store_stencil_rd_grant[lane])
        stencil_b_bank_r <= i_store_stencil_rd_addr[lane][STENCIL_BANK_BITS];
    end

    assign o_color_rd_data[lane] = color_a_data[color_a_bank_r];
    assign o_store_color_rd_data[lane] = color_b_data[color_b_bank_r];
    assign o_store_color2_rd_data[lane] = color_c_data[color_c_bank_r];
    assign o_zs_depth_rd_data[lane] = depth_a_data[depth_a_bank_r];
    assign o_store_depth_rd_data[lane] = depth_b_data[depth_b_bank_r];
    assign o_zs_stencil_rd_data[lane] = stencil_a_data[stencil_a_bank_r];
    assign o_store_stencil_rd_data[lane] = stencil_b_data[stencil_b_bank_r];
  end

`ifdef BKN_ASSERT
  // A slot is cleared for a live copy
  a_clear_copy_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_valid |-> i_rnd_valid[i_clear_copy]);

  // A load writing the part that retire writes waits. Slots of two or more parts spread their
  // words over pairs of parts, so the check covers layouts of one part per slot.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    a_color_load_waits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_color_wr_en[lane] && i_load_color_wr_en[lane]
        && (32'(slots_log2_r[KIND_COLOR][i_load_color_wr_addr[lane][COLOR_BANK_BITS]]) == BANK_SLOT_WIDTH)
        && (i_color_wr_addr[lane][COLOR_BANK_BITS-:BANK_SLOT_WIDTH+1]
            == i_load_color_wr_addr[lane][COLOR_BANK_BITS-:BANK_SLOT_WIDTH+1])
        |-> !o_load_color_wr_grant[lane]);
  end
`endif

endmodule
