// Generated scenes

package bkn_tb_scene_pkg;

  import bkn_pkg::*;
  import bkn_tb_pkg::*;

  localparam int signed PIXEL = 256;

  // Kept in a class so that Verilator compiles each generator once
  class scene_builder;
    // Depth in [0.25, 1.0) with an occasional value that the clamps must handle
    static function logic [31:0] random_depth(random_source random);
      case (random.range(
          0, 31
      ))
        0: return 32'h7fc0_0000;
        1: return 32'hbf00_0000;
        2: return 32'h3f80_0001;
        default: return 32'h3e80_0000 + (random.next() & 32'h00ff_ffff);
      endcase
    endfunction

    // A triangle of about the given pixel area inside [0, width) x [0, height)
    static function triangle_t random_triangle(
        random_source random, int unsigned width, int unsigned height, int unsigned min_area,
        int unsigned max_area, logic [31:0] prim_id, int unsigned state_count);
      triangle_t   triangle;
      int unsigned area = random.range(min_area, max_area);
      int signed   size = 1;
      int signed   center_x;
      int signed   center_y;
      while (size * size < 2 * area) size++;
      center_x = random.signed_range(0, width * PIXEL - 1);
      center_y = random.signed_range(0, height * PIXEL - 1);
      for (int v = 0; v < 3; v++) begin
        triangle.x[v] = center_x + random.signed_range(-size * PIXEL / 2, size * PIXEL / 2);
        triangle.y[v] = center_y + random.signed_range(-size * PIXEL / 2, size * PIXEL / 2);
        triangle.z[v] = random_depth(random);
      end
      triangle.prim_id  = prim_id;
      triangle.state_id = random.range(0, state_count - 1);
      return triangle;
    endfunction

    static function void random_scene(random_source random, int unsigned count, int unsigned width,
                                      int unsigned height, int unsigned min_area,
                                      int unsigned max_area, int unsigned state_count,
                                      ref stream_beat_t beats[$]);
      for (int i = 0; i < count; i++) begin
        triangle_t triangle = random_triangle(
            random, width, height, min_area, max_area, beats.size(), state_count
        );
        beats.push_back(triangle_beat(triangle, 0, i == count - 1));
      end
    endfunction

    // Push a triangle of at most 8x8 pixels with its corner at (left, top)
    static function void push_small_triangle(random_source random, int signed left,
                                             int signed top, bit last, ref stream_beat_t beats[$]);
      triangle_t triangle;
      triangle.x[0] = left;
      triangle.y[0] = top;
      triangle.x[1] = left + 7 * PIXEL;
      triangle.y[1] = top + random.range(0, 7 * PIXEL);
      triangle.x[2] = left + random.range(0, 7 * PIXEL);
      triangle.y[2] = top + 7 * PIXEL;
      for (int v = 0; v < 3; v++) triangle.z[v] = 32'h3f00_0000;
      triangle.prim_id  = beats.size();
      triangle.state_id = 0;
      beats.push_back(triangle_beat(triangle, 0, last));
    endfunction

    // Small triangles, each inside one tile or across one vertical tile edge
    static function void two_tile_scene(
        random_source random, int unsigned count, int unsigned tiles_x, int unsigned tiles_y,
        int unsigned tile_width, int unsigned tile_height, ref stream_beat_t beats[$]);
      for (int i = 0; i < count; i++) begin
        int signed left = random.range(0, tiles_x * tile_width - 9) * PIXEL;
        int signed top = (random.range(
            0, tiles_y - 1
        ) * tile_height + random.range(
            0, tile_height - 8
        )) * PIXEL;
        push_small_triangle(random, left, top, i == count - 1, beats);
      end
    endfunction

    // Triangles in mesh order: each lies in the 16x16 tile of a cursor, which steps to a
    // neighbouring tile about once in ten triangles
    static function void mesh_walk_scene(random_source random, int unsigned count,
                                         int unsigned tiles_x, int unsigned tiles_y,
                                         ref stream_beat_t beats[$]);
      int unsigned cursor_x = 0;
      int unsigned cursor_y = 0;
      for (int i = 0; i < count; i++) begin
        int signed left;
        int signed top;
        if (random.range(0, 9) == 0) begin
          case (random.range(0, 3))
            0: cursor_x = (cursor_x + 1 < tiles_x) ? cursor_x + 1 : cursor_x - 1;
            1: cursor_x = (cursor_x > 0) ? cursor_x - 1 : cursor_x + 1;
            2: cursor_y = (cursor_y + 1 < tiles_y) ? cursor_y + 1 : cursor_y - 1;
            default: cursor_y = (cursor_y > 0) ? cursor_y - 1 : cursor_y + 1;
          endcase
        end
        left = (cursor_x * 16 + random.range(0, (cursor_x == tiles_x - 1) ? 7 : 15)) * PIXEL;
        top = (cursor_y * 16 + random.range(0, 8)) * PIXEL;
        push_small_triangle(random, left, top, i == count - 1, beats);
      end
    endfunction

    // Squares of one tile split along a diagonal, so every shared edge lies on a tile boundary
    static function void tile_mesh_scene(int unsigned columns, int unsigned rows,
                                         int unsigned tile_width, int unsigned tile_height,
                                         bit last, ref stream_beat_t beats[$]);
      for (int row = 0; row < rows; row++) begin
        for (int column = 0; column < columns; column++) begin
          triangle_t upper;
          triangle_t lower;
          int signed x0 = column * tile_width * PIXEL;
          int signed y0 = row * tile_height * PIXEL;
          int signed x1 = x0 + tile_width * PIXEL;
          int signed y1 = y0 + tile_height * PIXEL;
          upper.x = '{x0, x1, x1};
          upper.y = '{y0, y0, y1};
          lower.x = '{x0, x1, x0};
          lower.y = '{y0, y1, y1};
          for (int v = 0; v < 3; v++) begin
            upper.z[v] = 32'h3f00_0000;
            lower.z[v] = 32'h3f00_0000;
          end
          upper.prim_id  = beats.size();
          upper.state_id = 0;
          beats.push_back(triangle_beat(upper, 0, 0));
          lower.prim_id  = beats.size();
          lower.state_id = 0;
          beats.push_back(triangle_beat(lower, 0, last && row == rows - 1 && column == columns - 1
                          ));
        end
      end
    endfunction

    // Group frame triangles by strip as the vertex stage sends them, each group ending with an
    // end_of_strip beat. Strips from ended_strips on are left to TLAST, and a strip whose bit
    // is set in empty_strips is sent as a lone marker.
    static function void strip_scene(ref stream_beat_t frame[$], input int unsigned strip_height,
                                     input int unsigned ended_strips,
                                     input logic [63:0] empty_strips, ref stream_beat_t beats[$]);
      for (int s = 0; s < ended_strips; s++) begin
        int signed top = s * strip_height * PIXEL;
        int signed bottom = (s + 1) * strip_height * PIXEL;
        int unsigned first = beats.size();
        if (!empty_strips[s]) begin
          foreach (frame[i]) begin
            triangle_t triangle = beat_triangle(frame[i]);
            int signed low = triangle.y[0];
            int signed high = triangle.y[0];
            for (int v = 1; v < 3; v++) begin
              if (triangle.y[v] < low) low = triangle.y[v];
              if (triangle.y[v] > high) high = triangle.y[v];
            end
            if (high >= top && low < bottom) begin
              stream_beat_t beat = frame[i];
              beat.tlast = 0;
              beats.push_back(beat);
            end
          end
        end
        if (beats.size() == first) beats.push_back(marker_beat(1, 0));
        else beats[$].tuser[38] = 1'b1;
      end
      beats[$].tlast = 1'b1;
    endfunction

    // A right triangle of legs `size` pixels at the top-left pixel of quad (qx, qy). Size 2
    // covers that pixel alone, size 4 the whole quad and a pixel of each neighbour.
    static function void push_quad_triangle(int unsigned qx, int unsigned qy, int unsigned size,
                                            logic [31:0] prim_id, int unsigned state_id,
                                            logic [31:0] z, bit last, ref stream_beat_t beats[$]);
      triangle_t triangle;
      triangle.x[0] = 2 * qx * PIXEL;
      triangle.y[0] = 2 * qy * PIXEL;
      triangle.x[1] = (2 * qx + size) * PIXEL;
      triangle.y[1] = 2 * qy * PIXEL;
      triangle.x[2] = 2 * qx * PIXEL;
      triangle.y[2] = (2 * qy + size) * PIXEL;
      for (int v = 0; v < 3; v++) triangle.z[v] = z;
      triangle.prim_id  = prim_id;
      triangle.state_id = state_id;
      beats.push_back(triangle_beat(triangle, 0, last));
    endfunction

    // Right triangles of the given area in pixels, in random orientation and position
    static function void sized_scene(random_source random, int unsigned count, int unsigned width,
                                     int unsigned height, int unsigned area,
                                     ref stream_beat_t beats[$]);
      int signed leg = 0;
      while (leg * leg < 2 * area * PIXEL * PIXEL) leg++;
      for (int i = 0; i < count; i++) begin
        triangle_t triangle;
        int signed x = random.signed_range(0, width * PIXEL - leg - 1);
        int signed y = random.signed_range(0, height * PIXEL - leg - 1);
        int signed step_x = random.chance(50) ? leg : -leg;
        int signed step_y = random.chance(50) ? leg : -leg;
        if (step_x < 0) x += leg;
        if (step_y < 0) y += leg;
        triangle.x = '{x, x + step_x, x};
        triangle.y = '{y, y, y + step_y};
        for (int v = 0; v < 3; v++) triangle.z[v] = random_depth(random);
        triangle.prim_id  = beats.size();
        triangle.state_id = 0;
        beats.push_back(triangle_beat(triangle, 0, i == count - 1));
      end
    endfunction

    // The first primitive ID from `first` on whose shader keeps pixel (x, y)
    static function logic [31:0] kept_prim_id(logic [31:0] first, int unsigned state_id,
                                              int unsigned x, int unsigned y);
      logic [63:0] color;
      logic [31:0] depth;
      bit discard;
      for (logic [31:0] prim_id = first; prim_id < first + 64; prim_id++) begin
        shader_function(prim_id, state_id, x, y, 0, color, depth, discard);
        if (!discard) return prim_id;
      end
      return first;
    endfunction
  endclass

  function automatic void push_quad_triangle(int unsigned qx, int unsigned qy, int unsigned size,
                                             logic [31:0] prim_id, int unsigned state_id,
                                             logic [31:0] z, bit last, ref stream_beat_t beats[$]);
    scene_builder::push_quad_triangle(qx, qy, size, prim_id, state_id, z, last, beats);
  endfunction

  function automatic void sized_scene(random_source random, int unsigned count,
                                      int unsigned width, int unsigned height, int unsigned area,
                                      ref stream_beat_t beats[$]);
    scene_builder::sized_scene(random, count, width, height, area, beats);
  endfunction

  function automatic logic [31:0] kept_prim_id(logic [31:0] first, int unsigned state_id,
                                               int unsigned x, int unsigned y);
    return scene_builder::kept_prim_id(first, state_id, x, y);
  endfunction

  function automatic void random_scene(random_source random, int unsigned count, int unsigned width,
                                       int unsigned height, int unsigned min_area,
                                       int unsigned max_area, int unsigned state_count,
                                       ref stream_beat_t beats[$]);
    scene_builder::random_scene(random, count, width, height, min_area, max_area, state_count,
                                beats);
  endfunction

  function automatic void two_tile_scene(
      random_source random, int unsigned count, int unsigned tiles_x, int unsigned tiles_y,
      int unsigned tile_width, int unsigned tile_height, ref stream_beat_t beats[$]);
    scene_builder::two_tile_scene(random, count, tiles_x, tiles_y, tile_width, tile_height, beats);
  endfunction

  function automatic void mesh_walk_scene(random_source random, int unsigned count,
                                          int unsigned tiles_x, int unsigned tiles_y,
                                          ref stream_beat_t beats[$]);
    scene_builder::mesh_walk_scene(random, count, tiles_x, tiles_y, beats);
  endfunction

  function automatic void tile_mesh_scene(int unsigned columns, int unsigned rows,
                                          int unsigned tile_width, int unsigned tile_height,
                                          bit last, ref stream_beat_t beats[$]);
    scene_builder::tile_mesh_scene(columns, rows, tile_width, tile_height, last, beats);
  endfunction

  function automatic void strip_scene(ref stream_beat_t frame[$], input int unsigned strip_height,
                                      input int unsigned ended_strips,
                                      input logic [63:0] empty_strips, ref stream_beat_t beats[$]);
    scene_builder::strip_scene(frame, strip_height, ended_strips, empty_strips, beats);
  endfunction

endpackage
