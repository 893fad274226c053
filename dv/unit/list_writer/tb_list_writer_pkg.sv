// List writer testbench model

package tb_list_writer_pkg;

  import bkn_pkg::*;

  // Small deterministic generator, seeded from the test's seed name
  class lw_random;
    longint unsigned state;

    function new(string name);
      state = 64'hcbf29ce484222325;
      for (int i = 0; i < name.len(); i++) begin
        state = (state ^ longint'(name[i])) * 64'h100000001b3;
      end
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    // Uniform in [0, n)
    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return int'(next() % longint'(n));
    endfunction

    function bit percent(int unsigned p);
      return below(100) < p;
    endfunction

    function logic [255:0] wide();
      return {next(), next(), next(), next()};
    endfunction
  endclass

  // Expected contents of one tile list or the large list
  class lw_list;
    int tris[$];
  endclass

  // Expected contents of one ordering domain
  class lw_domain;
    int index;
    int first_tile;
    int tiles;
    bit final_domain;
    lw_list large_list;
    lw_list lists[int];
    int recorded[$];
    int last_hit_beat;
    int end_beat;

    function new(int index, int first_tile, int tiles);
      this.index = index;
      this.first_tile = first_tile;
      this.tiles = tiles;
      large_list = new();
      last_hit_beat = -1;
      end_beat = -1;
    endfunction

    function lw_list list(int tile);
      if (!lists.exists(tile)) lists[tile] = new();
      return lists[tile];
    endfunction
  endclass

  // One binning pass: its descriptor fields, beats and expected domains
  class lw_pass;
    int number;
    copy_t copy;
    bit strip;
    int tiles_x;
    int tiles_y;
    int strip_rows;
    int strips;
    int tiles;
    longint unsigned pool_base;
    int pool_units;
    longint unsigned header_base;
    longint unsigned header_bytes;
    int stride;
    bin_hits_t beats[$];
    int beat_tri[$];
    record_t tri_record[$];
    prim_id_t tri_prim[$];
    lw_domain domains[$];
    int tile_hits;
    int large_entries;
    int triangles;

    function pass_t descriptor();
      pass_t p;
      p = '0;
      p.desc.strip_mode = strip;
      p.desc.strip_rows = 8'(strip_rows);
      p.desc.pool_base = addr_t'(pool_base);
      p.desc.pool_bytes = 32'(pool_units * POOL_UNIT_BYTES);
      p.desc.header_base = addr_t'(header_base);
      p.desc.header_bytes = 32'(header_bytes);
      p.derived.tiles_x = 8'(tiles_x);
      p.derived.tiles_y = 8'(tiles_y);
      p.derived.tiles = 15'(tiles);
      p.derived.strips = 8'(strips);
      p.derived.strip_header_stride = 32'(stride);
      return p;
    endfunction

    function longint unsigned area(int index);
      return header_base + (strip ? longint'(index) * longint'(stride) : 0);
    endfunction
  endclass

endpackage
