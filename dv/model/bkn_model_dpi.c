/* Reference model DPI-C entry points */

#include <string.h>

#include "bkn_model.h"
#include "svdpi.h"

static bkn_model *instance;

static bkn_model *model(void)
{
  if (!instance) instance = bkn_model_create();
  return instance;
}

static void put64(svBitVecVal *value, uint64_t data)
{
  value[0] = (svBitVecVal)data;
  value[1] = (svBitVecVal)(data >> 32);
}

static void put_record(svBitVecVal *record, const bkn_triangle *triangle)
{
  uint32_t words[BKN_RECORD_WORDS] = {0};
  if (triangle) bkn_record_words(triangle, words);
  for (int word = 0; word < BKN_RECORD_WORDS; word++) record[word] = words[word];
}

/* Memory and passes */

void bkn_dpi_reset(void)
{
  bkn_model_reset(model());
}

void bkn_dpi_mem_write32(long long address, unsigned int data)
{
  bkn_model_write32(model(), (uint64_t)address, data);
}

unsigned int bkn_dpi_mem_read32(long long address)
{
  return bkn_model_read32(model(), (uint64_t)address);
}

int bkn_dpi_begin_pass(long long descriptor_address)
{
  return (int)bkn_model_begin_pass_at(model(), (uint64_t)descriptor_address);
}

int bkn_dpi_begin_pass_words(const svBitVecVal *descriptor, const svBitVecVal *states)
{
  uint32_t words[BKN_DESC_WORDS];
  static uint32_t state_words[BKN_STATES * BKN_STATE_WORDS];
  for (int word = 0; word < BKN_DESC_WORDS; word++) words[word] = descriptor[word];
  for (int word = 0; word < BKN_STATES * BKN_STATE_WORDS; word++) state_words[word] = states[word];
  return (int)bkn_model_begin_pass(model(), words, state_words);
}

int bkn_dpi_push_beat(const svBitVecVal *tdata, const svBitVecVal *tuser, int tlast)
{
  uint32_t words[8];
  for (int word = 0; word < 8; word++) words[word] = tdata[word];
  uint64_t user = (uint64_t)tuser[0] | ((uint64_t)(tuser[1] & 0xFFu) << 32);
  return bkn_model_push_beat(model(), words, user, tlast);
}

int bkn_dpi_finish_pass(void)
{
  return bkn_model_finish_pass(model());
}

unsigned int bkn_dpi_counter(int counter)
{
  return bkn_model_counter(model(), counter);
}

/* Expected lists */

int bkn_dpi_domains(void)
{
  return bkn_model_domains(model());
}

int bkn_dpi_tile_count(int tile_x, int tile_y)
{
  return bkn_model_tile_count(model(), tile_x, tile_y);
}

unsigned int bkn_dpi_tile_prim(int tile_x, int tile_y, int index)
{
  const bkn_triangle *triangle = bkn_model_tile_entry(model(), tile_x, tile_y, index);
  return triangle ? triangle->prim_id : 0;
}

void bkn_dpi_tile_record(int tile_x, int tile_y, int index, svBitVecVal *record)
{
  put_record(record, bkn_model_tile_entry(model(), tile_x, tile_y, index));
}

int bkn_dpi_large_count(int domain)
{
  return bkn_model_large_count(model(), domain);
}

unsigned int bkn_dpi_large_prim(int domain, int index)
{
  const bkn_triangle *triangle = bkn_model_large_entry(model(), domain, index);
  return triangle ? triangle->prim_id : 0;
}

void bkn_dpi_large_record(int domain, int index, svBitVecVal *record)
{
  put_record(record, bkn_model_large_entry(model(), domain, index));
}

/* Lists in the design's memory image */

void bkn_dpi_design_write32(long long address, unsigned int data)
{
  bkn_model_design_write32(model(), (uint64_t)address, data);
}

void bkn_dpi_design_clear(void)
{
  bkn_model_design_clear(model());
}

void bkn_dpi_collect_clear(void)
{
  bkn_model_collect_clear(model());
}

int bkn_dpi_collect_domain(int domain)
{
  return bkn_model_collect_domain(model(), domain);
}

int bkn_dpi_compare_lists(void)
{
  return bkn_model_compare_lists(model());
}

int bkn_dpi_write_list_image(void)
{
  return bkn_model_write_list_image(model());
}

/* Expected pixels */

void bkn_dpi_pixel(int target, int x, int y, svBitVecVal *value)
{
  put64(value, bkn_model_pixel(model(), target, x, y));
}

void bkn_dpi_sample_color(int target, int x, int y, int sample, svBitVecVal *value)
{
  put64(value, bkn_model_sample_color(model(), target, x, y, sample));
}

unsigned int bkn_dpi_depth(int x, int y, int sample)
{
  return bkn_model_sample_depth(model(), x, y, sample);
}

int bkn_dpi_stencil(int x, int y, int sample)
{
  return (int)bkn_model_sample_stencil(model(), x, y, sample);
}

/* Test shader and single operations */

void bkn_dpi_shader(unsigned int prim_id, int state_id, int x, int y, int target, svBitVecVal *result)
{
  bkn_shader_output output;
  bkn_shader(prim_id, (uint32_t)state_id, (uint32_t)x, (uint32_t)y, (uint32_t)target, &output);
  put64(result, output.color);
  result[2] = output.depth;
  result[3] = output.discard;
}

void bkn_dpi_blend(int format, unsigned int blend_word, const svBitVecVal *constant, const svBitVecVal *source,
                   const svBitVecVal *destination, svBitVecVal *result)
{
  uint32_t words[BKN_STATE_WORDS] = {0};
  bkn_state state;
  words[5] = blend_word;
  for (int channel = 0; channel < 4; channel++) words[9 + channel] = constant[channel];
  bkn_decode_state(words, &state);
  uint64_t source_value = (uint64_t)source[0] | ((uint64_t)source[1] << 32);
  uint64_t destination_value = (uint64_t)destination[0] | ((uint64_t)destination[1] << 32);
  put64(result, bkn_blend((uint32_t)format, &state.blend[0], state.blend_constant, source_value, destination_value));
}

void bkn_dpi_resolve(int format, int samples, const svBitVecVal *values, svBitVecVal *result)
{
  uint64_t sample[BKN_MAX_SAMPLES];
  for (int index = 0; index < BKN_MAX_SAMPLES; index++)
    sample[index] = (uint64_t)values[2 * index] | ((uint64_t)values[2 * index + 1] << 32);
  put64(result, bkn_resolve((uint32_t)format, (uint32_t)samples, sample));
}

unsigned int bkn_dpi_depth_sum(unsigned int c, unsigned int a, unsigned int b, int dx, int dy, int d24)
{
  return d24 ? bkn_fused_d24(c, a, b, dx, dy) : bkn_fused_d32(c, a, b, dx, dy);
}
