/* Reference model pixel operations and test shader */

#include "bkn_model.h"

/* Sample offsets from the pixel centre in 1/256 pixel, by sample count code */
const int bkn_sample_offset[3][BKN_MAX_SAMPLES][2] = {
    {{0, 0}, {0, 0}, {0, 0}, {0, 0}},
    {{64, 64}, {-64, -64}, {0, 0}, {0, 0}},
    {{-32, -96}, {96, -32}, {-96, 32}, {32, 96}},
};

/* Test shader */

uint32_t bkn_shader_mix(uint32_t value)
{
  value ^= value >> 16;
  value *= 0x7FEB352Du;
  value ^= value >> 15;
  value *= 0x846CA68Bu;
  value ^= value >> 16;
  return value;
}

/* Keep the channel within (-2, 2): sign only when bits 15 and 14 are both set */
static uint64_t shader_channel(uint32_t bits)
{
  bits &= 0xFFFFu;
  return (bits & 0x3FFFu) | ((bits & (bits << 1)) & 0x8000u);
}

void bkn_shader(uint32_t prim_id, uint32_t state_id, uint32_t x, uint32_t y, uint32_t target,
                bkn_shader_output *output)
{
  uint32_t position = ((state_id & 0x3Fu) << 22) | ((y & 0x7FFu) << 11) | (x & 0x7FFu);
  uint32_t pixel = bkn_shader_mix(prim_id ^ bkn_shader_mix(position));
  uint32_t low = bkn_shader_mix(pixel + 0x9E3779B9u * (2u * target + 1u));
  uint32_t high = bkn_shader_mix(low ^ 0x85EBCA6Bu);
  uint32_t depth_hash = bkn_shader_mix(pixel ^ 0x27D4EB2Fu);
  uint32_t discard_hash = bkn_shader_mix(pixel ^ 0x165667B1u);

  output->color = shader_channel(low) | (shader_channel(low >> 16) << 16) | (shader_channel(high) << 32) |
                  (shader_channel(high >> 16) << 48);

  switch (depth_hash >> 28) {
    case 15:
      output->depth = 0x3F800000u + (depth_hash & 0x7u);
      break;
    case 14:
      output->depth = 0x7FC00000u | (depth_hash & 0xFFu);
      break;
    case 13:
      output->depth = 0xBF000000u | (depth_hash & 0xFFFFu);
      break;
    default:
      output->depth = 0x3E800000u + (depth_hash & 0x00FFFFFFu);
      break;
  }

  output->discard = (prim_id >> 31) | ((discard_hash & 0x7u) == 0);
}

/* Depth and stencil */

int bkn_compare(uint32_t func, uint32_t incoming, uint32_t stored)
{
  switch (func & 7u) {
    case BKN_FUNC_NEVER: return 0;
    case BKN_FUNC_LESS: return incoming < stored;
    case BKN_FUNC_EQUAL: return incoming == stored;
    case BKN_FUNC_LEQUAL: return incoming <= stored;
    case BKN_FUNC_GREATER: return incoming > stored;
    case BKN_FUNC_NOTEQUAL: return incoming != stored;
    case BKN_FUNC_GEQUAL: return incoming >= stored;
    default: return 1;
  }
}

uint32_t bkn_stencil_op(uint32_t op, uint32_t old, uint32_t reference)
{
  old &= 0xFFu;
  switch (op & 7u) {
    case BKN_STENCIL_ZERO: return 0;
    case BKN_STENCIL_REPLACE: return reference & 0xFFu;
    case BKN_STENCIL_INCR_SAT: return old == 0xFFu ? old : old + 1;
    case BKN_STENCIL_DECR_SAT: return old == 0 ? old : old - 1;
    case BKN_STENCIL_INVERT: return ~old & 0xFFu;
    case BKN_STENCIL_INCR_WRAP: return (old + 1) & 0xFFu;
    case BKN_STENCIL_DECR_WRAP: return (old - 1) & 0xFFu;
    default: return old;
  }
}

uint32_t bkn_depth_of_clear(uint32_t depth_format, uint32_t value)
{
  return depth_format == BKN_DEPTH_D24S8 ? bkn_shader_depth_d24(value) : bkn_shader_depth_d32(value);
}

/* Blend */

typedef struct {
  uint32_t (*add)(uint32_t, uint32_t);
  uint32_t (*sub)(uint32_t, uint32_t);
  uint32_t (*mul)(uint32_t, uint32_t);
  int (*lt)(uint32_t, uint32_t);
  uint32_t one;
} blend_arith;

