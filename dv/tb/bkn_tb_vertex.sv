// Vertex stage model

module bkn_tb_vertex
  import bkn_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic                       o_tvalid,
    input  logic                       i_tready,
    output logic [TRI_TDATA_WIDTH-1:0] o_tdata,
    output logic [TRI_TUSER_WIDTH-1:0] o_tuser,
    output logic                       o_tlast
);

  import bkn_tb_pkg::*;

  // Settings
  int unsigned gap_percent = 20;

  // Beats still to send, and every beat accepted since the last clear
  stream_beat_t pending[$];
  stream_beat_t accepted[$];

  // Figures
  longint unsigned cycle = 0;
  longint unsigned accept_cycles[$];
  int unsigned stall_cycles = 0;

  random_source random;
  bit active = 0;

  initial random = new({seed_name(), "/vertex"});

  function automatic void push(stream_beat_t beat);
    pending.push_back(beat);
  endfunction

  function automatic void push_triangle(triangle_t triangle, bit end_of_strip, bit last);
    pending.push_back(triangle_beat(triangle, end_of_strip, last));
  endfunction

  function automatic void push_marker(bit end_of_strip, bit last);
    pending.push_back(marker_beat(end_of_strip, last));
  endfunction

  function automatic bit idle();
    return (pending.size() == 0) && !active;
  endfunction

  function automatic void clear_figures();
    accepted.delete();
    accept_cycles.delete();
    stall_cycles = 0;
  endfunction

  // Accepted beats per clock, leaving out the first beats while the input fills
  function automatic real rate(int unsigned skip);
    int unsigned last = accept_cycles.size() - 1;
    if (accept_cycles.size() <= skip + 1) return 0.0;
    return $itor(last - skip) / $itor(accept_cycles[last] - accept_cycles[skip]);
  endfunction

  // Drop beats not yet sent, as a reset of the vertex stage does
  function automatic void flush();
    pending.delete();
  endfunction

  task automatic wait_idle();
    while (!idle()) @(posedge i_clk);
  endtask

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      active = 0;
      o_tvalid <= 1'b0;
    end else begin
      if (active && i_tready) begin
        accepted.push_back(pending.pop_front());
        accept_cycles.push_back(cycle);
        active = 0;
      end else if (active) begin
        stall_cycles++;
      end

      if (!active && pending.size() != 0 && !random.chance(gap_percent)) active = 1;
      o_tvalid <= active;
      if (active) begin
        o_tdata <= pending[0].tdata;
        o_tuser <= pending[0].tuser;
        o_tlast <= pending[0].tlast;
      end
    end
  end

endmodule
