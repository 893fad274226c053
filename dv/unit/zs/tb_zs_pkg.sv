// Depth and stencil testbench model

package tb_zs_pkg;

  import bkn_pkg::*;

  // Random numbers from a named seed
  class tb_random;
    longint unsigned state;

    function new(string name);
      state = 64'hCBF2_9CE4_8422_2325;
      for (int index = 0; index < name.len(); index++) begin
        state = (state ^ longint'(name[index])) * 64'h0000_0100_0000_01B3;
      end
      if (state == 0) state = 1;
    endfunction

    function automatic longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function automatic int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(next() % longint'(limit));
    endfunction

    function automatic int range(int low, int high);
      return low + int'(below(int'(high - low + 1)));
    endfunction

    function automatic bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // The specification's compare functions, incoming against stored
  function automatic bit passes(int func, longint unsigned incoming, longint unsigned stored);
    case (func)
      0: return 0;
      1: return incoming < stored;
      2: return incoming == stored;
      3: return incoming <= stored;
      4: return incoming > stored;
      5: return incoming != stored;
      6: return incoming >= stored;
      default: return 1;
    endcase
  endfunction

  // The specification's stencil operations on 8-bit values
  function automatic int stencil_result(int op, int old, int reference);
    case (op)
      1: return 0;
      2: return reference;
      3: return (old == 255) ? 255 : old + 1;
      4: return (old == 0) ? 0 : old - 1;
      5: return (~old) & 255;
      6: return (old + 1) & 255;
      7: return (old + 255) & 255;
      default: return old;
    endcase
  endfunction

  // Slots per bank from the footprints, as the descriptor check gives them
  function automatic int slots_per_bank(int tile_pixels, int samples, int color_bytes,
                                        int depth_bytes);
    int slots;
    slots = 16;
    while (slots > 1 && (tile_pixels * samples * color_bytes * slots > 65536
                         || tile_pixels * samples * depth_bytes * slots > 16384)) begin
      slots = slots / 2;
    end
    return slots;
  endfunction

endpackage
