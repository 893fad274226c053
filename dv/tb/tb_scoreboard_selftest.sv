// Scoreboards against list images built from the model's expected lists

module tb_scoreboard_selftest;

  import bkn_pkg::*;
  import bkn_tb_pkg::*;
  import bkn_tb_model_pkg::*;
  import bkn_tb_scene_pkg::*;
  import bkn_tb_scoreboard_pkg::*;
  import bkn_tb_pass_pkg::*;

  random_source random;
  pass_config_t pass;
  state_config_t states[STATES];

  // Pool units handed out in a shuffled order, as a design might
  int unsigned free_units[$];
  int unsigned open_block;
  int unsigned open_slot;
  int unsigned chunk_of_unit[$];

  function automatic int unsigned take_unit();
    int unsigned index = random.range(0, free_units.size() - 1);
    int unsigned unit = free_units[index];
    free_units.delete(index);
    return unit;
  endfunction

  function automatic int unsigned take_chunk();
    if (chunk_of_unit.size() == 0) begin
      int unsigned unit = take_unit();
      for (int i = 0; i < 4; i++) chunk_of_unit.push_back(4 * unit + i);
    end
    return chunk_of_unit.pop_front();
  endfunction

  // One record slot, in a block of its own order
  function automatic logic [31:0] place_record(logic [255:0] record, logic [31:0] prim_id);
    addr_t block_address;
    if (open_slot == RECORDS_PER_BLOCK) begin
      open_block = take_unit();
      open_slot  = 0;
    end
    block_address = pass.pool_base + addr_t'(open_block) * RECORD_BLOCK_BYTES;
    for (int w = 0; w < 8; w++)
    memory_write32(block_address + addr_t'(32 * open_slot + 4 * w), record[32*w+:32]);
    memory_write32(block_address + addr_t'(448 + 4 * open_slot), prim_id);
    open_slot++;
    return {4'd0, 24'(open_block), 4'(open_slot - 1)};
  endfunction

  function automatic void write_list(addr_t header, bit is_large, int tile_x, int tile_y);
    int count = is_large ? bkn_dpi_large_count(0) : bkn_dpi_tile_count(tile_x, tile_y);
    addr_t chunk_address = 0;
    memory_write32(header, 0);
    memory_write32(header + 40'd4, count);
    for (int index = 0; index < count; index++) begin
      logic [255:0] record;
      logic [ 31:0] prim_id;
      if (index % ENTRIES_PER_CHUNK == 0) begin
        int unsigned chunk = take_chunk();
        logic [31:0] pointer = {1'b1, 31'(chunk)};
        if (index == 0) memory_write32(header, pointer);
        else memory_write32(chunk_address + 40'd124, pointer);
        chunk_address = pass.pool_base + addr_t'(chunk) * CHUNK_BYTES;
        memory_write32(chunk_address + 40'd124, 0);
      end
      if (is_large) begin
        prim_id = bkn_dpi_large_prim(0, index);
        bkn_dpi_large_record(0, index, record);
      end else begin
        prim_id = bkn_dpi_tile_prim(tile_x, tile_y, index);
        bkn_dpi_tile_record(tile_x, tile_y, index, record);
      end
      memory_write32(chunk_address + addr_t'(4 * (index % ENTRIES_PER_CHUNK)), place_record(
                     record, prim_id));
    end
  endfunction

  // The header area and lists of the whole pass, in the specification's formats
  function automatic void write_image();
    memory_clear();
    free_units.delete();
    chunk_of_unit.delete();
    for (int unit = 0; unit < 4096; unit++) free_units.push_back(unit);
    open_slot = RECORDS_PER_BLOCK;
    write_list(pass.header_base, 1, 0, 0);
    for (int y = 0; y < tiles_y_of(pass); y++) begin
      for (int x = 0; x < tiles_x_of(pass); x++)
      write_list(pass.header_base + addr_t'(32 + 8 * (y * tiles_x_of(pass) + x)), 0, x, y);
    end
  endfunction

  function automatic addr_t header_of(int x, int y);
    return pass.header_base + addr_t'(32 + 8 * (y * tiles_x_of(pass) + x));
  endfunction

  // A tile with at least the given number of entries
  function automatic void busy_tile(int minimum, output int tile_x, output int tile_y);
    for (int y = 0; y < tiles_y_of(pass); y++) begin
      for (int x = 0; x < tiles_x_of(pass); x++) begin
        if (bkn_dpi_tile_count(x, y) >= minimum) begin
          tile_x = x;
          tile_y = y;
          return;
        end
      end
    end
    fail("selftest", $sformatf("no tile with %0d entries", minimum));
  endfunction

  // Each corruption must be reported
  function automatic void expect_mismatch(string what);
    int unsigned found;
    errors_expected = 1;
    found = check_lists(pass);
    errors_expected = 0;
    if (found == 0) fail("selftest", {"corruption not reported: ", what});
    else note("selftest", $sformatf("%s: %0d mismatches reported", what, found));
  endfunction

  initial begin
    stream_beat_t beats[$];
    int tile_x;
    int tile_y;
    int other_x;
    int other_y;
    addr_t chunk_address;
    logic [31:0] word;

    random = new({seed_name(), "/selftest"});
    note("selftest", $sformatf("seed %s", seed_name()));
    bkn_dpi_reset();

    // A binned pass in the model alone
    pass = pass_builder::make_pass(256, 128, 0, 1, 32'h55);
    pass.large_threshold = 6;
    foreach (states[s]) states[s] = default_state();
    states[0].depth_enable = 1;
    states[0].depth_func   = 1;
    states[0].depth_write  = 1;
    if (pass_builder::load(pass, states, 0, random) != 0) fail("selftest", "descriptor refused");
    random_scene(random, 400, 256, 128, 4, 3000, 1, beats);
    foreach (beats[i])
    void'(bkn_dpi_push_beat(beats[i].tdata, beats[i].tuser, int'(beats[i].tlast)));
    if (bkn_dpi_finish_pass() != 0) fail("selftest", "no pass open");
    note("selftest", $sformatf(
         "model: %0d triangles, %0d hits, %0d large",
         bkn_dpi_counter(
             1
         ),
         bkn_dpi_counter(
             3
         ),
         bkn_dpi_counter(
             4
         )
         ));

    // A faithful image passes
    write_image();
    if (check_lists(pass) != 0) fail("selftest", "a faithful list image was refused");
    if (scoreboard::entries_checked != bkn_dpi_counter(
            3
        ) || scoreboard::large_entries_checked != bkn_dpi_counter(
            4
        ) || bkn_dpi_counter(
            4
        ) == 0)
      fail("selftest", "not every entry was checked");

    // Two entries of one list swapped
    busy_tile(2, tile_x, tile_y);
    chunk_address = pass.pool_base +
        addr_t'(memory_read32(header_of(tile_x, tile_y)) & 32'h7fff_ffff) * CHUNK_BYTES;
    word = memory_read32(chunk_address);
    memory_write32(chunk_address, memory_read32(chunk_address + 40'd4));
    memory_write32(chunk_address + 40'd4, word);
    expect_mismatch("two entries swapped");

    // An entry count one short
    write_image();
    memory_write32(header_of(tile_x, tile_y) + 40'd4, memory_read32(
                   header_of(tile_x, tile_y) + 40'd4) - 1);
    expect_mismatch("count one short");

    // A record bit flipped
    write_image();
    chunk_address = pass.pool_base +
        addr_t'(memory_read32(header_of(tile_x, tile_y)) & 32'h7fff_ffff) * CHUNK_BYTES;
    word = memory_read32(chunk_address);
    chunk_address = pass.pool_base + addr_t'(word[27:4]) * RECORD_BLOCK_BYTES + addr_t'(32 * word[3:0]);
    memory_write32(chunk_address + 40'd8, memory_read32(chunk_address + 40'd8) ^ 32'h0000_0100);
    expect_mismatch("record bit flipped");

    // Two lists sharing a chunk
    write_image();
    busy_tile(1, other_x, other_y);
    for (int y = tiles_y_of(pass) - 1; y >= 0; y--) begin
      for (int x = tiles_x_of(pass) - 1; x >= 0; x--) begin
        if (bkn_dpi_tile_count(
                x, y
            ) == bkn_dpi_tile_count(
                other_x, other_y
            ) && (x != other_x || y != other_y)) begin
          memory_write32(header_of(x, y), memory_read32(header_of(other_x, other_y)));
          y = -1;
          break;
        end
      end
    end
    expect_mismatch("chunk shared by two lists");

    // A last chunk that points on
    write_image();
    chunk_address = pass.pool_base +
        addr_t'(memory_read32(header_of(tile_x, tile_y)) & 32'h7fff_ffff) * CHUNK_BYTES;
    if (bkn_dpi_tile_count(tile_x, tile_y) <= ENTRIES_PER_CHUNK)
      memory_write32(chunk_address + 40'd124, 32'h8000_0fff);
    else memory_write32(chunk_address + 40'd124, 32'h0);
    expect_mismatch("chain end");

    // A large-list entry dropped
    write_image();
    memory_write32(pass.header_base + 40'd4, memory_read32(pass.header_base + 40'd4) - 1);
    expect_mismatch("large list one short");

    // Images: the model's own stores pass, one changed word does not
    for (int y = 0; y < pass.height; y++) begin
      for (int offset = 0; offset < pass.target_pitch[0]; offset += 4) begin
        automatic addr_t address = pass.target_base[0] + addr_t'(y * pass.target_pitch[0] + offset);
        memory_write32(address, bkn_dpi_mem_read32(longint'(address)));
      end
      for (int offset = 0; offset < pass.depth_pitch; offset += 4) begin
        automatic addr_t address = pass.depth_base + addr_t'(y * pass.depth_pitch + offset);
        memory_write32(address, bkn_dpi_mem_read32(longint'(address)));
      end
    end
    if (check_images(pass) != 0) fail("selftest", "the model's own image was refused");
    memory_write32(pass.target_base[0] + addr_t'(17 * pass.target_pitch[0] + 4 * 33), memory_read32(
                   pass.target_base[0] + addr_t'(17 * pass.target_pitch[0] + 4 * 33)) ^ 32'h1);
    memory_write32(pass.depth_base + addr_t'(100 * pass.depth_pitch + 4 * 200), memory_read32(
                   pass.depth_base + addr_t'(100 * pass.depth_pitch + 4 * 200)) ^ 32'h1);
    errors_expected = 1;
    if (check_images(pass) != 2) begin
      errors_expected = 0;
      fail("selftest", "two changed words not reported as two mismatches");
    end
    errors_expected = 0;

    finish_test();
  end

endmodule
