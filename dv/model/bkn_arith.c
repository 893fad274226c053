/* Reference model arithmetic */

#include "bkn_arith.h"

#include <fenv.h>
#include <float.h>
#include <stdlib.h>
#include <string.h>

#if !defined(FLT_EVAL_METHOD) || FLT_EVAL_METHOD != 0
#error "the model needs single operations evaluated in their own precision (no x87)"
#endif

typedef struct {
  int precision;
  int bias;
  int width;
} float_format;

static const float_format format_f16 = {11, 15, 16};
static const float_format format_f32 = {24, 127, 32};

enum { KIND_ZERO, KIND_FINITE, KIND_INFINITE, KIND_NAN };

typedef struct {
  int kind;
  int sign;
  uint64_t significand;
  int exponent;
} unpacked;

/* Exact sums are held as 384-bit two's complement integers in units of 2^-160 */
#define EXACT_WORDS 6
#define EXACT_LSB (-160)

typedef struct {
  uint64_t word[EXACT_WORDS];
} exact_sum;

static unpacked unpack(uint32_t bits, const float_format *format)
{
  unpacked value;
  int fraction_bits = format->precision - 1;
  int exponent_bits = format->width - format->precision;
  uint32_t fraction = bits & ((1u << fraction_bits) - 1);
  uint32_t biased = (bits >> fraction_bits) & ((1u << exponent_bits) - 1);
  uint32_t biased_max = (1u << exponent_bits) - 1;

  value.sign = (int)((bits >> (format->width - 1)) & 1u);
  value.significand = 0;
  value.exponent = 0;
  if (biased == biased_max) {
    value.kind = fraction ? KIND_NAN : KIND_INFINITE;
  } else if (biased == 0 && fraction == 0) {
    value.kind = KIND_ZERO;
  } else if (biased == 0) {
    value.kind = KIND_FINITE;
    value.significand = fraction;
    value.exponent = 1 - format->bias - fraction_bits;
  } else {
    value.kind = KIND_FINITE;
    value.significand = fraction | (1u << fraction_bits);
    value.exponent = (int)biased - format->bias - fraction_bits;
  }
  return value;
}

static uint32_t sign_bit(const float_format *format, int sign)
{
  return sign ? (1u << (format->width - 1)) : 0u;
}

static uint32_t infinity(const float_format *format, int sign)
{
  uint32_t biased_max = (1u << (format->width - format->precision)) - 1;
  return sign_bit(format, sign) | (biased_max << (format->precision - 1));
}

static int top_bit(const uint64_t *words, int count)
{
  for (int index = count - 1; index >= 0; index--) {
    if (words[index]) {
      int bit = 63;
      while (!((words[index] >> bit) & 1u)) bit--;
      return index * 64 + bit;
    }
  }
  return -1;
}

static int bit_at(const uint64_t *words, int count, int position)
{
  if (position < 0 || position >= count * 64) return 0;
  return (int)((words[position / 64] >> (position % 64)) & 1u);
}

/* Read width bits (at most 63) from position low upwards */
static uint64_t bits_at(const uint64_t *words, int count, int low, int width)
{
  uint64_t result = 0;
  for (int bit = width - 1; bit >= 0; bit--) result = (result << 1) | (uint64_t)bit_at(words, count, low + bit);
  return result;
}

static int any_below(const uint64_t *words, int count, int limit)
{
  if (limit <= 0) return 0;
  if (limit > count * 64) limit = count * 64;
  int full = limit / 64;
  for (int index = 0; index < full; index++)
    if (words[index]) return 1;
  int rest = limit % 64;
  if (rest && (words[full] & ((1ull << rest) - 1))) return 1;
  return 0;
}

