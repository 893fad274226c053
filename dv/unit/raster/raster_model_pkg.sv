// Coverage and depth reference model

package raster_model_pkg;

  // Exact values are big integers scaled by a power of two
  localparam int BIG_WIDTH = 512;
  typedef logic signed [BIG_WIDTH-1:0] big_t;

  localparam logic [31:0] ONE = 32'h3F80_0000;
  localparam logic [31:0] D24_SCALE = 32'h4B7F_FFFF;
  localparam longint D24_TOP = 64'd16777215;

  // Exact arithmetic as class methods, so that calls are not expanded inline
  class raster_model;

    // Split a finite FP32 value into sign, integer significand and exponent
    static function void split(input logic [31:0] value, output bit negative,
                               output longint significand, output int exponent);
      int biased;
      biased   = int'(value[30:23]);
      negative = value[31];
      if (biased == 255) $fatal(1, "model: non-finite operand %h", value);
      if (biased == 0) begin
        significand = longint'(value[22:0]);
        exponent = -149;
      end else begin
        significand = longint'({1'b1, value[22:0]});
        exponent = biased - 150;
      end
    endfunction

    static function int top_bit(big_t magnitude);
      for (int n = BIG_WIDTH - 2; n >= 0; n--) begin
        if (magnitude[n]) return n;
      end
      return -1;
    endfunction

    // Round value * 2^exponent (plus a positive fraction below one unit when
    // sticky is set) to FP32, nearest with ties to even. Zero is not handled here.
    static function logic [31:0] to_f32(big_t value, int exponent, bit sticky);
      bit negative;
      big_t magnitude;
      int msb;
      int low;
      int drop;
      big_t kept;
      big_t rest;
      big_t half;
      logic [31:0] result;
      int biased;
      negative = value < 0;
      magnitude = negative ? -value : value;
      msb = top_bit(magnitude);
      if (msb < 0) $fatal(1, "model: rounding of zero");
      low = msb + exponent - 23;
      if (low < -149) low = -149;
      drop = low - exponent;
      if (drop <= 0) begin
        kept = magnitude <<< (-drop);
      end else begin
        kept = magnitude >>> drop;
        rest = magnitude - (kept <<< drop);
        half = big_t'(1) <<< (drop - 1);
        if (rest > half || (rest == half && (sticky || kept[0]))) kept = kept + 1;
      end
      if (kept == (big_t'(1) <<< 24)) begin
        kept = big_t'(1) <<< 23;
        low  = low + 1;
      end
      if (kept < (big_t'(1) <<< 23)) begin
        result = {negative, 8'd0, kept[22:0]};
      end else begin
        biased = low + 150;
        if (biased >= 255) result = {negative, 8'hFF, 23'd0};
        else result = {negative, 8'(biased), kept[22:0]};
      end
      return result;
    endfunction

    // IEEE subtraction, one rounding
    static function logic [31:0] f32_sub(logic [31:0] x, logic [31:0] y);
      bit nx, ny;
      longint mx, my;
      int ex, ey, low;
      big_t sum;
      split(x, nx, mx, ex);
      split(y, ny, my, ey);
      low = (ex < ey) ? ex : ey;
      sum = (nx ? -big_t'(mx) : big_t'(mx)) <<< (ex - low);
      sum = sum - ((ny ? -big_t'(my) : big_t'(my)) <<< (ey - low));
      if (sum == 0) begin
        return (mx == 0 && my == 0 && nx && !ny) ? 32'h8000_0000 : 32'h0;
      end
      return to_f32(sum, low, 1'b0);
    endfunction

    // IEEE multiplication, one rounding
    static function logic [31:0] f32_mul(logic [31:0] x, logic [31:0] y);
      bit nx, ny;
      longint mx, my;
      int ex, ey;
      big_t product;
      split(x, nx, mx, ex);
      split(y, ny, my, ey);
      if (mx == 0 || my == 0) return {nx ^ ny, 31'd0};
      product = big_t'(mx) * big_t'(my);
      if (nx ^ ny) product = -product;
      return to_f32(product, ex + ey, 1'b0);
    endfunction

    // IEEE 1/x for positive x, one rounding
    static function logic [31:0] f32_recip(logic [31:0] x);
      bit nx;
      longint mx;
      int ex;
      big_t numerator;
      big_t quotient;
      big_t remainder;
      split(x, nx, mx, ex);
      if (nx || mx == 0) $fatal(1, "model: reciprocal of %h", x);
      numerator = big_t'(1) <<< 100;
      quotient  = numerator / big_t'(mx);
      remainder = numerator - quotient * big_t'(mx);
      return to_f32(quotient, -100 - ex, remainder != 0);
    endfunction

    // Integer to FP32, one rounding
    static function logic [31:0] int_to_f32(longint value);
      if (value == 0) return 32'h0;
      return to_f32(big_t'(value), 0, 1'b0);
    endfunction

    // Exact c + a*dx + b*dy as value * 2^exponent
    static function void exact_sum(input logic [31:0] c, input logic [31:0] a, input logic [31:0] b,
                                   input longint dx, input longint dy, output big_t value,
                                   output int exponent);
      bit nc, na, nb;
      longint mc, ma, mb;
      int ec, ea, eb, low;
      big_t term;
      split(c, nc, mc, ec);
      split(a, na, ma, ea);
      split(b, nb, mb, eb);
      low = ec;
      if (ea < low) low = ea;
      if (eb < low) low = eb;
      value = (nc ? -big_t'(mc) : big_t'(mc)) <<< (ec - low);
      term = big_t'(ma) * big_t'(dx);
      value = value + ((na ? -term : term) <<< (ea - low));
      term = big_t'(mb) * big_t'(dy);
      value = value + ((nb ? -term : term) <<< (eb - low));
      exponent = low;
    endfunction

    static function logic [31:0] fused_f32(logic [31:0] c, logic [31:0] a, logic [31:0] b,
                                           longint dx, longint dy);
      big_t value;
      int   exponent;
      exact_sum(c, a, b, dx, dy, value, exponent);
      // An exact zero sum is +0, whatever the signs of its terms
      if (value == 0) return 32'h0;
      return to_f32(value, exponent, 1'b0);
    endfunction

    // Exact sum rounded to the nearest integer, ties to even, clamped for D24
    static function longint fused_d24(logic [31:0] c, logic [31:0] a, logic [31:0] b, longint dx,
                                      longint dy);
      big_t value;
      int   exponent;
      big_t whole;
      big_t rest;
      big_t half;
      exact_sum(c, a, b, dx, dy, value, exponent);
      if (exponent >= 0) begin
        whole = value <<< exponent;
      end else begin
        whole = value >>> (-exponent);
        rest  = value - (whole <<< (-exponent));
        half  = big_t'(1) <<< (-exponent - 1);
        if (rest > half || (rest == half && whole[0])) whole = whole + 1;
      end
      if (whole < 0) return 0;
      if (whole > big_t'(D24_TOP)) return D24_TOP;
      return longint'(whole);
    endfunction

    static function logic [31:0] clamp_d32(logic [31:0] z);
      if (z[31]) return 32'h0;
      if (z > ONE) return ONE;
      return z;
    endfunction

    // Edge function and fill rule
    static function longint edge_value(longint xa, longint ya, longint xb, longint yb, longint px,
                                       longint py);
      return (xb - xa) * (py - ya) - (yb - ya) * (px - xa);
    endfunction

    static function bit top_left(longint xa, longint ya, longint xb, longint yb);
      return (yb - ya) < 0 || ((yb - ya) == 0 && (xb - xa) > 0);
    endfunction

    static function bit sample_covered(longint x[3], longint y[3], longint px, longint py);
      for (int k = 0; k < 3; k++) begin
        longint e;
        int n;
        n = (k + 1) % 3;
        e = edge_value(x[k], y[k], x[n], y[n], px, py);
        if (!(e > 0 || (e == 0 && top_left(x[k], y[k], x[n], y[n])))) return 0;
      end
      return 1;
    endfunction

    static function int samples_per_pixel(int samples_code);
      return (samples_code == 1) ? 2 : (samples_code == 2) ? 4 : 1;
    endfunction

    static function int offset_x(int samples_code, int s);
      int table4[4] = '{-32, 96, -96, 32};
      if (samples_code == 1) return (s == 0) ? 64 : -64;
      if (samples_code == 2) return table4[s];
      return 0;
    endfunction

    static function int offset_y(int samples_code, int s);
      int table4[4] = '{-96, -32, 32, 96};
      if (samples_code == 1) return (s == 0) ? 64 : -64;
      if (samples_code == 2) return table4[s];
      return 0;
    endfunction

    // Depth plane of a triangle for one tile
    static function void depth_plane(input longint x[3], input longint y[3],
                                     input logic [31:0] z[3], input bit d24, input longint tile_x0,
                                     input longint tile_y0, output logic [31:0] c,
                                     output logic [31:0] a, output logic [31:0] b);
      logic [31:0] d1, d2, nx, ny, r, z0;
      longint area;
      d1 = f32_sub(z[1], z[0]);
      d2 = f32_sub(z[2], z[0]);
      nx = fused_f32(32'h0, d1, d2, y[2] - y[0], -(y[1] - y[0]));
      ny = fused_f32(32'h0, d2, d1, x[1] - x[0], -(x[2] - x[0]));
      area = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0]);
      r = f32_recip(int_to_f32(area));
      a = f32_mul(nx, r);
      b = f32_mul(ny, r);
      z0 = z[0];
      if (d24) begin
        z0 = f32_mul(z0, D24_SCALE);
        a  = f32_mul(a, D24_SCALE);
        b  = f32_mul(b, D24_SCALE);
      end
      c = fused_f32(z0, a, b, tile_x0 - x[0], tile_y0 - y[0]);
    endfunction

  endclass

endpackage
