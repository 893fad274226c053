// Store burst of a position

module bkn_resolve_store_burst
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
  import bkn_resolve_store_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // A burst takes the copy, slot and tile position of the job, and the addresses of the pass
    input  tile_job_t                    i_job,
    input  pass_t                        i_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input  layout_t                      i_layout,
    input  position_t                    i_position,
    input  logic      [             5:0] i_rows,
    input  logic      [SURFACES-1:0]     i_surfaces,
    input  addr_t                        i_scratch_area,
    output burst_t                       o_burst,
    output position_t                    o_next_position
);

  logic split;
  logic blocked;
  logic narrow;

  // Shape and address of the burst. Linear rows of more than four beats go as two bursts, so that
  // a new tile's first burst reads for at most eight clocks and starts within the store budget
  always_comb begin
    logic [4:0] row;
    logic [5:0] width;
    blocked = i_job.segment_final && surface_blocked(i_pass, i_position.surface);
    narrow = surface_narrow(i_pass, i_position.surface);
    row = 5'(row_of(i_position.row, 1'(ENGINE), blocked, narrow));
    o_burst = surface_burst(i_pass, i_layout, i_job, i_position.surface, row, i_position.sample,
                            i_position.half, blocked, !i_job.segment_final, i_scratch_area, i_rows);
    width = o_burst.shape.width;
    split = blocked ? ((i_layout.tile_width_log2 == 3'd5) && (width > 6'd16))
        : (o_burst.shape.beats_m1 > 3'(STORE_BURST_BEATS - 1));
    if (!blocked && split && !i_position.half) begin
      o_burst.shape.beats_m1 = 3'(STORE_BURST_BEATS - 1);
    end else if (!blocked && split) begin
      o_burst.shape.first_beat = 3'(STORE_BURST_BEATS);
      o_burst.shape.beats_m1 = o_burst.shape.beats_m1 - 3'(STORE_BURST_BEATS);
    end
  end

  // Step to the next position: the next row of the engine, else the next sample of a scratch
  // store, else the next surface
  always_comb begin
    logic [2:0] surface;
    logic [1:0] last_sample;
    last_sample = i_job.segment_final ? 2'd0 : 2'((3'd1 << i_layout.samples_log2) - 3'd1);
    surface = '0;
    o_next_position = i_position;
    o_next_position.half = 1'b0;
    if (split && !i_position.half) begin
      o_next_position.half = 1'b1;
    end else if ((row_of(i_position.row + 4'd1, 1'(ENGINE), blocked, narrow) < 7'(i_rows))
        && (i_position.row != 4'd15)) begin
      o_next_position.row = i_position.row + 4'd1;
    end else if (i_position.sample != last_sample) begin
      o_next_position.row = '0;
      o_next_position.sample = i_position.sample + 2'd1;
    end else begin
      surface = first_surface(i_surfaces, i_position.surface + 3'd1);
      o_next_position.row = '0;
      o_next_position.sample = '0;
      o_next_position.surface = surface;
      o_next_position.done = (surface == 3'(SURFACES));
    end
  end

endmodule