/* Round sign * words * 2^lsb_exponent once to the format, nearest even */
static uint32_t round_to_format(int sign, const uint64_t *words, int count, int lsb_exponent,
                                const float_format *format)
{
  int top = top_bit(words, count);
  if (top < 0) return sign_bit(format, sign);

  int precision = format->precision;
  int emin = 1 - format->bias;
  int quantum = top + lsb_exponent - (precision - 1);
  if (quantum < emin - (precision - 1)) quantum = emin - (precision - 1);

  int cut = quantum - lsb_exponent;
  uint64_t mantissa;
  if (cut <= 0) {
    mantissa = bits_at(words, count, 0, top + 1) << (-cut);
  } else {
    mantissa = bits_at(words, count, cut, precision + 1);
    int round = bit_at(words, count, cut - 1);
    int sticky = any_below(words, count, cut - 1);
    if (round && (sticky || (mantissa & 1u))) mantissa++;
  }
  if (mantissa >> precision) {
    mantissa >>= 1;
    quantum++;
  }
  if (mantissa == 0) return sign_bit(format, sign);

  uint32_t biased = 0;
  if (mantissa >> (precision - 1)) {
    int exponent = quantum + (precision - 1);
    if (exponent > format->bias) return infinity(format, sign);
    biased = (uint32_t)(exponent + format->bias);
  }
  uint32_t fraction = (uint32_t)(mantissa & ((1ull << (precision - 1)) - 1));
  return sign_bit(format, sign) | (biased << (precision - 1)) | fraction;
}

static uint32_t round_u64(int sign, uint64_t magnitude, int lsb_exponent, const float_format *format)
{
  return round_to_format(sign, &magnitude, 1, lsb_exponent, format);
}

/* Round value / 2^shift to an integer, nearest even */
static uint64_t round_shift_even(uint64_t value, int shift)
{
  if (shift <= 0) return value;
  if (shift >= 64) return (shift == 64 && value > (1ull << 63)) ? 1u : 0u;
  uint64_t quotient = value >> shift;
  uint64_t remainder = value & ((1ull << shift) - 1);
  uint64_t half = 1ull << (shift - 1);
  if (remainder > half || (remainder == half && (quotient & 1u))) quotient++;
  return quotient;
}

static void exact_clear(exact_sum *sum)
{
  memset(sum, 0, sizeof(*sum));
}

static void exact_add(exact_sum *sum, uint64_t magnitude, int negative, int exponent)
{
  uint64_t term[EXACT_WORDS] = {0};
  int shift = exponent - EXACT_LSB;

  if (magnitude == 0) return;
  if (shift < 0 || shift + 64 > EXACT_WORDS * 64 - 1) abort();
  int index = shift / 64;
  int bit = shift % 64;
  term[index] = magnitude << bit;
  if (bit && index + 1 < EXACT_WORDS) term[index + 1] = magnitude >> (64 - bit);

  /* Negate in two's complement */
  if (negative) {
    unsigned carry = 1;
    for (int word = 0; word < EXACT_WORDS; word++) {
      uint64_t inverted = ~term[word];
      term[word] = inverted + carry;
      carry = carry && term[word] == 0;
    }
  }

  unsigned carry = 0;
  for (int word = 0; word < EXACT_WORDS; word++) {
    uint64_t partial = sum->word[word] + term[word];
    unsigned carry_out = partial < term[word];
    uint64_t total = partial + carry;
    carry_out |= total < partial;
    sum->word[word] = total;
    carry = carry_out;
  }
}

/* Add an FP32 value times an integer, returns nonzero for a non-finite value */
static int exact_add_product(exact_sum *sum, uint32_t value, int64_t factor)
{
  unpacked operand = unpack(value, &format_f32);
  if (operand.kind == KIND_NAN || operand.kind == KIND_INFINITE) return 1;
  if (operand.kind == KIND_ZERO || factor == 0) return 0;
  if (factor <= -(1ll << 39) || factor >= (1ll << 39)) abort();
  uint64_t magnitude = operand.significand * (uint64_t)(factor < 0 ? -factor : factor);
  exact_add(sum, magnitude, operand.sign ^ (factor < 0), operand.exponent);
  return 0;
}

static int exact_magnitude(const exact_sum *sum, uint64_t magnitude[EXACT_WORDS])
{
  int negative = (int)(sum->word[EXACT_WORDS - 1] >> 63);
  memcpy(magnitude, sum->word, sizeof(sum->word));
  if (negative) {
    unsigned carry = 1;
    for (int word = 0; word < EXACT_WORDS; word++) {
      magnitude[word] = ~magnitude[word] + carry;
      carry = carry && magnitude[word] == 0;
    }
  }
  return negative;
}

/* An exact zero rounds to +0 */
static uint32_t exact_round_f32(const exact_sum *sum)
{
  uint64_t magnitude[EXACT_WORDS];
  int negative = exact_magnitude(sum, magnitude);
  return round_to_format(negative, magnitude, EXACT_WORDS, EXACT_LSB, &format_f32);
}

