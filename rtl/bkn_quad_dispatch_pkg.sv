// Quad dispatch types

package bkn_quad_dispatch_pkg;

  import bkn_pkg::*;

  // State fields that dispatch keeps per rendering copy
  typedef struct packed {
    logic [MAX_TARGETS-1:0] blend_enable;
    logic                   writes_depth;
    logic                   may_discard;
  } dispatch_flags_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Words of one return beat in the tile buffer at one word per clock, from the pass's formats
  function automatic interval_t beat_interval(pass_t pass, logic [MAX_TARGETS-1:0] blend_enable,
                                              logic late);
    logic [2:0] words;
    logic [2:0] target_words;
    words = 3'd1;
    for (int target = 0; target < MAX_TARGETS; target++) begin
      if (target <= int'(pass.desc.targets_m1)) begin
        case (pass.desc.samples)
          SAMPLES_2:
          target_words = (pass.desc.target[target].format == FORMAT_RGBA16F) ? 3'd2 : 3'd1;
          SAMPLES_4:
          target_words = (pass.desc.target[target].format == FORMAT_RGBA16F) ? 3'd4 : 3'd2;
          default: target_words = 3'd1;
        endcase
        if ((pass.desc.target[target].format == FORMAT_R32F) && blend_enable[target]) begin
          target_words = (pass.desc.samples == SAMPLES_4) ? 3'd4 : 3'd2;
        end
        if (target_words > words) words = target_words;
      end
    end
    if (late && (pass.desc.samples == SAMPLES_4) && (words < 3'd2)) words = 3'd2;
    return interval_t'(words);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
