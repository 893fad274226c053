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
    // Chunk write offered to the launcher
    input  logic        [DOMAIN_SLOTS-1:0] i_domain_urgent,
    output logic                           o_valid,
    output logic                           o_urgent,
    output chunk_job_t                     o_job,
    input  logic                           i_take,
    // Domains with chunks still to write
    output logic        [DOMAIN_SLOTS-1:0] o_domain_busy
);

  localparam int unsigned INDEX_WIDTH = $clog2(ENTRIES);
  localparam int unsigned FREE_WIDTH = $clog2(ENTRIES + 1);

  logic [ENTRIES-1:0] valid_r;
  full_chunk_t [ENTRIES-1:0] entry_r;
  logic [FREE_WIDTH-1:0] free_count;
  logic [HIT_LANES-1:0][INDEX_WIDTH-1:0] push_index;
  logic [ENTRIES-1:0] ready, urgent;
  logic [INDEX_WIDTH-1:0] pick;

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

  // Offer a chunk whose earlier write is acknowledged, ended strips first
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ready[e]  = valid_r[e] && !entry_r[e].inflight;
      urgent[e] = ready[e] && i_domain_urgent[entry_r[e].domain];
    end
    pick = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) if (ready[e]) pick = INDEX_WIDTH'(e);
    for (int e = ENTRIES - 1; e >= 0; e--) if (urgent[e]) pick = INDEX_WIDTH'(e);
    o_valid  = ready != '0;
    o_urgent = urgent != '0;
  end

  always_comb begin
    o_job              = '0;
    o_job.chunk        = entry_r[pick].chunk;
    o_job.first        = entry_r[pick].first;
    o_job.last         = POINTER_SLOT;
    o_job.next_valid   = 1'b1;
    o_job.next         = entry_r[pick].next;
    o_job.line_valid   = entry_r[pick].line_valid;
    o_job.line         = entry_r[pick].line;
    o_job.release_line = 1'b1;
    o_job.domain       = entry_r[pick].domain;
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
      if (i_take) valid_r[pick] <= 1'b0;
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
  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);

  // A full chunk carries its next pointer and at most its own entries
  for (genvar k = 0; k < HIT_LANES; k++) begin : g_push
    a_push_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push[k] |-> i_push_job[k].line_valid == (i_push_job[k].first != POINTER_SLOT));
  end
`endif

endmodule