/* Round to the nearest integer, ties to even, saturated to +-2^40 */
static int64_t exact_round_int(const exact_sum *sum)
{
  uint64_t magnitude[EXACT_WORDS];
  const int64_t limit = 1ll << 40;
  int negative = exact_magnitude(sum, magnitude);
  int unit = -EXACT_LSB;

  if (top_bit(magnitude, EXACT_WORDS) >= unit + 41) return negative ? -limit : limit;
  uint64_t integer = bits_at(magnitude, EXACT_WORDS, unit, 41);
  int round = bit_at(magnitude, EXACT_WORDS, unit - 1);
  int sticky = any_below(magnitude, EXACT_WORDS, unit - 1);
  if (round && (sticky || (integer & 1u))) integer++;
  int64_t result = (int64_t)integer;
  if (result > limit) result = limit;
  return negative ? -result : result;
}

static float float_of(uint32_t bits)
{
  float value;
  memcpy(&value, &bits, sizeof(value));
  return value;
}

static uint32_t bits_of(float value)
{
  uint32_t bits;
  memcpy(&bits, &value, sizeof(bits));
  return bits;
}

int bkn_arith_host_check(void)
{
  volatile float smallest_normal = float_of(0x00800000u);
  volatile float half = 0.5f;
  volatile float smallest_subnormal = float_of(0x00000001u);
  volatile float one = 1.0f;
  volatile float third = 3.0f;

  if (fegetround() != FE_TONEAREST) return 1;
  if (bits_of(smallest_normal * half) != 0x00400000u) return 2;
  if (bits_of(smallest_subnormal + smallest_subnormal) != 0x00000002u) return 3;
  if (bits_of(one / third) != 0x3EAAAAABu) return 4;
  return 0;
}

/* FP16 operations */

int bkn_f16_is_nan(uint16_t x)
{
  return (x & 0x7C00u) == 0x7C00u && (x & 0x03FFu) != 0;
}

uint16_t bkn_f16_add(uint16_t x, uint16_t y)
{
  unpacked left = unpack(x, &format_f16);
  unpacked right = unpack(y, &format_f16);

  if (left.kind == KIND_NAN || right.kind == KIND_NAN) return BKN_F16_NAN;
  if (left.kind == KIND_INFINITE && right.kind == KIND_INFINITE)
    return left.sign == right.sign ? x : BKN_F16_NAN;
  if (left.kind == KIND_INFINITE) return x;
  if (right.kind == KIND_INFINITE) return y;
  if (left.kind == KIND_ZERO && right.kind == KIND_ZERO)
    return (left.sign && right.sign) ? 0x8000u : 0u;

  /* Align both to the subnormal quantum 2^-24 */
  int64_t left_value = (int64_t)(left.significand << (left.exponent + 24));
  int64_t right_value = (int64_t)(right.significand << (right.exponent + 24));
  int64_t total = (left.sign ? -left_value : left_value) + (right.sign ? -right_value : right_value);
  if (total == 0) return 0;
  uint64_t magnitude = (uint64_t)(total < 0 ? -total : total);
  return (uint16_t)round_u64(total < 0, magnitude, -24, &format_f16);
}

uint16_t bkn_f16_sub(uint16_t x, uint16_t y)
{
  return bkn_f16_add(x, (uint16_t)(y ^ 0x8000u));
}

uint16_t bkn_f16_mul(uint16_t x, uint16_t y)
{
  unpacked left = unpack(x, &format_f16);
  unpacked right = unpack(y, &format_f16);
  int sign = left.sign ^ right.sign;

  if (left.kind == KIND_NAN || right.kind == KIND_NAN) return BKN_F16_NAN;
  if (left.kind == KIND_INFINITE || right.kind == KIND_INFINITE) {
    if (left.kind == KIND_ZERO || right.kind == KIND_ZERO) return BKN_F16_NAN;
    return (uint16_t)infinity(&format_f16, sign);
  }
  if (left.kind == KIND_ZERO || right.kind == KIND_ZERO) return (uint16_t)sign_bit(&format_f16, sign);
  return (uint16_t)round_u64(sign, left.significand * right.significand, left.exponent + right.exponent,
                             &format_f16);
}

int bkn_f16_lt(uint16_t x, uint16_t y)
{
  if (bkn_f16_is_nan(x) || bkn_f16_is_nan(y)) return 0;
  if (((x | y) & 0x7FFFu) == 0) return 0;
  int sign_x = x >> 15;
  int sign_y = y >> 15;
  if (sign_x != sign_y) return sign_x;
  return sign_x ? (x & 0x7FFFu) > (y & 0x7FFFu) : (x & 0x7FFFu) < (y & 0x7FFFu);
}

