// Bin setup and tile overlap chain testbench

`timescale 1ns / 1ps

import bkn_pkg::*;
import tb_bin_model_pkg::*;

// One expected run of beats on bin_hits: a walked triangle, a large one or a token
class tb_chain_item;
  bin_kind_e kind;
  bit large_prim;
  bit [31:0] prim_id;
  bit expected_tile[int];
  string note;
endclass

// Stimulus and expected hits of one run between resets
class tb_chain_scenario;
  tb_rng rng;
  tb_beat stream_q[$];
  tb_pass pass_q[$];
  tb_chain_item expect_q[$];
  int triangles;
  int kept;
  int hits;

  function new(tb_rng generator);
    rng = generator;
    triangles = 0;
    kept = 0;
    hits = 0;
  endfunction

  function void push_token(bin_kind_e kind, string note);
    tb_chain_item item;
    item = new;
    item.kind = kind;
    item.large_prim = 0;
    item.prim_id = 0;
    item.note = note;
    expect_q.push_back(item);
  endfunction

  // Expected hits of every beat of a pass, from the Binning rules
  function void add_pass(tb_pass p, tb_beat beats[$]);
    int strip;
    pass_q.push_back(p);
    foreach (beats[i]) stream_q.push_back(beats[i]);
    strip = 0;
    foreach (beats[i]) begin
      tb_beat b;
      b = beats[i];
      if (!b.marker) begin
        tb_binned r;
        triangles++;
        r = bin_triangle(p, b, strip);
        if (!r.culled) begin
          tb_chain_item item;
          kept++;
          item = new;
          item.kind = BIN_TRIANGLE;
          item.large_prim = r.large_prim;
          item.prim_id = r.prim_id;
          item.note = $sformatf("triangle in strip %0d", strip);
          if (!r.large_prim) begin
            for (int ty = r.tile_y0; ty <= r.tile_y1; ty++) begin
              for (int tx = r.tile_x0; tx <= r.tile_x1; tx++) begin
                if (tile_passes(r, p.tile_w, p.tile_h, tx, ty))
                  item.expected_tile[ty*p.tiles_x()+tx] = 1;
              end
            end
          end
          hits += item.expected_tile.num();
          if (r.large_prim || item.expected_tile.num() != 0) expect_q.push_back(item);
        end
      end
      if (p.strip_mode && (b.end_of_strip || b.last) && strip < p.strips()) begin
        push_token(BIN_END_STRIP, $sformatf("end of strip %0d", strip));
        strip++;
      end
      if (p.strip_mode && b.last) begin
        while (strip < p.strips()) begin
          push_token(BIN_END_STRIP, $sformatf("end of empty strip %0d", strip));
          strip++;
        end
      end
      if (b.last) push_token(BIN_END_PASS, "end of pass");
    end
  endfunction

  function void build(int passes, int most);
    for (int n = 0; n < passes; n++) begin
      tb_pass p;
      tb_beat beats[$];
      int count;
      p = random_pass(rng, 50, 0);
      count = rng.below(most + 1);
      beats = {};
      if (p.strip_mode) begin
        for (int s = 0; s < p.strips() && s < 10; s++) begin
          longint row0;
          row0 = longint'(s) * p.strip_rows * p.tile_h;
          for (int i = 0; i < count / 4; i++)
          beats.push_back(random_triangle(rng, p, row0, row0 + p.strip_rows * p.tile_h));
          beats.push_back(marker_beat(1'b1, 1'b0));
        end
      end else begin
        for (int i = 0; i < count; i++) beats.push_back(random_triangle(rng, p, 0, p.height));
      end
      beats.push_back(marker_beat(1'b1, 1'b1));
      add_pass(p, beats);
    end
  endfunction
endclass

module tb_bin_chain;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // Design under test
  logic tri_tvalid, tri_tready, tri_tlast;
  logic [TRI_TDATA_WIDTH-1:0] tri_tdata;
  logic [TRI_TUSER_WIDTH-1:0] tri_tuser;
  logic bin_valid, bin_drop, bin_pass_end;
  pass_t bin_pass;
  logic state_write_valid;
  state_write_t state_write;
  logic bin_tri_valid, bin_tri_ready;
  bin_tri_t bin_tri;
  logic bin_hits_valid, bin_hits_ready;
  bin_hits_t bin_hits;
  logic perf_triangle, perf_culled;
  slot_count_t slots_idle;
  logic strip_opened;

  bkn_bin_setup u_bin_setup (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_tri_tvalid       (tri_tvalid),
      .o_tri_tready       (tri_tready),
      .i_tri_tdata        (tri_tdata),
      .i_tri_tuser        (tri_tuser),
      .i_tri_tlast        (tri_tlast),
      .i_bin_valid        (bin_valid),
      .i_bin_copy         ('0),
      .i_bin_pass         (bin_pass),
      .i_bin_drop         (bin_drop),
      .o_bin_pass_end     (bin_pass_end),
      .i_abort            ('0),
      .i_state_write_valid(state_write_valid),
      .i_state_write      (state_write),
      .i_slots_idle       (slots_idle),
      .i_strip_opened     (strip_opened),
      .o_bin_tri_valid    (bin_tri_valid),
      .i_bin_tri_ready    (bin_tri_ready),
      .o_bin_tri          (bin_tri),
      .o_perf_triangle    (perf_triangle),
      .o_perf_culled      (perf_culled)
  );

  bkn_tile_overlap u_tile_overlap (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_bin_valid     (bin_valid),
      .i_bin_pass      (bin_pass),
      .i_bin_tri_valid (bin_tri_valid),
      .o_bin_tri_ready (bin_tri_ready),
      .i_bin_tri       (bin_tri),
      .o_bin_hits_valid(bin_hits_valid),
      .i_bin_hits_ready(bin_hits_ready),
      .o_bin_hits      (bin_hits)
  );

  //--------------------------------------------------------------------------
  // Testbench state
  //--------------------------------------------------------------------------
  typedef enum int {
    CTL_GAP,
    CTL_WRITE,
    CTL_OPEN,
    CTL_DRAIN,
    CTL_DONE
  } control_e;

  tb_rng rng;
  tb_chain_scenario scn;
  string seed_name;
  int unsigned cycle;
  int errors;
  event ticked;

  bit holding, in_reset;
  int gap_percent, stall_percent;
  control_e control;
  int control_wait, write_index;
  tb_pass open_pass;
  int beats_of_item, seen_hits, seen_beats, culled_pulses, triangle_pulses;
  bit seen_tile[int];

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED: %s", message);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic state_write_t state_record(tb_pass p, int index);
    state_write_t w;
    logic [64*NOISE_WORDS-1:0] noise;
    noise = noise_bits(rng);
    w = noise[$bits(state_write_t)-1:0];
    w.bin_copy = 1'b1;
    w.index = STATE_ID_WIDTH'(index);
    w.state.cull = cull_e'(p.cull[index]);
    w.state.front_negative = p.front_negative[index];
    return w;
  endfunction

  // List writer stand-in: four domain slots, opened one per clock for the strips that the chain's
  // tokens start and freed FREE_DELAY clocks after their strip's end token
  localparam int SLOTS = 4;
  localparam int FREE_DELAY = 30;

  int slot_free_q[$];
  int opens_pending, ends_pending, chain_strip, chain_strips;
  bit chain_first;

  function automatic void slots_reset();
    slot_free_q = {};
    opens_pending = 0;
    ends_pending = 0;
    chain_first = 0;
    slots_idle = slot_count_t'(SLOTS);
    strip_opened = 1'b0;
  endfunction

  function automatic void slots_step();
    strip_opened = 1'b0;
    if (opens_pending > 0 && slot_free_q.size() < SLOTS) begin
      if (ends_pending > 0) begin
        slot_free_q.push_back(int'(cycle) + FREE_DELAY);
        ends_pending--;
      end else begin
        slot_free_q.push_back(-1);
      end
      opens_pending--;
      strip_opened = 1'b1;
    end
    while (slot_free_q.size() > 0 && slot_free_q[0] >= 0 && slot_free_q[0] <= int'(cycle))
      void'(slot_free_q.pop_front());
    slots_idle = slot_count_t'(SLOTS - slot_free_q.size());
  endfunction

  // Strip 0 opens with the pass's first beat, each later strip with the token that ends the one before
  function automatic void slots_beat();
    if (!open_pass.strip_mode) return;
    if (chain_first) begin
      opens_pending++;
      chain_first = 0;
    end
    if (bin_hits.kind == BIN_END_STRIP) begin
      int ended;
      ended = -1;
      foreach (slot_free_q[i]) if (ended < 0 && slot_free_q[i] < 0) ended = i;
      if (ended >= 0) slot_free_q[ended] = int'(cycle) + FREE_DELAY;
      else ends_pending++;
      chain_strip++;
      if (chain_strip < chain_strips) opens_pending++;
    end
  endfunction

  // Drive the stream, the pass state and the state table for one cycle
  function automatic void drive();
    slots_step();
    if (!holding) begin
      tri_tvalid = scn.stream_q.size() > 0 && !rng.chance(gap_percent);
      if (tri_tvalid) begin
        tri_tdata = scn.stream_q[0].tdata();
        tri_tuser = scn.stream_q[0].tuser();
        tri_tlast = scn.stream_q[0].last;
      end
    end
    bin_hits_ready = !rng.chance(stall_percent);

    state_write_valid = 1'b0;
    case (control)
      CTL_GAP: begin
        bin_valid = 1'b0;
        // Wait for the list writer's slots, as the command queue waits for its pass to be done
        if (control_wait > 0) control_wait--;
        else if (opens_pending > 0 || slot_free_q.size() > 0) control_wait = 0;
        else if (scn.pass_q.size() == 0) control = CTL_DONE;
        else begin
          open_pass = scn.pass_q.pop_front();
          bin_pass = pass_state(open_pass, rng);
          chain_first = open_pass.strip_mode;
          chain_strip = 0;
          chain_strips = open_pass.strips();
          write_index = 0;
          control = CTL_WRITE;
        end
      end
      CTL_WRITE: begin
        state_write_valid = 1'b1;
        state_write = state_record(open_pass, write_index);
        write_index++;
        if (write_index == STATES) control = CTL_OPEN;
      end
      CTL_OPEN, CTL_DRAIN: bin_valid = 1'b1;
      default: bin_valid = 1'b0;
    endcase
    bin_drop = 1'b0;
  endfunction

  // Check one bin_hits beat against the expected run
  function automatic void check_beat();
    tb_chain_item item;
    int found;
    seen_beats++;
    if (scn.expect_q.size() == 0) begin
      fail($sformatf("unexpected beat kind %0d prim %08x", bin_hits.kind, bin_hits.prim_id));
      return;
    end
    item = scn.expect_q[0];
    if (bin_hits.kind !== item.kind || bin_hits.large_prim !== item.large_prim ||
        bin_hits.prim_id !== item.prim_id) begin
      fail($sformatf(
           "%s: beat of kind %0d prim %08x, expected kind %0d prim %08x",
           item.note,
           bin_hits.kind,
           bin_hits.prim_id,
           item.kind,
           item.prim_id
           ));
      void'(scn.expect_q.pop_front());
      return;
    end
    if (bin_hits.first !== (beats_of_item == 0)) fail($sformatf("%s: first flag", item.note));
    found = 0;
    for (int slot = 0; slot < 4; slot++) begin
      if (bin_hits.hit_valid[slot]) begin
        int tile;
        tile = int'(bin_hits.hit_tile[slot]);
        found++;
        if (!item.expected_tile.exists(tile) || seen_tile.exists(tile))
          fail($sformatf("%s %08x: tile %0d not expected or repeated", item.note, item.prim_id, tile
               ));
        seen_tile[tile] = 1;
      end
    end
    seen_hits += found;
    beats_of_item++;
    if (bin_hits.last) begin
      if (seen_tile.num() != item.expected_tile.num())
        fail($sformatf(
             "%s %08x: %0d of %0d tiles",
             item.note,
             item.prim_id,
             seen_tile.num(),
             item.expected_tile.num()
             ));
      if (item.kind == BIN_END_PASS) begin
        if (control != CTL_DRAIN) fail("pass end token before the stream's TLAST was taken");
        else begin
          control = CTL_GAP;
          control_wait = rng.below(3);
        end
      end
      void'(scn.expect_q.pop_front());
      beats_of_item = 0;
      seen_tile.delete();
    end
  endfunction

  function automatic void observe();
    if (in_reset) return;
    if (tri_tvalid && tri_tready) begin
      void'(scn.stream_q.pop_front());
      holding = 0;
    end else begin
      holding = tri_tvalid;
    end
    if (bin_pass_end) begin
      if (control != CTL_OPEN) fail("pass end while no pass is open");
      control = CTL_DRAIN;
    end
    if (bin_hits_valid && bin_hits_ready) begin
      slots_beat();
      check_beat();
    end
    if (perf_triangle) triangle_pulses++;
    if (perf_culled) culled_pulses++;
  endfunction

  // One process drives at the falling edge and checks just after it
  always @(negedge clk) begin
    if (!in_reset) drive();
    #1;
    observe();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    ->ticked;
  end

  task automatic run(string name);
    int start, idle;
    scn = new(rng);
    scn.build(10, 120);
    control = CTL_GAP;
    control_wait = 0;
    beats_of_item = 0;
    seen_hits = 0;
    seen_beats = 0;
    culled_pulses = 0;
    triangle_pulses = 0;
    seen_tile.delete();
    start = int'(cycle);
    idle  = 0;
    while (idle < 30) begin
      @(ticked);
      if (control == CTL_DONE && scn.expect_q.size() == 0) idle++;
    end
    if (seen_hits != scn.hits) fail($sformatf("%0d hits, expected %0d", seen_hits, scn.hits));
    if (triangle_pulses != scn.triangles || culled_pulses != scn.triangles - scn.kept)
      fail($sformatf(
           "%0d triangle and %0d cull pulses, expected %0d and %0d",
           triangle_pulses,
           culled_pulses,
           scn.triangles,
           scn.triangles - scn.kept
           ));
    $display("[%0d] %s: %0d triangles, %0d kept, %0d hits in %0d beats over %0d cycles", cycle,
             name, scn.triangles, scn.kept, seen_hits, seen_beats, int'(cycle) - start);
  endtask

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "bin_chain";
    rng = new(seed_name);
    errors = 0;
    cycle = 0;
    $display("bin chain test, seed %s", seed_name);
    rst_n = 1'b0;
    in_reset = 1;
    holding = 0;
    tri_tvalid = 1'b0;
    tri_tdata = '0;
    tri_tuser = '0;
    tri_tlast = 1'b0;
    bin_valid = 1'b0;
    bin_drop = 1'b0;
    bin_pass = '0;
    state_write_valid = 1'b0;
    state_write = '0;
    bin_hits_ready = 1'b1;
    control = CTL_DONE;
    slots_reset();
    scn = new(rng);
    repeat (4) @(ticked);
    rst_n = 1'b1;
    in_reset = 0;

    gap_percent = 0;
    stall_percent = 0;
    run("no gaps or stalls");
    gap_percent   = 30;
    stall_percent = 50;
    run("with gaps and stalls");
    gap_percent   = 5;
    stall_percent = 80;
    run("heavy stalls");

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
