// List reader record buffer and pair output

module bkn_list_reader_out
  import bkn_pkg::*;
  import bkn_list_reader_pkg::*;
#(
    parameter int unsigned GROUPS = 64,
    parameter int unsigned RECORD_BEATS = 256,
    parameter int unsigned ID_BEATS = 128,
    parameter int unsigned PAIR_QUEUE = 256,
    parameter int unsigned DOMAINS = 4
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  pass_t        [PASS_COPIES-1:0] i_rnd_pass,
    // Queue filled by the merge
    input  logic                           i_item_push,
    output logic                           o_item_room,
    input  pair_item_t                     i_item,
    input  logic                           i_group_write,
    input  group_id_t                      i_group_write_id,
    input  group_t                         i_group_write_data,
    // Space given back
    output logic         [  GROUP_WIDTH:0] o_group_free,
    output ring_pos_t                      o_record_free,
    output ring_pos_t                      o_id_free,
    // Record and ID beats in request order
    input  logic                           i_record_write,
    input  logic                           i_id_write,
    input  axi_data_t                      i_beat,
    // Pairs
    output logic                           o_pair_valid,
    input  logic                           i_pair_ready,
    output pair_t                          o_pair,
    // Every tile of a domain has left the buffer, oldest domain first
    output logic                           o_domain_done_valid,
    output domain_slot_t                   o_domain_done
);

  localparam int unsigned GROUP_INDEX_WIDTH = $clog2(GROUPS);
  localparam int unsigned RECORD_INDEX_WIDTH = $clog2(RECORD_BEATS);
  localparam int unsigned ID_INDEX_WIDTH = $clog2(ID_BEATS);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned STAGES = 6;
  localparam int unsigned EDGES = 3;
  localparam int unsigned DIFF_WIDTH = 25;
  localparam int unsigned EDGE_WIDTH = 52;
  localparam int unsigned DOMAIN_INDEX_WIDTH = $clog2(DOMAINS);
  localparam int unsigned OPEN_COUNT_WIDTH = $clog2(MAX_CONTEXTS) + 1;

  typedef logic [GROUP_INDEX_WIDTH-1:0] group_index_t;
  typedef logic [DOMAIN_INDEX_WIDTH-1:0] domain_index_t;

  // -------------------------------------------------------------------------
  // Queues

  logic item_valid, item_pop;
  pair_item_t item;
  logic item_ready;

  bkn_fifo #(
      .WIDTH($bits(pair_item_t)),
      .DEPTH(PAIR_QUEUE)
  ) u_items (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_item_push),
      .o_push_ready(item_ready),
      .i_push_data (i_item),
      .o_pop_valid (item_valid),
      .i_pop_ready (item_pop),
      .o_pop_data  (item),
      /* verilator lint_off PINCONNECTEMPTY */
      // Ready alone paces this queue
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_item_room = item_ready;

  // -------------------------------------------------------------------------
  // Group table and rings

  logic [GROUPS-1:0] closed_r;
  group_t [GROUPS-1:0] group_r;
  logic [GROUP_WIDTH:0] group_free_r;
  ring_pos_t record_free_r, id_free_r, record_written_r, id_written_r;
  logic [GROUPS-1:0][3:0] served_r;
  logic [GROUPS-1:0] done_r;

  assign o_group_free  = group_free_r;
  assign o_record_free = record_free_r;
  assign o_id_free     = id_free_r;

  // Entry at the head: its group and where its beats sit
  /* verilator lint_off UNUSEDSIGNAL */
  // The beat counts are read when the group is freed
  group_t head_group;
  /* verilator lint_on UNUSEDSIGNAL */
  ring_pos_t record_pos, id_pos;
  logic head_closed, record_here, id_here, group_last;

  always_comb begin
    ring_pos_t record_offset;
    head_group = group_r[group_index_t'(item.group)];
    head_closed = closed_r[group_index_t'(item.group)];
    // Records sit in slot order, one beat for each slot of the mask
    record_offset =
        ring_pos_t'($countones(head_group.mask & ((slot_mask_t'(1) << item.slot) - 1'b1)));
    record_pos = head_group.record_base + record_offset;
    id_pos = head_group.id_base + ring_pos_t'(32'(item.slot) >= LOW_SLOTS && head_group.mask[LOW_SLOTS-1:0] != '0);
    record_here = ring_pos_t'(record_pos - record_free_r) < ring_pos_t'(record_written_r - record_free_r);
    id_here = ring_pos_t'(id_pos - id_free_r) < ring_pos_t'(id_written_r - id_free_r);
    group_last = served_r[group_index_t'(item.group)] + 4'd1 == head_group.members;
  end

  // Issue one item a clock while the output has room for everything in flight
  logic [STAGES-1:0] stage_valid_r;
  pair_item_t [STAGES-1:0] stage_r;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic credit, issue, issue_entry;

  assign credit = 32'(out_count) + 32'($countones(stage_valid_r)) < OUT_DEPTH;
  assign issue_entry = item.kind == ITEM_ENTRY;
  assign issue = item_valid && credit && (!issue_entry || (head_closed && record_here && id_here));
  assign item_pop = issue;

  logic [ID_INDEX_WIDTH-1:0] id_read_addr;
  axi_data_t record_word, id_word;

  assign id_read_addr = id_pos[ID_INDEX_WIDTH-1:0];

  bkn_ram_1r1w #(
      .WIDTH($bits(axi_data_t)),
      .DEPTH(RECORD_BEATS)
  ) u_records (
      .i_clk    (i_clk),
      .i_rd_en  (issue && issue_entry),
      .i_rd_addr(record_pos[RECORD_INDEX_WIDTH-1:0]),
      .o_rd_data(record_word),
      .i_wr_en  (i_record_write),
      .i_wr_addr(record_written_r[RECORD_INDEX_WIDTH-1:0]),
      .i_wr_data(i_beat)
  );

  bkn_ram_1r1w #(
      .WIDTH($bits(axi_data_t)),
      .DEPTH(ID_BEATS)
  ) u_ids (
      .i_clk    (i_clk),
      .i_rd_en  (issue && issue_entry),
      .i_rd_addr(id_read_addr),
      .o_rd_data(id_word),
      .i_wr_en  (i_id_write),
      .i_wr_addr(id_written_r[ID_INDEX_WIDTH-1:0]),
      .i_wr_data(i_beat)
  );

  // Groups end out of order once tiles interleave, so a group is marked done after its last
  // member and its beats are freed when every older group is done too
  logic [3:0] free_records;
  logic [1:0] free_ids;
  logic free_now;

  assign free_records = group_r[group_index_t'(group_free_r)].records;
  assign free_ids     = group_r[group_index_t'(group_free_r)].ids;
  assign free_now   = done_r[group_index_t'(group_free_r)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r         <= '0;
      done_r           <= '0;
      group_free_r     <= '0;
      record_free_r    <= '0;
      id_free_r        <= '0;
      record_written_r <= '0;
      id_written_r     <= '0;
    end else begin
      if (i_record_write) record_written_r <= record_written_r + 1'b1;
      if (i_id_write) id_written_r <= id_written_r + 1'b1;
      if (i_group_write) closed_r[group_index_t'(i_group_write_id)] <= 1'b1;
      if (issue && issue_entry && group_last) done_r[group_index_t'(item.group)] <= 1'b1;

      if (free_now) begin
        group_free_r                              <= group_free_r + 1'b1;
        record_free_r                             <= record_free_r + ring_pos_t'(free_records);
        id_free_r                                 <= id_free_r + ring_pos_t'(free_ids);
        closed_r[group_index_t'(group_free_r)]    <= 1'b0;
        done_r[group_index_t'(group_free_r)]      <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_group_write) begin
      group_r[group_index_t'(i_group_write_id)]  <= i_group_write_data;
      served_r[group_index_t'(i_group_write_id)] <= '0;
    end
    if (issue && issue_entry) served_r[group_index_t'(item.group)] <= served_r[group_index_t'(item.group)] + 4'd1;
  end

  // Count the open tiles of each domain from their start to their end, and release the oldest
  // domain once its last tile has started and none of its tiles is open
  logic [DOMAINS-1:0][OPEN_COUNT_WIDTH-1:0] open_tiles_r;
  logic [DOMAINS-1:0] last_started_r;
  domain_index_t release_r;
  logic release_now;

  assign release_now = last_started_r[release_r] && open_tiles_r[release_r] == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_tiles_r        <= '0;
      last_started_r      <= '0;
      release_r           <= '0;
      o_domain_done_valid <= 1'b0;
    end else begin
      for (int d = 0; d < DOMAINS; d++) begin
        logic opened, closed;
        opened = issue && item.kind == ITEM_START && domain_index_t'(item.job.domain) == domain_index_t'(d);
        closed = issue && item.kind == ITEM_END && domain_index_t'(item.job.domain) == domain_index_t'(d);
        open_tiles_r[d] <= open_tiles_r[d] + OPEN_COUNT_WIDTH'(opened) - OPEN_COUNT_WIDTH'(closed);
        if (opened && item.job.domain_last) last_started_r[d] <= 1'b1;
      end
      if (release_now) begin
        last_started_r[release_r] <= 1'b0;
        release_r                 <= release_r + 1'b1;
      end
      o_domain_done_valid <= release_now;
    end
  end

  always_ff @(posedge i_clk) begin
    o_domain_done <= domain_slot_t'(release_r);
  end

  // -------------------------------------------------------------------------
  // Pipeline: RAM read, ID select, edge operands, three product stages

  logic [2:0] id_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r   <= {stage_r[STAGES-2:0], item};
    id_word_r <= 3'(item.slot);
  end

  // Stage 1 has the RAM words; keep the record and its primitive ID
  record_t  record_r [STAGES-1];
  prim_id_t prim_id_r[STAGES-1];

  always_ff @(posedge i_clk) begin
    record_r[0]  <= record_t'(record_word);
    prim_id_r[0] <= id_word[32*id_word_r+:32];
    for (int s = 1; s < STAGES - 1; s++) begin
      record_r[s]  <= record_r[s-1];
      prim_id_r[s] <= prim_id_r[s-1];
    end
  end

  // Stage 2: edge operands at the tile corner that maximizes each edge
  logic signed [EDGES-1:0][DIFF_WIDTH-1:0] operand_a_r, operand_b_r, operand_c_r, operand_d_r;

  always_ff @(posedge i_clk) begin
    logic [2:0] width_log2, height_log2;
    vertex_t [EDGES-1:0] vertex;
    width_log2  = i_rnd_pass[stage_r[1].job.job.copy].derived.tile_width_log2;
    height_log2 = i_rnd_pass[stage_r[1].job.job.copy].derived.tile_height_log2;
    vertex      = {record_r[0].v2, record_r[0].v1, record_r[0].v0};
    for (int e = 0; e < EDGES; e++) begin
      logic signed [DIFF_WIDTH-1:0] dx, dy, corner_x, corner_y;
      logic [TILE_COORD_WIDTH:0] tile_x, tile_y;
      int unsigned b;
      b = (e + 1) % EDGES;
      dx = DIFF_WIDTH'(vertex[b].x) - DIFF_WIDTH'(vertex[e].x);
      dy = DIFF_WIDTH'(vertex[b].y) - DIFF_WIDTH'(vertex[e].y);
      tile_x = (TILE_COORD_WIDTH + 1)'(stage_r[1].job.job.tile_x) + (TILE_COORD_WIDTH + 1)'(dy < 0);
      tile_y = (TILE_COORD_WIDTH + 1)'(stage_r[1].job.job.tile_y) + (TILE_COORD_WIDTH + 1)'(dx > 0);
      corner_x = DIFF_WIDTH'(tile_x) << (32'(width_log2) + COORD_FRAC_BITS);
      corner_y = DIFF_WIDTH'(tile_y) << (32'(height_log2) + COORD_FRAC_BITS);
      operand_a_r[e] <= dx;
      operand_b_r[e] <= corner_y - DIFF_WIDTH'(vertex[e].y);
      operand_c_r[e] <= dy;
      operand_d_r[e] <= corner_x - DIFF_WIDTH'(vertex[e].x);
    end
  end

  // Stages 3 to 5: E = dx * (Py - Ya) - dy * (Px - Xa), exactly
  logic signed [EDGE_WIDTH-1:0] edge_value[EDGES];

  for (genvar e = 0; e < EDGES; e++) begin : g_edge
    bkn_bin_cross #(
        .IN_WIDTH (DIFF_WIDTH),
        .OUT_WIDTH(EDGE_WIDTH)
    ) u_cross (
        .i_clk   (i_clk),
        .i_a     (operand_a_r[e]),
        .i_b     (operand_b_r[e]),
        .i_c     (operand_c_r[e]),
        .i_d     (operand_d_r[e]),
        .o_result(edge_value[e])
    );
  end

  // Last stage: a large primitive that fails the tile test is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  // Group and slot have served their purpose at the RAM read
  pair_item_t last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tile_pass, out_push;
  pair_t pair;

  assign last = stage_r[STAGES-1];
  assign tile_pass = !edge_value[0][EDGE_WIDTH-1] && !edge_value[1][EDGE_WIDTH-1] && !edge_value[2][EDGE_WIDTH-1];
  assign out_push  = stage_valid_r[STAGES-1] && (last.kind != ITEM_ENTRY || !last.large_list || tile_pass);

  always_comb begin
    pair     = '0;
    pair.job = last.job.job;
    case (last.kind)
      ITEM_START: pair.kind = PAIR_TILE_START;
      ITEM_END:   pair.kind = PAIR_TILE_END;
      default: begin
        pair.kind    = PAIR_TRIANGLE;
        pair.prim_id = prim_id_r[STAGES-2];
        pair.record  = record_r[STAGES-2];
      end
    endcase
  end

  bkn_fifo #(
      .WIDTH($bits(pair_t)),
      .DEPTH(OUT_DEPTH)
  ) u_pairs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(out_push),
      /* verilator lint_off PINCONNECTEMPTY */
      // Credits taken at issue keep a place for every pair
      .o_push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_push_data (pair),
      .o_pop_valid (o_pair_valid),
      .i_pop_ready (i_pair_ready),
      .o_pop_data  (o_pair),
      .o_count     (out_count)
  );

`ifdef BKN_ASSERT
  // Beats land only in space the merge has allocated
  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_write |-> 32'(ring_pos_t'(record_written_r - record_free_r)) < RECORD_BEATS);
  a_id_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_id_write |-> 32'(ring_pos_t'(id_written_r - id_free_r)) < ID_BEATS);

  // Groups are written once, and no member is served after its group is done
  a_group_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_group_write |-> !closed_r[group_index_t'(i_group_write_id)]);
  a_group_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && issue_entry |-> !done_r[group_index_t'(item.group)]);
  a_tile_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && item.kind == ITEM_END |-> open_tiles_r[domain_index_t'(item.job.domain)] != '0);

  // The output never overflows, and a domain is released only with a tile of it started
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> 32'(out_count) < OUT_DEPTH);

  a_pair_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pair_valid && !i_pair_ready |=> o_pair_valid && $stable(
      o_pair
  ));
`endif

endmodule