uint16_t bkn_f16_min(uint16_t x, uint16_t y)
{
  return bkn_f16_lt(y, x) ? y : x;
}

uint16_t bkn_f16_max(uint16_t x, uint16_t y)
{
  return bkn_f16_lt(x, y) ? y : x;
}

uint16_t bkn_f32_to_f16(uint32_t x)
{
  unpacked value = unpack(x, &format_f32);
  if (value.kind == KIND_NAN) return BKN_F16_NAN;
  if (value.kind == KIND_INFINITE) return (uint16_t)infinity(&format_f16, value.sign);
  if (value.kind == KIND_ZERO) return (uint16_t)sign_bit(&format_f16, value.sign);
  return (uint16_t)round_u64(value.sign, value.significand, value.exponent, &format_f16);
}

/* FP32 operations are single host operations */

int bkn_f32_is_nan(uint32_t x)
{
  return (x & 0x7F800000u) == 0x7F800000u && (x & 0x007FFFFFu) != 0;
}

uint32_t bkn_f32_add(uint32_t x, uint32_t y)
{
  return bits_of(float_of(x) + float_of(y));
}

uint32_t bkn_f32_sub(uint32_t x, uint32_t y)
{
  return bits_of(float_of(x) - float_of(y));
}

uint32_t bkn_f32_mul(uint32_t x, uint32_t y)
{
  return bits_of(float_of(x) * float_of(y));
}

uint32_t bkn_f32_div(uint32_t x, uint32_t y)
{
  return bits_of(float_of(x) / float_of(y));
}

int bkn_f32_lt(uint32_t x, uint32_t y)
{
  return float_of(x) < float_of(y);
}

uint32_t bkn_f32_min(uint32_t x, uint32_t y)
{
  return bkn_f32_lt(y, x) ? y : x;
}

uint32_t bkn_f32_max(uint32_t x, uint32_t y)
{
  return bkn_f32_lt(x, y) ? y : x;
}

uint32_t bkn_i64_to_f32(int64_t value)
{
  uint64_t magnitude = value < 0 ? (uint64_t)0 - (uint64_t)value : (uint64_t)value;
  if (value == 0) return 0;
  return round_u64(value < 0, magnitude, 0, &format_f32);
}

/* UNORM conversions */

uint16_t bkn_unorm_to_f16(uint32_t value, int bits)
{
  uint64_t maximum = (1ull << bits) - 1;
  value &= (uint32_t)maximum;
  if (value == 0) return 0;
  if (value == maximum) return BKN_F16_ONE;

  /* Keep 40 quotient bits and a sticky bit below them */
  uint64_t numerator = (uint64_t)value << 40;
  uint64_t quotient = numerator / maximum;
  uint64_t sticky = (numerator % maximum) != 0;
  return (uint16_t)round_u64(0, (quotient << 1) | sticky, -41, &format_f16);
}

uint32_t bkn_f16_to_unorm(uint16_t value, int bits)
{
  uint64_t maximum = (1ull << bits) - 1;
  if (bkn_f16_is_nan(value) || (value & 0x8000u)) return 0;
  if (value >= BKN_F16_ONE) return (uint32_t)maximum;
  unpacked operand = unpack(value, &format_f16);
  return (uint32_t)round_shift_even(operand.significand * maximum, -operand.exponent);
}

uint16_t bkn_f16_saturate(uint16_t value)
{
  if (bkn_f16_is_nan(value) || (value & 0x8000u)) return 0;
  return value > BKN_F16_ONE ? BKN_F16_ONE : value;
}

uint32_t bkn_f32_saturate(uint32_t value)
{
  if (bkn_f32_is_nan(value) || (value & 0x80000000u)) return 0;
  return value > BKN_F32_ONE ? BKN_F32_ONE : value;
}

/* Fused depth sums */

static int fused_exact(exact_sum *sum, uint32_t c, uint32_t a, uint32_t b, int64_t dx, int64_t dy)
{
  int bad = 0;
  exact_clear(sum);
  bad |= exact_add_product(sum, c, 1);
  bad |= exact_add_product(sum, a, dx);
  bad |= exact_add_product(sum, b, dy);
  return bad;
}