static uint32_t half_add(uint32_t x, uint32_t y) { return bkn_f16_add((uint16_t)x, (uint16_t)y); }
static uint32_t half_sub(uint32_t x, uint32_t y) { return bkn_f16_sub((uint16_t)x, (uint16_t)y); }
static uint32_t half_mul(uint32_t x, uint32_t y) { return bkn_f16_mul((uint16_t)x, (uint16_t)y); }
static int half_lt(uint32_t x, uint32_t y) { return bkn_f16_lt((uint16_t)x, (uint16_t)y); }

static const blend_arith arith_f16 = {half_add, half_sub, half_mul, half_lt, BKN_F16_ONE};
static const blend_arith arith_f32 = {bkn_f32_add, bkn_f32_sub, bkn_f32_mul, bkn_f32_lt, BKN_F32_ONE};

static uint32_t blend_min(const blend_arith *arith, uint32_t x, uint32_t y)
{
  return arith->lt(y, x) ? y : x;
}

static uint32_t blend_max(const blend_arith *arith, uint32_t x, uint32_t y)
{
  return arith->lt(x, y) ? y : x;
}

/* Channel 3 is alpha */
static uint32_t blend_factor(const blend_arith *arith, uint32_t factor, int channel, const uint32_t source[4],
                             const uint32_t destination[4], const uint32_t constant[4])
{
  switch (factor) {
    case BKN_FACTOR_ONE: return arith->one;
    case BKN_FACTOR_SRC_COLOR: return source[channel];
    case BKN_FACTOR_ONE_MINUS_SRC_COLOR: return arith->sub(arith->one, source[channel]);
    case BKN_FACTOR_DST_COLOR: return destination[channel];
    case BKN_FACTOR_ONE_MINUS_DST_COLOR: return arith->sub(arith->one, destination[channel]);
    case BKN_FACTOR_SRC_ALPHA: return source[3];
    case BKN_FACTOR_ONE_MINUS_SRC_ALPHA: return arith->sub(arith->one, source[3]);
    case BKN_FACTOR_DST_ALPHA: return destination[3];
    case BKN_FACTOR_ONE_MINUS_DST_ALPHA: return arith->sub(arith->one, destination[3]);
    case BKN_FACTOR_CONSTANT_COLOR: return constant[channel];
    case BKN_FACTOR_ONE_MINUS_CONSTANT_COLOR: return arith->sub(arith->one, constant[channel]);
    case BKN_FACTOR_CONSTANT_ALPHA: return constant[3];
    case BKN_FACTOR_ONE_MINUS_CONSTANT_ALPHA: return arith->sub(arith->one, constant[3]);
    case BKN_FACTOR_SRC_ALPHA_SATURATE:
      if (channel == 3) return arith->one;
      return blend_min(arith, source[3], arith->sub(arith->one, destination[3]));
    default: return 0;
  }
}

static uint32_t blend_channel(const blend_arith *arith, const bkn_blend_state *blend, int channel,
                              const uint32_t source[4], const uint32_t destination[4], const uint32_t constant[4])
{
  int alpha = channel == 3;
  uint32_t equation = alpha ? blend->alpha_equation : blend->color_equation;
  uint32_t source_factor = blend_factor(arith, alpha ? blend->src_alpha : blend->src_color, channel, source,
                                        destination, constant);
  uint32_t destination_factor = blend_factor(arith, alpha ? blend->dst_alpha : blend->dst_color, channel,
                                             source, destination, constant);
  uint32_t s = source[channel];
  uint32_t d = destination[channel];

  switch (equation) {
    case BKN_EQUATION_SUBTRACT:
      return arith->sub(arith->mul(s, source_factor), arith->mul(d, destination_factor));
    case BKN_EQUATION_REVERSE_SUBTRACT:
      return arith->sub(arith->mul(d, destination_factor), arith->mul(s, source_factor));
    case BKN_EQUATION_MIN:
      return blend_min(arith, s, d);
    case BKN_EQUATION_MAX:
      return blend_max(arith, s, d);
    default:
      return arith->add(arith->mul(s, source_factor), arith->mul(d, destination_factor));
  }
}

static void unorm_layout(uint32_t format, int bits[4], int shift[4])
{
  for (int channel = 0; channel < 4; channel++) {
    bits[channel] = format == BKN_FORMAT_RGB10A2 ? (channel == 3 ? 2 : 10) : 8;
    shift[channel] = format == BKN_FORMAT_RGB10A2 ? 10 * channel : 8 * channel;
  }
}

