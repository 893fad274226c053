// List writer full chunks

module bkn_list_writer_retire
  import bkn_pkg::*;
  import bkn_list_writer_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Full chunks from the update stage
    input  logic        [   HIT_LANES-1:0] i_push,
    input  full_chunk_t [   HIT_LANES-1:0] i_push_job,
    output logic                           o_room,
    // Acknowledged writes
    input  logic                           i_ack_valid,
    input  lw_tag_t                        i_ack_tag,
    // Chunk write offered to the launcher, one per manager
    input  logic        [DOMAIN_SLOTS-1:0] i_domain_urgent,
    output logic        [             1:0] o_valid,
    output logic        [             1:0] o_urgent,
    output chunk_job_t  [             1:0] o_job,
    input  logic        [             1:0] i_take,
    // Domains with chunks still to write
    output logic        [DOMAIN_SLOTS-1:0] o_domain_busy
);

  localparam int unsigned INDEX_WIDTH = $clog2(ENTRIES);
  localparam int unsigned FREE_WIDTH = $clog2(ENTRIES + 1);

  logic [ENTRIES-1:0] valid_r;
  full_chunk_t [ENTRIES-1:0] entry_r;
  logic [FREE_WIDTH-1:0] free_count;
  logic [HIT_LANES-1:0][INDEX_WIDTH-1:0] push_index;
  logic [ENTRIES-1:0] ready, taken;
  logic [1:0][ENTRIES-1:0] urgent, offer;
  logic [1:0][INDEX_WIDTH-1:0] pick_nxt, pick_r;
  logic [1:0] pick_urgent_r;

  // Find room for both lanes
  always_comb begin
    int unsigned lane;
    free_count = '0;
    push_index = '0;
    lane       = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (!valid_r[e]) begin
        free_count = free_count + 1'b1;
        if (lane < HIT_LANES) push_index[lane] = INDEX_WIDTH'(e);
        lane++;
      end
    end
  end

  assign o_room = free_count >= FREE_WIDTH'(HIT_LANES);

  // Pick each manager's chunk one clock ahead, ended strips first, so that the
  // launcher's selection starts from registers. A pick that has been taken or
  // has not yet been acknowledged in the meantime is not offered.
  always_comb begin
    taken = '0;
    for (int m = 0; m < 2; m++) if (i_take[m]) taken[pick_r[m]] = 1'b1;
    for (int e = 0; e < ENTRIES; e++) ready[e] = valid_r[e] && !entry_r[e].inflight && !taken[e];
    for (int m = 0; m < 2; m++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        offer[m][e]  = ready[e] && entry_r[e].manager == 1'(m);
        urgent[m][e] = offer[m][e] && i_domain_urgent[entry_r[e].domain];
      end
      pick_nxt[m] = '0;
      for (int e = ENTRIES - 1; e >= 0; e--) if (offer[m][e]) pick_nxt[m] = INDEX_WIDTH'(e);
      for (int e = ENTRIES - 1; e >= 0; e--) if (urgent[m][e]) pick_nxt[m] = INDEX_WIDTH'(e);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r        <= '0;
      pick_urgent_r <= '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        pick_r[m]        <= pick_nxt[m];
        pick_urgent_r[m] <= urgent[m] != '0;
      end
    end
  end

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      o_valid[m]              = valid_r[pick_r[m]] && !entry_r[pick_r[m]].inflight &&
          entry_r[pick_r[m]].manager == 1'(m);
      o_urgent[m]             = o_valid[m] && pick_urgent_r[m];
      o_job[m]                = '0;
      o_job[m].chunk          = entry_r[pick_r[m]].chunk;
      o_job[m].first          = entry_r[pick_r[m]].first;
      o_job[m].last           = POINTER_SLOT;
      o_job[m].next_valid     = 1'b1;
      o_job[m].next           = entry_r[pick_r[m]].next;
      o_job[m].line_valid     = entry_r[pick_r[m]].line_valid;
      o_job[m].line           = entry_r[pick_r[m]].line;
      o_job[m].release_line   = 1'b1;
      o_job[m].domain         = entry_r[pick_r[m]].domain;
    end
  end

  always_comb begin
    for (int d = 0; d < DOMAIN_SLOTS; d++) begin
      o_domain_busy[d] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (valid_r[e] && entry_r[e].domain == dslot_t'(d)) o_domain_busy[d] = 1'b1;
      end
    end
  end

  // Hold full chunks until their write is launched
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (i_ack_valid && entry_r[e].tag == i_ack_tag) entry_r[e].inflight <= 1'b0;
      end
      for (int m = 0; m < 2; m++) if (i_take[m]) valid_r[pick_r[m]] <= 1'b0;
      for (int k = 0; k < HIT_LANES; k++) begin
        if (i_push[k]) begin
          valid_r[push_index[k]] <= 1'b1;
          entry_r[push_index[k]] <= i_push_job[k];
        end
      end
    end
  end

`ifdef BKN_ASSERT
  // Pushes find room and takes find an offer
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push != '0 |-> o_room);
  for (genvar m = 0; m < 2; m++) begin : g_take
    a_take_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take[m] |-> o_valid[m]);
  end

  // A full chunk carries its next pointer and at most its own entries
  for (genvar k = 0; k < HIT_LANES; k++) begin : g_push
    a_push_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push[k] |-> i_push_job[k].line_valid == (i_push_job[k].first != POINTER_SLOT));
  end
`endif

endmodule
