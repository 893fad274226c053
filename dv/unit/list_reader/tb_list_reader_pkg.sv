// List reader testbench model

package tb_list_reader_pkg;

  import bkn_pkg::*;

  // Deterministic generator seeded from the test's seed name
  class lr_random;
    longint unsigned state;

    function new(string name);
      state = 64'h9e3779b97f4a7c15;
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

    // Uniform in [low, high]
    function int between(int low, int high);
      if (high <= low) return low;
      return low + int'(below(high - low + 1));
    endfunction

    function bit percent(int unsigned p);
      return below(100) < p;
    endfunction

    function logic [255:0] wide();
      return {next(), next(), next(), next()};
    endfunction
  endclass

  // Tile test of the specification: every edge is non-negative at some corner of the closed tile
  function automatic bit tile_test(longint vx[3], longint vy[3], int tile_x, int tile_y, int width,
                                   int height);
    longint corner_x[2], corner_y[2];
    corner_x[0] = 256 * longint'(tile_x) * width;
    corner_x[1] = 256 * longint'(tile_x + 1) * width;
    corner_y[0] = 256 * longint'(tile_y) * height;
    corner_y[1] = 256 * longint'(tile_y + 1) * height;
    for (int e = 0; e < 3; e++) begin
      int b;
      longint best;
      b = (e + 1) % 3;
      best = -(longint'(1) << 62);
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          longint value;
          value = (vx[b] - vx[e]) * (corner_y[j] - vy[e]) - (vy[b] - vy[e]) * (corner_x[i] - vx[e]);
          if (value > best) best = value;
        end
      end
      if (best < 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int morton_code(int x, int y);
    int code;
    code = 0;
    for (int i = 0; i < 8; i++) begin
      code |= ((x >> i) & 1) << (2 * i);
      code |= ((y >> i) & 1) << (2 * i + 1);
    end
    return code;
  endfunction

  // One triangle of a domain, with the place of its record relative to the domain's first unit
  class lr_triangle;
    int number;
    bit is_large;
    logic [255:0] record;
    logic [31:0] prim_id;
    longint vx[3];
    longint vy[3];
    int unit;
    int slot;
  endclass

  // A tile list or the large list: triangle numbers and the chunks that hold them
  class lr_list;
    int tris  [$];
    int chunks[$];
  endclass

  // One ordering domain, built in memory only once its pool units are free
  class lr_domain;
    int id;
    int pass_number;
    copy_t copy;
    int index;
    bit strip;
    bit final_segment;
    int first_row;
    int rows;
    int first_tile;
    int tiles;
    longint area;
    int units_needed;
    int pool_start;
    int pool_end;
    lr_triangle tris[$];
    lr_list lists[int];
    lr_list large_list;
    int order[$];
    int long_tile;
    int tiles_ended;
    bit committed;

    function new();
      large_list = new();
    endfunction

    function lr_list list(int tile);
      if (!lists.exists(tile)) lists[tile] = new();
      return lists[tile];
    endfunction
  endclass

  // One pass: its state copy and the domains still to build
  class lr_pass;
    int number;
    copy_t copy;
    pass_t pass;
    int tiles_x;
    int tiles_y;
    int width;
    int height;
    bit strip;
    int strip_rows;
    int strips;
    int segments;
    string order;
    longint pool_base;
    int pool_units;
    longint header_base;
    longint stride;
    int bump;
    int units_in_use;
    int domains_total;
    int domains_built;
    int domains_released;
    int jobs_total;
    int ends_seen;
  endclass

  // One tile from its job to its end: the pairs it must produce, in its own order, and the
  // state of its slot
  class lr_tile;
    tile_job_t job;
    bkn_tile_sched_pkg::job_mark_t mark;
    pair_t expect_pairs[$];
    lr_pass owner;
    lr_domain domain;
    int number;
    bit is_long;
    longint unsigned ready_at;
    lr_tile wait_for;
    bit started;
    bit ended;
    longint unsigned started_at;
    int ends_while_open;
  endclass

endpackage