uint32_t bkn_fused_f32(uint32_t c, uint32_t a, uint32_t b, int64_t dx, int64_t dy)
{
  exact_sum sum;
  if (fused_exact(&sum, c, a, b, dx, dy)) return BKN_F32_NAN;
  return exact_round_f32(&sum);
}

int64_t bkn_fused_int(uint32_t c, uint32_t a, uint32_t b, int64_t dx, int64_t dy)
{
  exact_sum sum;
  if (fused_exact(&sum, c, a, b, dx, dy)) return 0;
  return exact_round_int(&sum);
}

uint32_t bkn_fused_d32(uint32_t c, uint32_t a, uint32_t b, int64_t dx, int64_t dy)
{
  return bkn_f32_saturate(bkn_fused_f32(c, a, b, dx, dy));
}

uint32_t bkn_fused_d24(uint32_t c, uint32_t a, uint32_t b, int64_t dx, int64_t dy)
{
  int64_t value = bkn_fused_int(c, a, b, dx, dy);
  if (value < 0) return 0;
  return value > BKN_D24_MAX ? BKN_D24_MAX : (uint32_t)value;
}

/* Depth plane */

uint32_t bkn_vertex_depth(uint32_t z)
{
  return bkn_f32_saturate(z);
}

int64_t bkn_double_area(const int32_t x[3], const int32_t y[3])
{
  return (int64_t)(x[1] - x[0]) * (y[2] - y[0]) - (int64_t)(x[2] - x[0]) * (y[1] - y[0]);
}

void bkn_plane_gradients(const int32_t x[3], const int32_t y[3], const uint32_t z[3],
                         int64_t area, uint32_t *nx, uint32_t *ny, uint32_t *reciprocal)
{
  exact_sum sum;
  uint32_t d1 = bkn_f32_sub(z[1], z[0]);
  uint32_t d2 = bkn_f32_sub(z[2], z[0]);

  exact_clear(&sum);
  exact_add_product(&sum, d1, (int64_t)y[2] - y[0]);
  exact_add_product(&sum, d2, -((int64_t)y[1] - y[0]));
  *nx = exact_round_f32(&sum);

  exact_clear(&sum);
  exact_add_product(&sum, d2, (int64_t)x[1] - x[0]);
  exact_add_product(&sum, d1, -((int64_t)x[2] - x[0]));
  *ny = exact_round_f32(&sum);

  *reciprocal = bkn_f32_div(BKN_F32_ONE, bkn_i64_to_f32(area));
}

void bkn_plane_setup(const int32_t x[3], const int32_t y[3], const uint32_t z[3], int64_t area,
                     int d24, bkn_plane *plane)
{
  const uint32_t d24_scale = 0x4B7FFFFFu;
  uint32_t nx, ny, reciprocal;

  bkn_plane_gradients(x, y, z, area, &nx, &ny, &reciprocal);
  plane->z0 = z[0];
  plane->a = bkn_f32_mul(nx, reciprocal);
  plane->b = bkn_f32_mul(ny, reciprocal);
  plane->x0 = x[0];
  plane->y0 = y[0];
  if (d24) {
    plane->z0 = bkn_f32_mul(plane->z0, d24_scale);
    plane->a = bkn_f32_mul(plane->a, d24_scale);
    plane->b = bkn_f32_mul(plane->b, d24_scale);
  }
}

uint32_t bkn_plane_origin(const bkn_plane *plane, int64_t tile_x, int64_t tile_y)
{
  return bkn_fused_f32(plane->z0, plane->a, plane->b, tile_x - plane->x0, tile_y - plane->y0);
}

uint32_t bkn_plane_sample(const bkn_plane *plane, uint32_t origin, int64_t dx, int64_t dy, int d24)
{
  if (d24) return bkn_fused_d24(origin, plane->a, plane->b, dx, dy);
  return bkn_fused_d32(origin, plane->a, plane->b, dx, dy);
}

uint32_t bkn_shader_depth_d32(uint32_t z)
{
  return bkn_f32_saturate(z);
}

uint32_t bkn_shader_depth_d24(uint32_t z)
{
  uint32_t clamped = bkn_f32_saturate(z);
  if (clamped == BKN_F32_ONE) return BKN_D24_MAX;
  unpacked value = unpack(clamped, &format_f32);
  if (value.kind == KIND_ZERO) return 0;
  return (uint32_t)round_shift_even(value.significand * BKN_D24_MAX, -value.exponent);
}