uint64_t bkn_blend(uint32_t format, const bkn_blend_state *blend, const uint32_t constant[4], uint64_t source,
                   uint64_t destination)
{
  uint32_t s[4], d[4], k[4];
  uint64_t result = destination;

  if (format == BKN_FORMAT_R32F) {
    s[0] = (uint32_t)source;
    s[3] = (uint32_t)(source >> 32);
    d[0] = (uint32_t)destination;
    d[3] = BKN_F32_ONE;
    k[0] = constant[0];
    k[3] = constant[3];
    s[1] = s[2] = d[1] = d[2] = k[1] = k[2] = 0;
    uint32_t red = blend->enable ? blend_channel(&arith_f32, blend, 0, s, d, k) : s[0];
    if (bkn_f32_is_nan(red)) red = BKN_F32_NAN;
    return (blend->write_mask & 1u) ? red : (uint32_t)destination;
  }

  if (format == BKN_FORMAT_RGBA16F) {
    for (int channel = 0; channel < 4; channel++) {
      s[channel] = (uint32_t)(source >> (16 * channel)) & 0xFFFFu;
      d[channel] = (uint32_t)(destination >> (16 * channel)) & 0xFFFFu;
      k[channel] = bkn_f32_to_f16(constant[channel]);
    }
    for (int channel = 0; channel < 4; channel++) {
      if (!((blend->write_mask >> channel) & 1u)) continue;
      uint32_t value = blend->enable ? blend_channel(&arith_f16, blend, channel, s, d, k) : s[channel];
      if (bkn_f16_is_nan((uint16_t)value)) value = BKN_F16_NAN;
      result &= ~(0xFFFFull << (16 * channel));
      result |= (uint64_t)value << (16 * channel);
    }
    return result;
  }

  /* UNORM targets blend in FP16 with a clamped source and constant */
  int bits[4], shift[4];
  unorm_layout(format, bits, shift);
  for (int channel = 0; channel < 4; channel++) {
    uint32_t mask = (1u << bits[channel]) - 1;
    s[channel] = bkn_f16_saturate((uint16_t)(source >> (16 * channel)));
    d[channel] = bkn_unorm_to_f16(((uint32_t)destination >> shift[channel]) & mask, bits[channel]);
    k[channel] = bkn_f16_saturate(bkn_f32_to_f16(constant[channel]));
  }
  result &= 0xFFFFFFFFull;
  for (int channel = 0; channel < 4; channel++) {
    if (!((blend->write_mask >> channel) & 1u)) continue;
    uint32_t mask = (1u << bits[channel]) - 1;
    uint32_t value = blend->enable ? blend_channel(&arith_f16, blend, channel, s, d, k) : s[channel];
    uint32_t unorm = bkn_f16_to_unorm((uint16_t)value, bits[channel]);
    result &= ~((uint64_t)mask << shift[channel]);
    result |= (uint64_t)unorm << shift[channel];
  }
  return result;
}

/* Resolve */

uint64_t bkn_resolve(uint32_t format, uint32_t samples, const uint64_t *values)
{
  uint64_t result = 0;

  if (samples <= 1) return values[0];

  if (format == BKN_FORMAT_R32F) {
    uint32_t sum = bkn_f32_add((uint32_t)values[0], (uint32_t)values[1]);
    uint32_t scale = 0x3F000000u;
    if (samples == 4) {
      sum = bkn_f32_add(sum, bkn_f32_add((uint32_t)values[2], (uint32_t)values[3]));
      scale = 0x3E800000u;
    }
    uint32_t value = bkn_f32_mul(sum, scale);
    return bkn_f32_is_nan(value) ? BKN_F32_NAN : value;
  }

  if (format == BKN_FORMAT_RGBA16F) {
    for (int channel = 0; channel < 4; channel++) {
      uint16_t sample[4];
      for (uint32_t index = 0; index < samples; index++) sample[index] = (uint16_t)(values[index] >> (16 * channel));
      uint16_t sum = bkn_f16_add(sample[0], sample[1]);
      uint16_t scale = 0x3800u;
      if (samples == 4) {
        sum = bkn_f16_add(sum, bkn_f16_add(sample[2], sample[3]));
        scale = 0x3400u;
      }
      uint16_t value = bkn_f16_mul(sum, scale);
      if (bkn_f16_is_nan(value)) value = BKN_F16_NAN;
      result |= (uint64_t)value << (16 * channel);
    }
    return result;
  }

  int bits[4], shift[4];
  int log2_samples = samples == 4 ? 2 : 1;
  unorm_layout(format, bits, shift);
  for (int channel = 0; channel < 4; channel++) {
    uint32_t mask = (1u << bits[channel]) - 1;
    uint32_t sum = 0;
    for (uint32_t index = 0; index < samples; index++) sum += ((uint32_t)values[index] >> shift[channel]) & mask;
    result |= (uint64_t)((sum + samples / 2) >> log2_samples) << shift[channel];
  }
  return result;
}

uint32_t bkn_format_bytes(uint32_t format)
{
  return format == BKN_FORMAT_RGBA16F ? 8u : 4u;
}
