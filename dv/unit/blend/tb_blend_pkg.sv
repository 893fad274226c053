// Blend testbench reference

package tb_blend_pkg;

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

  // FP16 values are handled exactly as doubles: every sum and product of two
  // FP16 values is representable, so each operation rounds once below.
  function automatic bit f16_is_nan(logic [15:0] value);
    return (value[14:10] == 5'h1F) && (value[9:0] != 0);
  endfunction

  function automatic bit f16_is_inf(logic [15:0] value);
    return (value[14:10] == 5'h1F) && (value[9:0] == 0);
  endfunction

  function automatic real power2(int exponent);
    real result = 1.0;
    if (exponent >= 0) repeat (exponent) result = result * 2.0;
    else repeat (-exponent) result = result / 2.0;
    return result;
  endfunction

  function automatic real f16_value(logic [15:0] value);
    real magnitude;
    if (value[14:10] == 0) magnitude = real'(value[9:0]) * power2(-24);
    else magnitude = real'(1024 + value[9:0]) * power2(int'(value[14:10]) - 25);
    return value[15] ? -magnitude : magnitude;
  endfunction

  // Round a finite non-zero value to FP16, nearest even
  function automatic logic [15:0] f16_round(real value);
    real           magnitude;
    real           unit;
    real           scaled;
    real           fraction;
    int            exponent;
    longint        integral;
    logic   [15:0] result;
    bit            negative;
    negative  = value < 0.0;
    magnitude = negative ? -value : value;
    if (magnitude >= 65520.0) return {negative, 15'h7C00};
    exponent = 0;
    scaled   = magnitude;
    while (scaled >= 2.0) begin
      scaled = scaled / 2.0;
      exponent++;
    end
    while (scaled < 1.0) begin
      scaled = scaled * 2.0;
      exponent--;
    end
    if (exponent < -14) exponent = -14;
    unit = power2(exponent - 10);
    scaled = magnitude / unit;
    integral = longint'($floor(scaled));
    fraction = scaled - real'(integral);
    if ((fraction > 0.5) || ((fraction == 0.5) && integral[0])) integral++;
    if (integral >= 2048) begin
      integral = integral / 2;
      exponent++;
    end
    if (integral < 1024) begin
      result = {negative, 15'(integral)};
    end else if (exponent + 15 >= 31) begin
      result = {negative, 15'h7C00};
    end else begin
      result = {negative, 5'(exponent + 15), 10'(integral - 1024)};
    end
    return result;
  endfunction

  function automatic logic [15:0] f16_add(logic [15:0] a, logic [15:0] b);
    real sum;
    if (f16_is_nan(a) || f16_is_nan(b)) return 16'h7E00;
    if (f16_is_inf(a) && f16_is_inf(b)) return (a == b) ? a : 16'h7E00;
    if (f16_is_inf(a)) return a;
    if (f16_is_inf(b)) return b;
    sum = f16_value(a) + f16_value(b);
    if (sum == 0.0) return (a[15] && b[15]) ? 16'h8000 : 16'h0000;
    return f16_round(sum);
  endfunction

  function automatic logic [15:0] f16_sub(logic [15:0] a, logic [15:0] b);
    return f16_add(a, {~b[15], b[14:0]});
  endfunction

  function automatic logic [15:0] f16_mul(logic [15:0] a, logic [15:0] b);
    bit negative;
    real product;
    logic [15:0] rounded;
    negative = a[15] ^ b[15];
    if (f16_is_nan(a) || f16_is_nan(b)) return 16'h7E00;
    if (f16_is_inf(a) || f16_is_inf(b)) begin
      if ((a[14:0] == 0) || (b[14:0] == 0)) return 16'h7E00;
      return {negative, 15'h7C00};
    end
    if ((a[14:0] == 0) || (b[14:0] == 0)) return {negative, 15'h0000};
    product = f16_value(a) * f16_value(b);
    if ((product < 0.0 ? -product : product) <= power2(-25)) return {negative, 15'h0000};
    rounded = f16_round(product);
    return rounded;
  endfunction

  function automatic bit f16_lt(logic [15:0] a, logic [15:0] b);
    if (f16_is_nan(a) || f16_is_nan(b)) return 0;
    if (f16_is_inf(a) || f16_is_inf(b)) begin
      if (a == b) return 0;
      if (f16_is_inf(a)) return a[15];
      return !b[15];
    end
    return f16_value(a) < f16_value(b);
  endfunction

  function automatic logic [15:0] f16_min(logic [15:0] x, logic [15:0] y);
    return f16_lt(y, x) ? y : x;
  endfunction

  function automatic logic [15:0] f16_max(logic [15:0] x, logic [15:0] y);
    return f16_lt(x, y) ? y : x;
  endfunction

  // Nearest FP16 to u / (2^n - 1), chosen among the neighbours of a first guess by exact distance
  function automatic logic [15:0] unorm_to_f16(int unsigned value, int bits);
    real         scale;
    logic [15:0] guess;
    logic [15:0] best;
    real         best_distance;
    if (value == 0) return 16'h0000;
    scale = real'((1 << bits) - 1);
    guess = f16_round(real'(value) / scale);
    best = guess;
    best_distance = -1.0;
    for (int step = -1; step <= 1; step++) begin
      logic [15:0] candidate;
      real distance;
      candidate = 16'(int'(guess) + step);
      distance  = f16_value(candidate) * scale - real'(value);
      if (distance < 0.0) distance = -distance;
      if ((best_distance < 0.0) || (distance < best_distance)) begin
        best = candidate;
        best_distance = distance;
      end
    end
    return best;
  endfunction

  function automatic int unsigned f16_to_unorm(logic [15:0] value, int bits);
    real    clamped;
    real    scaled;
    real    fraction;
    longint integral;
    if (f16_is_nan(value) || value[15]) return 0;
    if (f16_is_inf(value)) return (1 << bits) - 1;
    clamped = f16_value(value);
    if (clamped > 1.0) clamped = 1.0;
    scaled   = clamped * real'((1 << bits) - 1);
    integral = longint'($floor(scaled));
    fraction = scaled - real'(integral);
    if ((fraction > 0.5) || ((fraction == 0.5) && integral[0])) integral++;
    return int'(integral);
  endfunction

  function automatic logic [15:0] f32_to_f16(logic [31:0] value);
    real magnitude;
    if ((value[30:23] == 8'hFF) && (value[22:0] != 0)) return 16'h7E00;
    if (value[30:23] == 8'hFF) return {value[31], 15'h7C00};
    if (value[30:0] == 0) return {value[31], 15'h0000};
    if (value[30:23] == 0) magnitude = real'(value[22:0]) * power2(-149);
    else magnitude = real'({1'b1, value[22:0]}) * power2(int'(value[30:23]) - 150);
    // Values at or below half the smallest subnormal round to zero
    if (magnitude <= power2(-25)) return {value[31], 15'h0000};
    return f16_round(value[31] ? -magnitude : magnitude);
  endfunction

  function automatic logic [15:0] clamp_unit(logic [15:0] value);
    if (f16_is_nan(value) || value[15]) return 16'h0000;
    if (f16_lt(16'h3C00, value)) return 16'h3C00;
    return value;
  endfunction

  function automatic logic [15:0] factor(blend_factor_e code, int channel, logic [15:0] source[4],
                                         logic [15:0] destination[4], logic [15:0] constant[4]);
    case (code)
      FACTOR_ONE: return 16'h3C00;
      FACTOR_SRC_COLOR: return source[channel];
      FACTOR_ONE_MINUS_SRC_COLOR: return f16_sub(16'h3C00, source[channel]);
      FACTOR_DST_COLOR: return destination[channel];
      FACTOR_ONE_MINUS_DST_COLOR: return f16_sub(16'h3C00, destination[channel]);
      FACTOR_SRC_ALPHA: return source[3];
      FACTOR_ONE_MINUS_SRC_ALPHA: return f16_sub(16'h3C00, source[3]);
      FACTOR_DST_ALPHA: return destination[3];
      FACTOR_ONE_MINUS_DST_ALPHA: return f16_sub(16'h3C00, destination[3]);
      FACTOR_CONSTANT_COLOR: return constant[channel];
      FACTOR_ONE_MINUS_CONSTANT_COLOR: return f16_sub(16'h3C00, constant[channel]);
      FACTOR_CONSTANT_ALPHA: return constant[3];
      FACTOR_ONE_MINUS_CONSTANT_ALPHA: return f16_sub(16'h3C00, constant[3]);
      FACTOR_SRC_ALPHA_SATURATE:
      return (channel == 3) ? 16'h3C00 : f16_min(source[3], f16_sub(16'h3C00, destination[3]));
      default: return 16'h0000;
    endcase
  endfunction

  // One stored sample after blending one shader colour into it
  function automatic logic [63:0] blend_sample(color_format_e format, blend_state_t state,
                                               fp32_t constant32[4], logic [63:0] color,
                                               logic [63:0] stored);
    logic [15:0] source       [4];
    logic [15:0] destination  [4];
    logic [15:0] constant     [4];
    logic [15:0] result       [4];
    logic [63:0] packed_value;
    int          bits         [4];
    int          shift        [4];
    bit          unorm;

    if (format == FORMAT_R32F) begin
      logic [31:0] red;
      red = color[31:0];
      if ((red[30:23] == 8'hFF) && (red[22:0] != 0)) red = 32'h7FC0_0000;
      return state.write_mask[0] ? {stored[63:32], red} : stored;
    end

    unorm = (format == FORMAT_RGBA8) || (format == FORMAT_RGB10A2);
    if (format == FORMAT_RGBA8) begin
      bits  = '{8, 8, 8, 8};
      shift = '{0, 8, 16, 24};
    end else begin
      bits  = '{10, 10, 10, 2};
      shift = '{0, 10, 20, 30};
    end
    for (int channel = 0; channel < 4; channel++) begin
      source[channel]   = color[16*channel+:16];
      constant[channel] = f32_to_f16(constant32[channel]);
      if (unorm) begin
        source[channel] = clamp_unit(source[channel]);
        constant[channel] = clamp_unit(constant[channel]);
        destination[channel] = unorm_to_f16((stored >> shift[channel]) &
                                            ((64'd1 << bits[channel]) - 1), bits[channel]);
      end else begin
        destination[channel] = stored[16*channel+:16];
      end
    end

    for (int channel = 0; channel < 4; channel++) begin
      blend_equation_e equation;
      logic [15:0] source_term;
      logic [15:0] destination_term;
      equation = (channel == 3) ? state.alpha_equation : state.color_equation;
      source_term = f16_mul(
          source[channel],
          factor(
              (channel == 3) ? state.src_alpha : state.src_color,
              channel,
              source,
              destination,
              constant)
      );
      destination_term = f16_mul(
          destination[channel],
          factor(
              (channel == 3) ? state.dst_alpha : state.dst_color,
              channel,
              source,
              destination,
              constant)
      );
      if (!state.enable) begin
        result[channel] = source[channel];
      end else begin
        case (equation)
          EQUATION_SUBTRACT: result[channel] = f16_sub(source_term, destination_term);
          EQUATION_REVERSE_SUBTRACT: result[channel] = f16_sub(destination_term, source_term);
          EQUATION_MIN: result[channel] = f16_min(source[channel], destination[channel]);
          EQUATION_MAX: result[channel] = f16_max(source[channel], destination[channel]);
          default: result[channel] = f16_add(source_term, destination_term);
        endcase
      end
    end

    packed_value = stored;
    for (int channel = 0; channel < 4; channel++) begin
      if (!state.write_mask[channel]) continue;
      if (unorm) begin
        logic [63:0] field_mask;
        field_mask = ((64'd1 << bits[channel]) - 1) << shift[channel];
        packed_value = (packed_value & ~field_mask) |
            ((64'(f16_to_unorm(result[channel], bits[channel])) << shift[channel]) & field_mask);
      end else begin
        packed_value[16*channel+:16] = f16_is_nan(result[channel]) ? 16'h7E00 : result[channel];
      end
    end
    return packed_value;
  endfunction

  // Values that reach every corner of the arithmetic
  function automatic logic [15:0] random_f16(tb_random random);
    case (random.below(
        12
    ))
      0: return 16'h0000;
      1: return 16'h8000;
      2: return 16'h3C00;
      3: return 16'(random.below(1024));
      4: return {1'b0, 5'h1F, 10'(random.range(1, 1023))};
      5: return {random.chance(50) ? 1'b1 : 1'b0, 15'h7C00};
      6: return 16'(random.range(16'h3C01, 16'h7BFF));
      7: return {1'b1, 15'(random.below(16'h3C01))};
      default: return 16'(random.below(16'h3C01));
    endcase
  endfunction

  function automatic logic [31:0] random_f32(tb_random random);
    case (random.below(
        10
    ))
      0: return 32'h0000_0000;
      1: return 32'h7FC0_1234;
      2: return 32'hFF80_0000;
      3: return 32'h3F80_0000;
      4: return 32'(random.next());
      5: return {1'b1, 31'(random.next()) & 31'h3F7F_FFFF};
      6: return 32'h0000_0001 + 32'(random.below(100));
      default: return {2'b00, 30'(random.next()) & 30'h3F7F_FFFF};
    endcase
  endfunction

  function automatic blend_state_t random_blend(tb_random random, bit allow_enable);
    blend_state_t state;
    state.enable = allow_enable && random.chance(80);
    state.src_color = blend_factor_e'(random.below(15));
    state.dst_color = blend_factor_e'(random.below(15));
    state.color_equation = blend_equation_e'(random.below(5));
    state.src_alpha = blend_factor_e'(random.below(15));
    state.dst_alpha = blend_factor_e'(random.below(15));
    state.alpha_equation = blend_equation_e'(random.below(5));
    state.write_mask = random.chance(70) ? 4'hF : 4'(random.below(16));
    return state;
  endfunction

endpackage
