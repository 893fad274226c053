// List writer record blocks

module bkn_list_writer_records
  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Pass start
    input  logic                                i_start,
    // Record of a triangle at its first hit
    input  logic                                i_assign,
    input  record_t                             i_record,
    input  prim_id_t                            i_prim_id,
    input  dslot_t                              i_domain,
    input  unit_t                               i_unit,
    output logic                                o_need_unit,
    output logic                                o_ready,
    output list_entry_t                         o_entry,
    // Close the open block at a domain end
    input  logic                                i_close,
    // Halves ready to be written, one offer per half
    output logic        [             1:0]      o_job_valid,
    output logic        [             1:0]      o_job_buffer,
    output unit_t       [             1:0]      o_job_unit,
    output dslot_t      [             1:0]      o_job_domain,
    input  logic        [             1:0]      i_job_take,
    // Beat reads of launched halves, one port per half
    input  logic        [             1:0]      i_read_valid,
    input  logic        [             1:0]      i_read_buffer,
    input  logic        [             1:0][2:0] i_read_beat,
    input  logic        [             1:0]      i_read_last,
    output axi_data_t   [             1:0]      o_read_data,
    // Domains with halves not yet launched
    output logic        [DOMAIN_SLOTS-1:0]      o_domain_pending
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned COUNT_BITS = 4;
  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(RECORDS_PER_BLOCK);
  localparam logic [COUNT_BITS-1:0] HALF_COUNT = COUNT_BITS'(HALF_BEATS);

  typedef enum logic [1:0] {
    BLOCK_FREE    = 2'd0,
    BLOCK_FILLING = 2'd1,
    BLOCK_CLOSED  = 2'd2
  } block_state_e;

  block_state_e [BUFFERS-1:0] state_r;
  logic [BUFFERS-1:0][COUNT_BITS-1:0] count_r;
  unit_t [BUFFERS-1:0] unit_r;
  dslot_t [BUFFERS-1:0] domain_r;
  logic [BUFFERS-1:0][1:0] launched_r;
  logic [BUFFERS-1:0][1:0] read_r;
  logic current_r;
  prim_id_t [BUFFERS-1:0][RECORDS_PER_BLOCK-1:0] id_r;

  logic [COUNT_BITS-1:0] slot;
  logic [COUNT_BITS-1:0] count_next;
  logic older;
  logic [BUFFERS-1:0][1:0] half_ready;

  // Place the next record
  assign o_need_unit = state_r[current_r] == BLOCK_FREE;
  assign o_ready     = state_r[current_r] != BLOCK_CLOSED;
  assign slot        = o_need_unit ? '0 : count_r[current_r];
  assign count_next  = slot + 1'b1;

  always_comb begin
    o_entry       = '0;
    o_entry.block = BLOCK_INDEX_WIDTH'(o_need_unit ? i_unit : unit_r[current_r]);
    o_entry.slot  = slot;
  end

  // Ready each half as its records arrive
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      half_ready[b][0] = state_r[b] != BLOCK_FREE && !launched_r[b][0] &&
          (state_r[b] == BLOCK_CLOSED || count_r[b] >= HALF_COUNT);
      half_ready[b][1] = state_r[b] == BLOCK_CLOSED && !launched_r[b][1];
    end
  end

  // Offer each half of the older block first
  assign older = (state_r[current_r] == BLOCK_CLOSED) ? current_r : !current_r;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      o_job_valid[h]  = half_ready[older][h] || half_ready[!older][h];
      o_job_buffer[h] = half_ready[older][h] ? older : !older;
      o_job_unit[h]   = unit_r[o_job_buffer[h]];
      o_job_domain[h] = domain_r[o_job_buffer[h]];
    end
  end

  always_comb begin
    for (int d = 0; d < DOMAIN_SLOTS; d++) begin
      o_domain_pending[d] = 1'b0;
      for (int b = 0; b < BUFFERS; b++) begin
        if (state_r[b] != BLOCK_FREE && domain_r[b] == dslot_t'(d) && launched_r[b] != 2'b11)
          o_domain_pending[d] = 1'b1;
      end
    end
  end

  // Fill, close and free blocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      state_r    <= {BUFFERS{BLOCK_FREE}};
      count_r    <= '0;
      launched_r <= '0;
      read_r     <= '0;
      current_r  <= 1'b0;
    end else begin
      if (i_assign) begin
        count_r[current_r] <= count_next;
        if (o_need_unit) begin
          state_r[current_r]    <= BLOCK_FILLING;
          launched_r[current_r] <= '0;
          read_r[current_r]     <= '0;
        end
        if (count_next == FULL_COUNT) begin
          state_r[current_r] <= BLOCK_CLOSED;
          current_r          <= !current_r;
        end
      end
      if (i_close && state_r[current_r] == BLOCK_FILLING) begin
        state_r[current_r] <= BLOCK_CLOSED;
        current_r          <= !current_r;
      end
      for (int h = 0; h < 2; h++) begin
        if (i_job_take[h]) launched_r[o_job_buffer[h]][h] <= 1'b1;
        if (i_read_valid[h] && i_read_last[h]) read_r[i_read_buffer[h]][h] <= 1'b1;
      end
      for (int b = 0; b < BUFFERS; b++) begin
        if (state_r[b] == BLOCK_CLOSED && read_r[b] == 2'b11) begin
          state_r[b] <= BLOCK_FREE;
          count_r[b] <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_assign) begin
      id_r[current_r][slot] <= i_prim_id;
      if (o_need_unit) begin
        unit_r[current_r]   <= i_unit;
        domain_r[current_r] <= i_domain;
      end
    end
  end

  // Store one 256-bit word per record, each half in its own RAM so both halves read at once
  logic [1:0] read_buffer_r;
  logic [1:0][3:0] read_beat_r;
  axi_data_t [1:0] ram_data;

  for (genvar h = 0; h < 2; h++) begin : g_half
    bkn_ram_1r1w #(
        .WIDTH($bits(record_t)),
        .DEPTH(BUFFERS * BLOCK_BEATS / 2)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (i_read_valid[h]),
        .i_rd_addr({i_read_buffer[h], i_read_beat[h]}),
        .o_rd_data(ram_data[h]),
        .i_wr_en  (i_assign && slot[3] == 1'(h)),
        .i_wr_addr({current_r, slot[2:0]}),
        .i_wr_data(i_record)
    );

    always_ff @(posedge i_clk) begin
      if (i_read_valid[h]) begin
        read_buffer_r[h] <= i_read_buffer[h];
        read_beat_r[h]   <= {1'(h), i_read_beat[h]};
      end
    end

    // Format a beat, with 0 in unused slots
    always_comb begin
      logic [COUNT_BITS-1:0] used;
      int unsigned id_slot;
      id_slot        = 0;
      used           = count_r[read_buffer_r[h]];
      o_read_data[h] = '0;
      if (read_beat_r[h] < 4'(ID_BEAT)) begin
        if (read_beat_r[h] < used) o_read_data[h] = ram_data[h];
      end else begin
        for (int j = 0; j < BEAT_ENTRIES; j++) begin
          id_slot = (read_beat_r[h] == 4'(ID_BEAT)) ? j : j + BEAT_ENTRIES;
          if (id_slot < RECORDS_PER_BLOCK && COUNT_BITS'(id_slot) < used)
            o_read_data[h][32*j+:32] = id_r[read_buffer_r[h]][id_slot];
        end
      end
    end
  end

`ifdef BKN_ASSERT
  // A record goes only into a block with room
  a_assign_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_assign |-> o_ready);

  // Assignment and close never meet, because a close comes with a token
  a_assign_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_assign && i_close));

  // Only an offered half is taken, and only a launched block is read
  for (genvar h = 0; h < 2; h++) begin : g_assert_half
    a_take_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_take[h] |-> o_job_valid[h]);
    a_read_launched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid[h] |-> launched_r[i_read_buffer[h]][h]);
  end

  // A block holds at most 14 records
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r[0] <= FULL_COUNT && count_r[1] <= FULL_COUNT);
`endif

endmodule
