// Reference model DPI smoke test

module tb_model_dpi;

  `include "bkn_model_dpi.svh"

  localparam longint DESC_ADDRESS = 64'h1000;
  localparam longint STATE_ADDRESS = 64'h10000;
  localparam longint TARGET_ADDRESS = 64'h2000_0000;
  localparam int BEAT_LISTED = 3;
  localparam int BEAT_LARGE = 4;

  int checks = 0;
  int failures = 0;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      failures++;
      $display("  FAIL: %s", message);
    end
  endtask

  // Test shader written from its definition, compared with the model's
  function automatic int unsigned shader_mix(input int unsigned value);
    int unsigned mixed = value;
    mixed = mixed ^ (mixed >> 16);
    mixed = mixed * 32'h7FEB352D;
    mixed = mixed ^ (mixed >> 15);
    mixed = mixed * 32'h846CA68B;
    mixed = mixed ^ (mixed >> 16);
    return mixed;
  endfunction

  function automatic bit [15:0] shader_channel(input bit [15:0] bits);
    return {bits[15] & bits[14], 1'b0, bits[13:0]};
  endfunction

  function automatic bit [127:0] shader(input int unsigned prim_id, input int unsigned state_id,
                                        input int unsigned x, input int unsigned y,
                                        input int unsigned target);
    int unsigned position = {4'd0, state_id[5:0], y[10:0], x[10:0]};
    int unsigned pixel = shader_mix(prim_id ^ shader_mix(position));
    int unsigned low = shader_mix(pixel + 32'h9E3779B9 * (2 * target + 1));
    int unsigned high = shader_mix(low ^ 32'h85EBCA6B);
    int unsigned depth_hash = shader_mix(pixel ^ 32'h27D4EB2F);
    int unsigned discard_hash = shader_mix(pixel ^ 32'h165667B1);
    bit [63:0] color;
    bit [31:0] depth;
    bit discard;

    color = {
      shader_channel(high[31:16]),
      shader_channel(high[15:0]),
      shader_channel(low[31:16]),
      shader_channel(low[15:0])
    };
    case (depth_hash[31:28])
      4'hF: depth = 32'h3F80_0000 + {29'd0, depth_hash[2:0]};
      4'hE: depth = 32'h7FC0_0000 | {24'd0, depth_hash[7:0]};
      4'hD: depth = 32'hBF00_0000 | {16'd0, depth_hash[15:0]};
      default: depth = 32'h3E80_0000 + {8'd0, depth_hash[23:0]};
    endcase
    discard = prim_id[31] | (discard_hash[2:0] == 3'd0);
    return {31'd0, discard, depth, color};
  endfunction

  function automatic bit [255:0] beat_data(input int x[3], input int y[3], input int unsigned z);
    bit [255:0] data = '0;
    for (int vertex = 0; vertex < 3; vertex++) begin
      data[80*vertex+:24] = x[vertex][23:0];
      data[80*vertex+24+:24] = y[vertex][23:0];
      data[80*vertex+48+:32] = z;
    end
    return data;
  endfunction

  // Descriptor and state table of the fan pass, written into the model's memory
  task automatic write_fan_pass();
    int unsigned descriptor[64];
    int unsigned state[16];

    descriptor = '{default: 0};
    descriptor[0] = 32'h44;
    descriptor[1] = 31 | (31 << 16);
    descriptor[3] = 32 | (32 << 16);
    descriptor[6] = STATE_ADDRESS[31:0];
    descriptor[7] = 63 << 8;
    descriptor[8] = 32'h0010_0000;
    descriptor[10] = 1 << 22;
    descriptor[11] = 32'h0100_0000;
    descriptor[13] = 1 << 22;
    descriptor[14] = 32'h0200_0000;
    descriptor[16] = 32'hFFFF_FF00;
    descriptor[17] = 32'h1000_0000;
    descriptor[19] = 256;
    descriptor[24] = TARGET_ADDRESS[31:0];
    descriptor[26] = 256;
    for (int word = 0; word < 64; word++)
      bkn_dpi_mem_write32(DESC_ADDRESS + 4 * word, descriptor[word]);

    state = '{default: 0};
    state[0] = 1 << 8;
    state[1] = 7 | (6 << 9);
    state[2] = 32'hFFFF;
    state[3] = state[1];
    state[4] = state[2];
    for (int target = 0; target < 4; target++) state[5+target] = 32'hF << 24;
    for (int word = 0; word < 16; word++)
      bkn_dpi_mem_write32(STATE_ADDRESS + 4 * word, state[word]);
  endtask

  initial begin
    int ring[8][2];
    int expected_top_right[4];
    bit [2047:0] descriptor;
    bit [32767:0] states;
    bit [255:0] record;
    bit [127:0] shaded;
    bit [63:0] value;
    int wrong;

    ring = '{'{8, 8}, '{16, 8}, '{24, 8}, '{24, 16}, '{24, 24}, '{16, 24}, '{8, 24}, '{8, 16}};
    expected_top_right = '{0, 1, 2, 7};

    $display("model_dpi: fan around a tile corner through DPI-C");
    bkn_dpi_reset();
    write_fan_pass();
    check(bkn_dpi_begin_pass(DESC_ADDRESS) == 0, "descriptor refused");
    for (int index = 0; index < 8; index++) begin
      int next;
      int x[3];
      int y[3];
      next = (index + 1) % 8;
      x = '{4096, 256 * ring[index][0], 256 * ring[next][0]};
      y = '{4096, 256 * ring[index][1], 256 * ring[next][1]};
      check(bkn_dpi_push_beat(beat_data(x, y, 32'h3F00_0000), {8'd0, index[31:0]}, int'(index == 7)
            ) == BEAT_LISTED, $sformatf("triangle %0d not listed", index));
    end
    check(bkn_dpi_finish_pass() == 0, "finish refused");

    $display("model_dpi: lists and records");
    check(bkn_dpi_domains() == 1, "domain count");
    check(bkn_dpi_tile_count(0, 0) == 2 && bkn_dpi_tile_count(0, 1) == 4 && bkn_dpi_tile_count(1, 1
          ) == 8, "tile list lengths");
    check(bkn_dpi_tile_count(1, 0) == 4, "tile (1, 0) length");
    for (int index = 0; index < 4; index++)
    check(bkn_dpi_tile_prim(1, 0, index) == expected_top_right[index], $sformatf(
          "tile (1, 0) entry %0d", index));
    bkn_dpi_tile_record(0, 0, 0, record);
    check(record[23:0] == 4096 && record[47:24] == 4096 && record[79:48] == 32'h3F00_0000,
          "record vertex 0");
    check(record[103:80] == 2048 && record[127:104] == 2048 && record[183:160] == 4096,
          "record vertices 1 and 2");
    check(record[245:240] == 0 && record[246] == 1 && record[255:247] == 0,
          "record state and facing");

    $display("model_dpi: samples and stored pixels");
    wrong = 0;
    for (int y = 0; y < 32; y++)
    for (int x = 0; x < 32; x++)
    for (int sample = 0; sample < 2; sample ++)
    if (bkn_dpi_stencil(x, y, sample) != int'(x >= 8 && x < 24 && y >= 8 && y < 24)) wrong++;
    check(wrong == 0, $sformatf("%0d samples not hit exactly once", wrong));
    wrong = 0;
    for (int y = 0; y < 32; y++)
    for (int x = 0; x < 32; x++) begin
      bkn_dpi_pixel(0, x, y, value);
      if (value[31:0] != bkn_dpi_mem_read32(TARGET_ADDRESS + 256 * y + 4 * x)) wrong++;
    end
    check(wrong == 0, $sformatf("%0d stored pixels differ from the resolved ones", wrong));

    $display("model_dpi: list image read back");
    check(bkn_dpi_write_list_image() == 0, "list image does not fit");
    bkn_dpi_collect_clear();
    check(bkn_dpi_collect_domain(0) == 0, "malformed list image");
    check(bkn_dpi_compare_lists() == 0, "list image differs");
    bkn_dpi_design_write32(64'h0100_0000 + 32 + 4, 3);
    bkn_dpi_collect_clear();
    check(bkn_dpi_collect_domain(0) == 0, "lengthened list not readable");
    check(bkn_dpi_compare_lists() == 1, "lengthened list not reported");
    bkn_dpi_design_clear();
    bkn_dpi_collect_clear();
    void'(bkn_dpi_collect_domain(0));
    check(bkn_dpi_compare_lists() == 4, "empty image not reported on every listed tile");

    $display("model_dpi: large triangle, descriptor given directly");
    descriptor = '0;
    states = '0;
    descriptor[31:0] = 32'h80 | (2 << 8);
    descriptor[63:32] = 63 | (63 << 16);
    descriptor[127:96] = 64 | (64 << 16);
    descriptor[191:160] = 2;
    descriptor[223:192] = STATE_ADDRESS[31:0];
    descriptor[287:256] = 32'h0010_0000;
    descriptor[351:320] = 1 << 22;
    descriptor[383:352] = 32'h0100_0000;
    descriptor[447:416] = 1 << 22;
    descriptor[479:448] = 32'h0200_0000;
    descriptor[543:512] = 32'hFFFF_FF00;
    descriptor[575:544] = 32'h1000_0000;
    descriptor[639:608] = 512;
    descriptor[671:640] = 32'h3F80_0000;
    descriptor[799:768] = TARGET_ADDRESS[31:0];
    descriptor[831:800] = 2 << 8;
    descriptor[863:832] = 512;
    states[31:0] = 32'h9B;
    states[191:160] = 32'hF << 24;
    check(bkn_dpi_begin_pass_words(descriptor, states) == 0, "descriptor refused");
    check(bkn_dpi_push_beat(
          beat_data('{0, 32768, 0}, '{0, 0, 32768}, 32'h3F00_0000), {8'd0, 32'd42}, 1
          ) == BEAT_LARGE, "triangle not in the large list");
    check(bkn_dpi_finish_pass() == 0, "finish refused");
    check(bkn_dpi_large_count(0) == 1 && bkn_dpi_large_prim(0, 0) == 42, "large list");
    bkn_dpi_large_record(0, 0, record);
    check(record[103:80] == 32768 && record[246] == 1, "large record");
    check(bkn_dpi_tile_count(3, 3) == 0, "large triangle in a tile list");
    check(bkn_dpi_counter(4) == 1 && bkn_dpi_counter(2) == 0, "counters");
    wrong = 0;
    for (int y = 0; y < 64; y++)
    for (int x = 0; x < 64; x++) begin
      bkn_dpi_sample_color(0, x, y, 0, value);
      shaded = shader(42, 0, x, y, 0);
      if (bkn_dpi_depth(x, y, 0) != 32'h3F00_0000 || value != shaded[63:0]) wrong++;
    end
    check(wrong == 0, $sformatf("%0d samples with a wrong depth or colour", wrong));

    $display("model_dpi: shader and single operations");
    wrong = 0;
    for (int index = 0; index < 2000; index++) begin
      int unsigned prim_id;
      int state_id;
      int x;
      int y;
      int target;
      prim_id = $urandom;
      state_id = $urandom_range(63);
      x = $urandom_range(2047);
      y = $urandom_range(2047);
      target = $urandom_range(3);
      bkn_dpi_shader(prim_id, state_id, x, y, target, shaded);
      if (shaded != shader(prim_id, state_id, x, y, target)) wrong++;
    end
    check(wrong == 0, $sformatf("%0d shader outputs differ from the SV definition", wrong));
    bkn_dpi_blend(0, 32'h0101_1023, 128'h0, 64'h3400, 64'hAABB_CC40, value);
    check(value == 64'hAABB_CC80, $sformatf("blend gave %h", value));
    check(bkn_dpi_depth_sum(32'h4AFF_FFFF, 0, 0, 32, 32, 1) == 8388608, "D24 tie");
    bkn_dpi_resolve(2, 2, {128'd0, 64'h3800, 64'h3C00}, value);
    check(value == 64'h3A00, $sformatf("resolve gave %h", value));

    $display("%0d checks, %0d failed", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", failures);
    if (failures != 0) $fatal(1, "model_dpi failed");
    $finish;
  end

endmodule
