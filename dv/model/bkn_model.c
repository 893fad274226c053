/* Reference model binning and rendering */

#include "bkn_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PAGE_BYTES 4096u

typedef struct {
  uint64_t key;
  uint8_t *data;
} page_slot;

typedef struct {
  page_slot *slot;
  size_t capacity;
  size_t used;
} sparse_memory;

typedef struct {
  int *item;
  int count;
  int capacity;
} index_list;

typedef struct {
  uint32_t prim_id;
  uint32_t words[BKN_RECORD_WORDS];
} collected_entry;

typedef struct {
  collected_entry *item;
  int count;
  int capacity;
} collected_list;

struct bkn_model {
  sparse_memory memory;
  sparse_memory design;

  int open;
  int rejected;
  int tlast_seen;
  int finished;
  bkn_desc desc;
  bkn_state state[BKN_STATES];
  uint32_t strip;
  int last_strip_ended;
  uint32_t counter[BKN_COUNTERS];

  bkn_triangle *triangle;
  int triangles;
  int triangle_capacity;
  index_list *tile_list;
  index_list *large_list;

  uint64_t *color[BKN_MAX_TARGETS];
  uint32_t *depth;
  uint8_t *stencil;

  collected_list *collected_tile;
  collected_list *collected_large;
};

static void *checked_calloc(size_t count, size_t size)
{
  void *pointer = calloc(count ? count : 1, size);
  if (!pointer) {
    fprintf(stderr, "bkn_model: out of memory (%zu x %zu bytes)\n", count, size);
    abort();
  }
  return pointer;
}

static void *checked_realloc(void *pointer, size_t bytes)
{
  void *resized = realloc(pointer, bytes);
  if (!resized) {
    fprintf(stderr, "bkn_model: out of memory (%zu bytes)\n", bytes);
    abort();
  }
  return resized;
}

/* Sparse memory */

static size_t page_hash(uint64_t key, size_t capacity)
{
  return (size_t)((key * 0x9E3779B97F4A7C15ull) >> 20) & (capacity - 1);
}

static void memory_free(sparse_memory *memory)
{
  for (size_t index = 0; index < memory->capacity; index++) free(memory->slot[index].data);
  free(memory->slot);
  memset(memory, 0, sizeof(*memory));
}

static void memory_grow(sparse_memory *memory)
{
  size_t capacity = memory->capacity ? memory->capacity * 2 : 256;
  page_slot *slot = (page_slot *)checked_calloc(capacity, sizeof(page_slot));
  for (size_t index = 0; index < memory->capacity; index++) {
    if (!memory->slot[index].key) continue;
    size_t probe = page_hash(memory->slot[index].key, capacity);
    while (slot[probe].key) probe = (probe + 1) & (capacity - 1);
    slot[probe] = memory->slot[index];
  }
  free(memory->slot);
  memory->slot = slot;
  memory->capacity = capacity;
}

static uint8_t *memory_page(sparse_memory *memory, uint64_t address, int create)
{
  uint64_t key = (address / PAGE_BYTES) + 1;

  if (memory->capacity) {
    size_t probe = page_hash(key, memory->capacity);
    while (memory->slot[probe].key) {
      if (memory->slot[probe].key == key) return memory->slot[probe].data;
      probe = (probe + 1) & (memory->capacity - 1);
    }
  }
  if (!create) return NULL;

  if (2 * (memory->used + 1) > memory->capacity) memory_grow(memory);
  size_t probe = page_hash(key, memory->capacity);
  while (memory->slot[probe].key) probe = (probe + 1) & (memory->capacity - 1);
  memory->slot[probe].key = key;
  memory->slot[probe].data = (uint8_t *)checked_calloc(PAGE_BYTES, 1);
  memory->used++;
  return memory->slot[probe].data;
}

static void memory_write8(sparse_memory *memory, uint64_t address, uint8_t data)
{
  memory_page(memory, address, 1)[address % PAGE_BYTES] = data;
}

static uint8_t memory_read8(sparse_memory *memory, uint64_t address)
{
  uint8_t *page = memory_page(memory, address, 0);
  return page ? page[address % PAGE_BYTES] : 0;
}

static void memory_write32(sparse_memory *memory, uint64_t address, uint32_t data)
{
  for (int byte = 0; byte < 4; byte++) memory_write8(memory, address + byte, (uint8_t)(data >> (8 * byte)));
}

static uint32_t memory_read32(sparse_memory *memory, uint64_t address)
{
  uint32_t data = 0;
  for (int byte = 3; byte >= 0; byte--) data = (data << 8) | memory_read8(memory, address + byte);
  return data;
}

/* Lists */

static void index_append(index_list *list, int item)
{
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2 * list->capacity : 8;
    list->item = (int *)checked_realloc(list->item, (size_t)list->capacity * sizeof(int));
  }
  list->item[list->count++] = item;
}

static void collected_append(collected_list *list, const collected_entry *entry)
{
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2 * list->capacity : 8;
    list->item = (collected_entry *)checked_realloc(list->item, (size_t)list->capacity * sizeof(collected_entry));
  }
  list->item[list->count++] = *entry;
}

/* Field helpers */

static uint32_t field(uint32_t word, int low, int width)
{
  return (word >> low) & (width == 32 ? 0xFFFFFFFFu : ((1u << width) - 1));
}

static uint64_t address_of(const uint32_t *words, int index)
{
  return (uint64_t)words[index] | ((uint64_t)(words[index + 1] & 0xFFu) << 32);
}

static uint32_t bits_of_words(const uint32_t *words, int low, int width)
{
  uint64_t pair = words[low / 32];
  if (low % 32 + width > 32) pair |= (uint64_t)words[low / 32 + 1] << 32;
  return (uint32_t)((pair >> (low % 32)) & ((1ull << width) - 1));
}

static void set_bits_of_words(uint32_t *words, int low, int width, uint32_t value)
{
  for (int bit = 0; bit < width; bit++) {
    int position = low + bit;
    words[position / 32] &= ~(1u << (position % 32));
    words[position / 32] |= ((value >> bit) & 1u) << (position % 32);
  }
}

static int32_t sign_extend24(uint32_t value)
{
  return (int32_t)((value & 0xFFFFFFu) ^ 0x800000u) - 0x800000;
}

static int64_t floor_div(int64_t numerator, int64_t denominator)
{
  return numerator >= 0 ? numerator / denominator : -((-numerator + denominator - 1) / denominator);
}

static int64_t ceil_div(int64_t numerator, int64_t denominator)
{
  return -floor_div(-numerator, denominator);
}

static uint64_t round_up(uint64_t value, uint64_t unit)
{
  return (value + unit - 1) / unit * unit;
}

/* Target and depth layouts */

uint64_t bkn_surface_address(uint64_t base, uint32_t pitch, uint32_t layout, uint32_t bytes,
                             uint32_t x, uint32_t y)
{
  if (layout == BKN_LAYOUT_LINEAR) return base + (uint64_t)y * pitch + (uint64_t)x * bytes;
  return base + (uint64_t)(y / 16) * 16 * pitch + (uint64_t)(x / 16) * 256 * bytes +
         (uint64_t)(y % 16) * 16 * bytes + (uint64_t)(x % 16) * bytes;
}

/* A blocked surface needs whole 16-pixel blocks in a row */
uint32_t bkn_least_pitch(uint32_t width, uint32_t layout, uint32_t bytes)
{
  return (uint32_t)(layout == BKN_LAYOUT_LINEAR ? width : round_up(width, 16)) * bytes;
}

/* Descriptor and state record */

uint32_t bkn_decode_desc(const uint32_t words[BKN_DESC_WORDS], bkn_desc *desc)
{
  uint32_t reasons = 0;
  static const uint32_t tile_dimensions[3][2] = {{16, 16}, {32, 16}, {32, 32}};

  memset(desc, 0, sizeof(*desc));
  desc->tile_size = field(words[0], 0, 2);
  desc->samples_code = field(words[0], 2, 2);
  desc->targets = field(words[0], 4, 2) + 1;
  desc->depth_format = field(words[0], 6, 2);
  desc->tile_order = field(words[0], 8, 2);
  desc->strip_mode = field(words[0], 10, 1);
  desc->strip_rows = field(words[0], 16, 8);
  desc->width = field(words[1], 0, 12) + 1;
  desc->height = field(words[1], 16, 12) + 1;
  desc->scissor_x0 = field(words[2], 0, 12);
  desc->scissor_y0 = field(words[2], 16, 12);
  desc->scissor_x1 = field(words[3], 0, 13);
  desc->scissor_y1 = field(words[3], 16, 13);
  desc->color_load = field(words[4], 0, 4);
  desc->color_discard = field(words[4], 8, 4);
  desc->depth_load = field(words[4], 16, 1);
  desc->depth_discard = field(words[4], 17, 1);
  desc->large_threshold = field(words[5], 0, 16);
  desc->state_base = address_of(words, 6);
  desc->state_count = field(words[7], 8, 6) + 1;
  desc->pool_base = address_of(words, 8);
  desc->pool_bytes = words[10];
  desc->header_base = address_of(words, 11);
  desc->header_bytes = words[13];
  desc->scratch_base = address_of(words, 14);
  desc->scratch_bytes = words[16];
  desc->depth_base = address_of(words, 17);
  desc->depth_pitch = field(words[19], 0, 24);
  desc->depth_layout = field(words[19], 24, 1);
  desc->depth_clear = words[20];
  desc->stencil_clear = field(words[21], 0, 8);
  desc->pass_id = words[22];
  for (int target = 0; target < BKN_MAX_TARGETS; target++) {
    bkn_target_desc *entry = &desc->target[target];
    entry->base = address_of(words, 24 + 4 * target);
    entry->format = field(words[25 + 4 * target], 8, 2);
    entry->pitch = field(words[26 + 4 * target], 0, 24);
    entry->layout = field(words[26 + 4 * target], 24, 1);
    entry->clear = words[40 + 2 * target];
    if (entry->format == BKN_FORMAT_RGBA16F) entry->clear |= (uint64_t)words[41 + 2 * target] << 32;
  }

  /* Illegal encodings */
  if (desc->tile_size == 3 || desc->samples_code == 3 || desc->depth_format == 3 || desc->tile_order == 3)
    reasons |= BKN_DESC_ENCODING;
  if (desc->strip_mode && desc->strip_rows == 0) reasons |= BKN_DESC_STRIP_ROWS;
  if (reasons) return reasons;

  /* Derived sizes */
  desc->samples = 1u << desc->samples_code;
  desc->tile_width = tile_dimensions[desc->tile_size][0];
  desc->tile_height = tile_dimensions[desc->tile_size][1];
  desc->tiles_x = (desc->width + desc->tile_width - 1) / desc->tile_width;
  desc->tiles_y = (desc->height + desc->tile_height - 1) / desc->tile_height;
  desc->strips = desc->strip_mode ? (desc->tiles_y + desc->strip_rows - 1) / desc->strip_rows : 1;
  uint32_t tile_pixels = desc->tile_width * desc->tile_height;
  uint32_t bytes_per_pixel = 0;
  for (uint32_t target = 0; target < desc->targets; target++)
    bytes_per_pixel += bkn_format_bytes(desc->target[target].format);
  desc->color_footprint = tile_pixels * desc->samples * bytes_per_pixel;
  desc->ds_footprint = desc->depth_format == BKN_DEPTH_NONE ? 0
                       : tile_pixels * desc->samples * (desc->depth_format == BKN_DEPTH_D24S8 ? 4u : 8u);
  if (desc->strip_mode) {
    uint32_t last_rows = desc->tiles_y - (desc->strips - 1) * desc->strip_rows;
    desc->header_stride = round_up(32 + 8ull * desc->tiles_x * desc->strip_rows, 256);
    desc->header_needed = (desc->strips - 1) * desc->header_stride + 32 + 8ull * desc->tiles_x * last_rows;
  } else {
    desc->header_stride = 0;
    desc->header_needed = 32 + 8ull * desc->tiles_x * desc->tiles_y;
  }
  desc->scratch_stride = round_up(desc->color_footprint + desc->ds_footprint, 256);
  desc->scratch_needed = desc->scratch_stride * desc->tiles_x * desc->tiles_y;

  /* Checks */
  uint32_t clip_x1 = desc->scissor_x1 < desc->width ? desc->scissor_x1 : desc->width;
  uint32_t clip_y1 = desc->scissor_y1 < desc->height ? desc->scissor_y1 : desc->height;
  if (desc->scissor_x0 >= clip_x1 || desc->scissor_y0 >= clip_y1) reasons |= BKN_DESC_SCISSOR;
  if (desc->state_base % 64 || desc->pool_base % 512 || desc->header_base % 256 || desc->scratch_base % 256)
    reasons |= BKN_DESC_ALIGNMENT;
  for (uint32_t target = 0; target < desc->targets; target++) {
    const bkn_target_desc *entry = &desc->target[target];
    if (entry->base % 256) reasons |= BKN_DESC_ALIGNMENT;
    if (entry->pitch % 256 || entry->pitch < bkn_least_pitch(desc->width, entry->layout, bkn_format_bytes(entry->format)))
      reasons |= BKN_DESC_PITCH;
  }
  if (desc->depth_format != BKN_DEPTH_NONE) {
    uint32_t depth_bytes = desc->depth_format == BKN_DEPTH_D24S8 ? 4u : 8u;
    if (desc->depth_base % 256) reasons |= BKN_DESC_ALIGNMENT;
    if (desc->depth_pitch % 256 || desc->depth_pitch < bkn_least_pitch(desc->width, desc->depth_layout, depth_bytes))
      reasons |= BKN_DESC_PITCH;
  }
  if (desc->pool_bytes % 512 || desc->pool_bytes < 8192) reasons |= BKN_DESC_POOL;
  if (desc->color_footprint > 65536) reasons |= BKN_DESC_COLOR_FOOTPRINT;
  if (desc->ds_footprint > 16384) reasons |= BKN_DESC_DS_FOOTPRINT;
  if (desc->header_bytes < desc->header_needed) reasons |= BKN_DESC_HEADER;
  if (desc->scratch_bytes < desc->scratch_needed) reasons |= BKN_DESC_SCRATCH;
  return reasons;
}

static void decode_stencil(uint32_t word1, uint32_t word2, bkn_stencil_state *stencil)
{
  stencil->func = field(word1, 0, 3);
  stencil->fail_op = field(word1, 3, 3);
  stencil->depth_fail_op = field(word1, 6, 3);
  stencil->pass_op = field(word1, 9, 3);
  stencil->reference = field(word1, 16, 8);
  stencil->read_mask = field(word2, 0, 8);
  stencil->write_mask = field(word2, 8, 8);
}

void bkn_decode_state(const uint32_t words[BKN_STATE_WORDS], bkn_state *state)
{
  memset(state, 0, sizeof(*state));
  state->cull = field(words[0], 0, 2);
  state->front_negative = field(words[0], 2, 1);
  state->depth_enable = field(words[0], 3, 1);
  state->depth_func = field(words[0], 4, 3);
  state->depth_write = field(words[0], 7, 1);
  state->stencil_enable = field(words[0], 8, 1);
  state->writes_depth = field(words[0], 9, 1);
  state->may_discard = field(words[0], 10, 1);
  decode_stencil(words[1], words[2], &state->front);
  decode_stencil(words[3], words[4], &state->back);
  for (int target = 0; target < BKN_MAX_TARGETS; target++) {
    uint32_t word = words[5 + target];
    bkn_blend_state *blend = &state->blend[target];
    blend->enable = field(word, 0, 1);
    blend->src_color = field(word, 1, 4);
    blend->dst_color = field(word, 5, 4);
    blend->color_equation = field(word, 9, 3);
    blend->src_alpha = field(word, 12, 4);
    blend->dst_alpha = field(word, 16, 4);
    blend->alpha_equation = field(word, 20, 3);
    blend->write_mask = field(word, 24, 4);
  }
  for (int channel = 0; channel < 4; channel++) state->blend_constant[channel] = words[9 + channel];
}

void bkn_record_words(const bkn_triangle *triangle, uint32_t words[BKN_RECORD_WORDS])
{
  memset(words, 0, BKN_RECORD_WORDS * sizeof(uint32_t));
  for (int vertex = 0; vertex < 3; vertex++) {
    int base = 80 * vertex;
    set_bits_of_words(words, base, 24, (uint32_t)triangle->x[vertex] & 0xFFFFFFu);
    set_bits_of_words(words, base + 24, 24, (uint32_t)triangle->y[vertex] & 0xFFFFFFu);
    set_bits_of_words(words, base + 48, 32, triangle->z[vertex]);
  }
  set_bits_of_words(words, 240, 6, triangle->state_id);
  set_bits_of_words(words, 246, 1, triangle->front);
}

/* Coverage */

static int64_t edge_value(const bkn_triangle *triangle, int edge, int64_t px, int64_t py)
{
  int a = edge;
  int b = (edge + 1) % 3;
  int64_t dx = (int64_t)triangle->x[b] - triangle->x[a];
  int64_t dy = (int64_t)triangle->y[b] - triangle->y[a];
  return dx * (py - triangle->y[a]) - dy * (px - triangle->x[a]);
}

static int edge_top_left(const bkn_triangle *triangle, int edge)
{
  int a = edge;
  int b = (edge + 1) % 3;
  int64_t dx = (int64_t)triangle->x[b] - triangle->x[a];
  int64_t dy = (int64_t)triangle->y[b] - triangle->y[a];
  return dy < 0 || (dy == 0 && dx > 0);
}

int bkn_triangle_covers(const bkn_triangle *triangle, int64_t sample_x, int64_t sample_y)
{
  for (int edge = 0; edge < 3; edge++) {
    int64_t value = edge_value(triangle, edge, sample_x, sample_y);
    if (value < 0 || (value == 0 && !edge_top_left(triangle, edge))) return 0;
  }
  return 1;
}

/* Corners are in 1/256 pixel, the rectangle closed */
int bkn_tile_test(const bkn_triangle *triangle, int64_t x0, int64_t y0, int64_t x1, int64_t y1)
{
  const int64_t corner_x[2] = {x0, x1};
  const int64_t corner_y[2] = {y0, y1};
  for (int edge = 0; edge < 3; edge++) {
    int64_t best = INT64_MIN;
    for (int corner = 0; corner < 4; corner++) {
      int64_t value = edge_value(triangle, edge, corner_x[corner & 1], corner_y[corner >> 1]);
      if (value > best) best = value;
    }
    if (best < 0) return 0;
  }
  return 1;
}

/* Model instance */

bkn_model *bkn_model_create(void)
{
  bkn_model *model = (bkn_model *)checked_calloc(1, sizeof(bkn_model));
  if (bkn_arith_host_check() != 0) {
    fprintf(stderr, "bkn_model: host floating point does not round to nearest with subnormals\n");
    abort();
  }
  return model;
}

static void free_pass(bkn_model *model)
{
  int tiles = (int)(model->desc.tiles_x * model->desc.tiles_y);
  int domains = (int)model->desc.strips;

  if (model->tile_list)
    for (int tile = 0; tile < tiles; tile++) free(model->tile_list[tile].item);
  if (model->large_list)
    for (int domain = 0; domain < domains; domain++) free(model->large_list[domain].item);
  if (model->collected_tile)
    for (int tile = 0; tile < tiles; tile++) free(model->collected_tile[tile].item);
  if (model->collected_large)
    for (int domain = 0; domain < domains; domain++) free(model->collected_large[domain].item);
  free(model->tile_list);
  free(model->large_list);
  free(model->collected_tile);
  free(model->collected_large);
  free(model->triangle);
  for (int target = 0; target < BKN_MAX_TARGETS; target++) free(model->color[target]);
  free(model->depth);
  free(model->stencil);

  model->tile_list = NULL;
  model->large_list = NULL;
  model->collected_tile = NULL;
  model->collected_large = NULL;
  model->triangle = NULL;
  model->triangles = 0;
  model->triangle_capacity = 0;
  for (int target = 0; target < BKN_MAX_TARGETS; target++) model->color[target] = NULL;
  model->depth = NULL;
  model->stencil = NULL;
  memset(&model->desc, 0, sizeof(model->desc));
  memset(model->counter, 0, sizeof(model->counter));
  model->open = 0;
  model->rejected = 0;
  model->tlast_seen = 0;
  model->finished = 0;
  model->strip = 0;
  model->last_strip_ended = 0;
}

void bkn_model_destroy(bkn_model *model)
{
  if (!model) return;
  free_pass(model);
  memory_free(&model->memory);
  memory_free(&model->design);
  free(model);
}

void bkn_model_reset(bkn_model *model)
{
  free_pass(model);
  memory_free(&model->memory);
  memory_free(&model->design);
}

void bkn_model_write32(bkn_model *model, uint64_t address, uint32_t data)
{
  memory_write32(&model->memory, address, data);
}

uint32_t bkn_model_read32(bkn_model *model, uint64_t address)
{
  return memory_read32(&model->memory, address);
}

void bkn_model_design_write32(bkn_model *model, uint64_t address, uint32_t data)
{
  memory_write32(&model->design, address, data);
}

uint32_t bkn_model_design_read32(bkn_model *model, uint64_t address)
{
  return memory_read32(&model->design, address);
}

void bkn_model_design_clear(bkn_model *model)
{
  memory_free(&model->design);
}

/* Pass start */

static size_t sample_index(const bkn_desc *desc, uint32_t x, uint32_t y, uint32_t sample)
{
  return ((size_t)y * desc->width + x) * desc->samples + sample;
}

static void init_samples(bkn_model *model)
{
  const bkn_desc *desc = &model->desc;
  size_t count = (size_t)desc->width * desc->height * desc->samples;

  for (uint32_t target = 0; target < desc->targets; target++) {
    const bkn_target_desc *entry = &desc->target[target];
    uint32_t bytes = bkn_format_bytes(entry->format);
    model->color[target] = (uint64_t *)checked_calloc(count, sizeof(uint64_t));
    for (uint32_t y = 0; y < desc->height; y++) {
      for (uint32_t x = 0; x < desc->width; x++) {
        uint64_t value = entry->clear;
        if ((desc->color_load >> target) & 1u) {
          uint64_t address = bkn_surface_address(entry->base, entry->pitch, entry->layout, bytes, x, y);
          value = memory_read32(&model->memory, address);
          if (bytes == 8) value |= (uint64_t)memory_read32(&model->memory, address + 4) << 32;
        }
        for (uint32_t sample = 0; sample < desc->samples; sample++)
          model->color[target][sample_index(desc, x, y, sample)] = value;
      }
    }
  }

  if (desc->depth_format == BKN_DEPTH_NONE) return;
  model->depth = (uint32_t *)checked_calloc(count, sizeof(uint32_t));
  model->stencil = (uint8_t *)checked_calloc(count, sizeof(uint8_t));
  uint32_t depth_bytes = desc->depth_format == BKN_DEPTH_D24S8 ? 4u : 8u;
  for (uint32_t y = 0; y < desc->height; y++) {
    for (uint32_t x = 0; x < desc->width; x++) {
      uint32_t depth = bkn_depth_of_clear(desc->depth_format, desc->depth_clear);
      uint32_t stencil = desc->stencil_clear;
      if (desc->depth_load) {
        uint64_t address = bkn_surface_address(desc->depth_base, desc->depth_pitch, desc->depth_layout, depth_bytes, x, y);
        uint32_t low = memory_read32(&model->memory, address);
        if (desc->depth_format == BKN_DEPTH_D24S8) {
          depth = low & 0xFFFFFFu;
          stencil = low >> 24;
        } else {
          depth = low;
          stencil = memory_read32(&model->memory, address + 4) & 0xFFu;
        }
      }
      for (uint32_t sample = 0; sample < desc->samples; sample++) {
        model->depth[sample_index(desc, x, y, sample)] = depth;
        model->stencil[sample_index(desc, x, y, sample)] = (uint8_t)stencil;
      }
    }
  }
}

uint32_t bkn_model_begin_pass(bkn_model *model, const uint32_t descriptor[BKN_DESC_WORDS], const uint32_t *states)
{
  if (model->open) {
    if (!model->tlast_seen && !model->rejected)
      printf("bkn_model: warning: pass started before TLAST of the previous pass\n");
    bkn_model_finish_pass(model);
  }
  free_pass(model);

  uint32_t reasons = bkn_decode_desc(descriptor, &model->desc);
  model->open = 1;
  if (reasons) {
    model->rejected = 1;
    return reasons;
  }

  /* State records, read from memory unless given */
  for (uint32_t index = 0; index < BKN_STATES; index++) {
    uint32_t words[BKN_STATE_WORDS] = {0};
    if (index < model->desc.state_count) {
      for (int word = 0; word < BKN_STATE_WORDS; word++)
        words[word] = states ? states[index * BKN_STATE_WORDS + word]
                             : memory_read32(&model->memory, model->desc.state_base + 64ull * index + 4ull * word);
    }
    bkn_decode_state(words, &model->state[index]);
  }

  int tiles = (int)(model->desc.tiles_x * model->desc.tiles_y);
  model->tile_list = (index_list *)checked_calloc((size_t)tiles, sizeof(index_list));
  model->large_list = (index_list *)checked_calloc(model->desc.strips, sizeof(index_list));
  model->collected_tile = (collected_list *)checked_calloc((size_t)tiles, sizeof(collected_list));
  model->collected_large = (collected_list *)checked_calloc(model->desc.strips, sizeof(collected_list));
  init_samples(model);
  return 0;
}

uint32_t bkn_model_begin_pass_at(bkn_model *model, uint64_t address)
{
  uint32_t words[BKN_DESC_WORDS];
  for (int word = 0; word < BKN_DESC_WORDS; word++) words[word] = memory_read32(&model->memory, address + 4ull * word);
  return bkn_model_begin_pass(model, words, NULL);
}

/* Rendering of one triangle */

typedef struct {
  int64_t x0;
  int64_t y0;
  int64_t x1;
  int64_t y1;
} pixel_rect;

static pixel_rect clip_rect(const bkn_desc *desc, uint32_t strip)
{
  pixel_rect clip;
  clip.x0 = desc->scissor_x0;
  clip.y0 = desc->scissor_y0;
  clip.x1 = desc->scissor_x1 < desc->width ? desc->scissor_x1 : desc->width;
  clip.y1 = desc->scissor_y1 < desc->height ? desc->scissor_y1 : desc->height;
  if (desc->strip_mode) {
    int64_t rows = (int64_t)desc->strip_rows * desc->tile_height;
    if (clip.y0 < strip * rows) clip.y0 = strip * rows;
    if (clip.y1 > (strip + 1) * rows) clip.y1 = (strip + 1) * rows;
  }
  return clip;
}

static pixel_rect pixel_box(const bkn_triangle *triangle)
{
  pixel_rect box;
  int32_t min_x = triangle->x[0], max_x = triangle->x[0], min_y = triangle->y[0], max_y = triangle->y[0];
  for (int vertex = 1; vertex < 3; vertex++) {
    if (triangle->x[vertex] < min_x) min_x = triangle->x[vertex];
    if (triangle->x[vertex] > max_x) max_x = triangle->x[vertex];
    if (triangle->y[vertex] < min_y) min_y = triangle->y[vertex];
    if (triangle->y[vertex] > max_y) max_y = triangle->y[vertex];
  }
  box.x0 = floor_div(min_x, 256);
  box.y0 = floor_div(min_y, 256);
  box.x1 = floor_div(max_x, 256) + 1;
  box.y1 = floor_div(max_y, 256) + 1;
  return box;
}

static pixel_rect intersect(pixel_rect a, pixel_rect b)
{
  pixel_rect result;
  result.x0 = a.x0 > b.x0 ? a.x0 : b.x0;
  result.y0 = a.y0 > b.y0 ? a.y0 : b.y0;
  result.x1 = a.x1 < b.x1 ? a.x1 : b.x1;
  result.y1 = a.y1 < b.y1 ? a.y1 : b.y1;
  return result;
}

static int rect_empty(pixel_rect rect)
{
  return rect.x0 >= rect.x1 || rect.y0 >= rect.y1;
}

static void apply_stencil(uint8_t *stored, const bkn_stencil_state *stencil, uint32_t op)
{
  uint32_t result = bkn_stencil_op(op, *stored, stencil->reference);
  *stored = (uint8_t)((*stored & ~stencil->write_mask) | (result & stencil->write_mask));
}

/* Returns nonzero when the sample survives */
static int depth_stencil(bkn_model *model, const bkn_state *state, const bkn_triangle *triangle, size_t index,
                         uint32_t incoming)
{
  const bkn_stencil_state *stencil = triangle->front ? &state->front : &state->back;
  uint8_t *stored_stencil = &model->stencil[index];

  if (state->stencil_enable) {
    uint32_t masked_reference = stencil->reference & stencil->read_mask;
    if (!bkn_compare(stencil->func, masked_reference, *stored_stencil & stencil->read_mask)) {
      apply_stencil(stored_stencil, stencil, stencil->fail_op);
      return 0;
    }
  }
  if (state->depth_enable && !bkn_compare(state->depth_func, incoming, model->depth[index])) {
    if (state->stencil_enable) apply_stencil(stored_stencil, stencil, stencil->depth_fail_op);
    return 0;
  }
  if (state->stencil_enable) apply_stencil(stored_stencil, stencil, stencil->pass_op);
  if (state->depth_enable && state->depth_write) model->depth[index] = incoming;
  return 1;
}

static void render_triangle(bkn_model *model, const bkn_triangle *triangle)
{
  const bkn_desc *desc = &model->desc;
  const bkn_state *state = &model->state[triangle->state_id];
  const int (*offset)[2] = bkn_sample_offset[desc->samples_code];
  int has_depth = desc->depth_format != BKN_DEPTH_NONE;
  int d24 = desc->depth_format == BKN_DEPTH_D24S8;
  pixel_rect area = intersect(pixel_box(triangle), clip_rect(desc, triangle->strip));
  bkn_plane plane;
  int64_t origin_tile_x = -1, origin_tile_y = -1;
  uint32_t origin = 0;

  if (rect_empty(area)) return;
  if (has_depth) bkn_plane_setup(triangle->x, triangle->y, triangle->z, triangle->area, d24, &plane);

  for (int64_t py = area.y0; py < area.y1; py++) {
    for (int64_t px = area.x0; px < area.x1; px++) {
      uint32_t mask = 0;
      for (uint32_t sample = 0; sample < desc->samples; sample++) {
        int64_t sx = 256 * px + 128 + offset[sample][0];
        int64_t sy = 256 * py + 128 + offset[sample][1];
        if (bkn_triangle_covers(triangle, sx, sy)) mask |= 1u << sample;
      }
      if (!mask) continue;

      bkn_shader_output shaded[BKN_MAX_TARGETS];
      for (uint32_t target = 0; target < desc->targets; target++)
        bkn_shader(triangle->prim_id, triangle->state_id, (uint32_t)px, (uint32_t)py, target, &shaded[target]);
      for (uint32_t sample = 0; sample < desc->samples; sample++)
        if ((mask >> sample) & 1u) model->counter[BKN_COUNT_SAMPLES_COVERED]++;
      if (state->may_discard && shaded[0].discard) continue;

      /* Plane value at the origin of this pixel's tile */
      int64_t tile_x = px / desc->tile_width;
      int64_t tile_y = py / desc->tile_height;
      int64_t origin_x = 256 * tile_x * desc->tile_width;
      int64_t origin_y = 256 * tile_y * desc->tile_height;
      if (has_depth && !state->writes_depth && (tile_x != origin_tile_x || tile_y != origin_tile_y)) {
        origin = bkn_plane_origin(&plane, origin_x, origin_y);
        origin_tile_x = tile_x;
        origin_tile_y = tile_y;
      }

      for (uint32_t sample = 0; sample < desc->samples; sample++) {
        if (!((mask >> sample) & 1u)) continue;
        size_t index = sample_index(desc, (uint32_t)px, (uint32_t)py, sample);
        if (has_depth) {
          uint32_t incoming;
          if (state->writes_depth) {
            incoming = d24 ? bkn_shader_depth_d24(shaded[0].depth) : bkn_shader_depth_d32(shaded[0].depth);
          } else {
            int64_t dx = 256 * px + 128 + offset[sample][0] - origin_x;
            int64_t dy = 256 * py + 128 + offset[sample][1] - origin_y;
            incoming = bkn_plane_sample(&plane, origin, dx, dy, d24);
          }
          if (!depth_stencil(model, state, triangle, index, incoming)) continue;
        }
        for (uint32_t target = 0; target < desc->targets; target++)
          model->color[target][index] = bkn_blend(desc->target[target].format, &state->blend[target],
                                                  state->blend_constant, shaded[target].color,
                                                  model->color[target][index]);
        model->counter[BKN_COUNT_SAMPLES_WRITTEN]++;
      }
    }
  }
}

/* Binning of one triangle */

static int bin_triangle(bkn_model *model, const uint32_t tdata[8], uint64_t tuser)
{
  const bkn_desc *desc = &model->desc;
  bkn_triangle triangle;
  uint32_t raw_state = (uint32_t)(tuser >> 32) & 0x3Fu;

  memset(&triangle, 0, sizeof(triangle));
  triangle.prim_id = (uint32_t)tuser;
  triangle.state_id = raw_state < desc->state_count ? raw_state : 0;
  triangle.strip = model->strip;
  for (int vertex = 0; vertex < 3; vertex++) {
    triangle.x[vertex] = sign_extend24(bits_of_words(tdata, 80 * vertex, 24));
    triangle.y[vertex] = sign_extend24(bits_of_words(tdata, 80 * vertex + 24, 24));
    triangle.z[vertex] = bkn_vertex_depth(bits_of_words(tdata, 80 * vertex + 48, 32));
  }
  model->counter[BKN_COUNT_TRIANGLES]++;

  /* Cull triangles that follow the end of the last strip */
  if (desc->strip_mode && model->last_strip_ended) {
    model->counter[BKN_COUNT_CULLED]++;
    return BKN_BEAT_CULLED;
  }

  /* Area and facing */
  const bkn_state *state = &model->state[triangle.state_id];
  int64_t area = bkn_double_area(triangle.x, triangle.y);
  if (area == 0) {
    model->counter[BKN_COUNT_CULLED]++;
    return BKN_BEAT_CULLED;
  }
  triangle.front = (area > 0) != (state->front_negative != 0);
  if ((state->cull == BKN_CULL_FRONT && triangle.front) || (state->cull == BKN_CULL_BACK && !triangle.front)) {
    model->counter[BKN_COUNT_CULLED]++;
    return BKN_BEAT_CULLED;
  }
  if (area < 0) {
    int32_t x = triangle.x[1], y = triangle.y[1];
    uint32_t z = triangle.z[1];
    triangle.x[1] = triangle.x[2];
    triangle.y[1] = triangle.y[2];
    triangle.z[1] = triangle.z[2];
    triangle.x[2] = x;
    triangle.y[2] = y;
    triangle.z[2] = z;
    area = -area;
  }
  triangle.area = area;

  /* Pixel box against the clip rectangle */
  pixel_rect box = pixel_box(&triangle);
  pixel_rect clipped = intersect(box, clip_rect(desc, model->strip));
  if (rect_empty(clipped)) {
    model->counter[BKN_COUNT_CULLED]++;
    return BKN_BEAT_CULLED;
  }

  /* Some sample index must have an x and a y position inside the vertex box */
  int64_t min_x = triangle.x[0], max_x = triangle.x[0], min_y = triangle.y[0], max_y = triangle.y[0];
  for (int vertex = 1; vertex < 3; vertex++) {
    if (triangle.x[vertex] < min_x) min_x = triangle.x[vertex];
    if (triangle.x[vertex] > max_x) max_x = triangle.x[vertex];
    if (triangle.y[vertex] < min_y) min_y = triangle.y[vertex];
    if (triangle.y[vertex] > max_y) max_y = triangle.y[vertex];
  }
  int any_sample = 0;
  for (uint32_t sample = 0; sample < desc->samples; sample++) {
    int ox = bkn_sample_offset[desc->samples_code][sample][0];
    int oy = bkn_sample_offset[desc->samples_code][sample][1];
    int has_x = ceil_div(min_x - 128 - ox, 256) <= floor_div(max_x - 128 - ox, 256);
    int has_y = ceil_div(min_y - 128 - oy, 256) <= floor_div(max_y - 128 - oy, 256);
    if (has_x && has_y) any_sample = 1;
  }
  if (!any_sample) {
    model->counter[BKN_COUNT_CULLED]++;
    return BKN_BEAT_CULLED;
  }

  /* Tile box */
  int64_t tile_x0 = clipped.x0 / desc->tile_width;
  int64_t tile_x1 = (clipped.x1 - 1) / desc->tile_width;
  int64_t tile_y0 = clipped.y0 / desc->tile_height;
  int64_t tile_y1 = (clipped.y1 - 1) / desc->tile_height;
  int64_t tile_count = (tile_x1 - tile_x0 + 1) * (tile_y1 - tile_y0 + 1);

  if (model->triangles == model->triangle_capacity) {
    model->triangle_capacity = model->triangle_capacity ? 2 * model->triangle_capacity : 64;
    model->triangle = (bkn_triangle *)checked_realloc(model->triangle,
                                                      (size_t)model->triangle_capacity * sizeof(bkn_triangle));
  }
  int index = model->triangles;
  triangle.sequence = (uint32_t)index;

  int result;
  if (desc->large_threshold && tile_count > desc->large_threshold) {
    index_append(&model->large_list[model->strip], index);
    model->counter[BKN_COUNT_LARGE]++;
    result = BKN_BEAT_LARGE;
  } else {
    int hits = 0;
    for (int64_t tile_y = tile_y0; tile_y <= tile_y1; tile_y++) {
      for (int64_t tile_x = tile_x0; tile_x <= tile_x1; tile_x++) {
        int64_t x0 = 256 * tile_x * desc->tile_width;
        int64_t y0 = 256 * tile_y * desc->tile_height;
        if (!bkn_tile_test(&triangle, x0, y0, x0 + 256 * desc->tile_width, y0 + 256 * desc->tile_height)) continue;
        index_append(&model->tile_list[tile_y * desc->tiles_x + tile_x], index);
        hits++;
      }
    }
    if (!hits) return BKN_BEAT_NO_HITS;
    model->counter[BKN_COUNT_HITS] += (uint32_t)hits;
    result = BKN_BEAT_LISTED;
  }

  model->triangle[model->triangles++] = triangle;
  model->counter[BKN_COUNT_RECORDS]++;
  render_triangle(model, &model->triangle[index]);
  return result;
}

int bkn_model_push_beat(bkn_model *model, const uint32_t tdata[8], uint64_t tuser, int tlast)
{
  int marker = (int)((tuser >> 39) & 1u);
  int end_of_strip = (int)((tuser >> 38) & 1u);
  int result = BKN_BEAT_MARKER;

  if (!model->open || model->tlast_seen) {
    printf("bkn_model: warning: beat with no open pass dropped\n");
    return BKN_BEAT_DROPPED;
  }
  if (model->rejected) {
    if (tlast) model->tlast_seen = 1;
    return BKN_BEAT_DROPPED;
  }

  model->counter[BKN_COUNT_BEATS]++;
  if (!marker) result = bin_triangle(model, tdata, tuser);

  /* Step to the next strip, or close the last one */
  if (model->desc.strip_mode && end_of_strip) {
    if (model->strip + 1 < model->desc.strips) {
      model->strip++;
    } else {
      model->last_strip_ended = 1;
    }
  }
  if (tlast) model->tlast_seen = 1;
  return result;
}

/* Pass end: resolve and store */

static void store_pass(bkn_model *model)
{
  const bkn_desc *desc = &model->desc;

  for (uint32_t target = 0; target < desc->targets; target++) {
    const bkn_target_desc *entry = &desc->target[target];
    uint32_t bytes = bkn_format_bytes(entry->format);
    if ((desc->color_discard >> target) & 1u) continue;
    for (uint32_t y = 0; y < desc->height; y++) {
      for (uint32_t x = 0; x < desc->width; x++) {
        uint64_t value = bkn_model_pixel(model, (int)target, (int)x, (int)y);
        uint64_t address = bkn_surface_address(entry->base, entry->pitch, entry->layout, bytes, x, y);
        memory_write32(&model->memory, address, (uint32_t)value);
        if (bytes == 8) memory_write32(&model->memory, address + 4, (uint32_t)(value >> 32));
      }
    }
  }

  if (desc->depth_format == BKN_DEPTH_NONE || desc->depth_discard) return;
  for (uint32_t y = 0; y < desc->height; y++) {
    for (uint32_t x = 0; x < desc->width; x++) {
      size_t index = sample_index(desc, x, y, 0);
      if (desc->depth_format == BKN_DEPTH_D24S8) {
        uint64_t address = bkn_surface_address(desc->depth_base, desc->depth_pitch, desc->depth_layout, 4, x, y);
        memory_write32(&model->memory, address, (model->depth[index] & 0xFFFFFFu) | ((uint32_t)model->stencil[index] << 24));
      } else {
        uint64_t address = bkn_surface_address(desc->depth_base, desc->depth_pitch, desc->depth_layout, 8, x, y);
        memory_write32(&model->memory, address, model->depth[index]);
        memory_write32(&model->memory, address + 4, model->stencil[index]);
      }
    }
  }
}

int bkn_model_finish_pass(bkn_model *model)
{
  if (!model->open) return -1;
  if (!model->tlast_seen) printf("bkn_model: warning: pass finished before its TLAST\n");
  model->open = 0;
  if (model->rejected) return 0;
  store_pass(model);
  model->finished = 1;
  return 0;
}

/* Queries */

const bkn_desc *bkn_model_desc(const bkn_model *model)
{
  return &model->desc;
}

uint32_t bkn_model_counter(const bkn_model *model, int counter)
{
  return counter >= 0 && counter < BKN_COUNTERS ? model->counter[counter] : 0;
}

int bkn_model_domains(const bkn_model *model)
{
  return model->tile_list ? (int)model->desc.strips : 0;
}

static int valid_tile(const bkn_model *model, int tile_x, int tile_y)
{
  return model->tile_list && tile_x >= 0 && tile_y >= 0 && (uint32_t)tile_x < model->desc.tiles_x &&
         (uint32_t)tile_y < model->desc.tiles_y;
}

int bkn_model_tile_domain(const bkn_model *model, int tile_x, int tile_y)
{
  if (!valid_tile(model, tile_x, tile_y)) return -1;
  return model->desc.strip_mode ? tile_y / (int)model->desc.strip_rows : 0;
}

int bkn_model_tile_count(const bkn_model *model, int tile_x, int tile_y)
{
  if (!valid_tile(model, tile_x, tile_y)) return -1;
  return model->tile_list[tile_y * (int)model->desc.tiles_x + tile_x].count;
}

const bkn_triangle *bkn_model_tile_entry(const bkn_model *model, int tile_x, int tile_y, int index)
{
  if (!valid_tile(model, tile_x, tile_y)) return NULL;
  const index_list *list = &model->tile_list[tile_y * (int)model->desc.tiles_x + tile_x];
  return index >= 0 && index < list->count ? &model->triangle[list->item[index]] : NULL;
}

int bkn_model_large_count(const bkn_model *model, int domain)
{
  if (!model->large_list || domain < 0 || (uint32_t)domain >= model->desc.strips) return -1;
  return model->large_list[domain].count;
}

const bkn_triangle *bkn_model_large_entry(const bkn_model *model, int domain, int index)
{
  if (bkn_model_large_count(model, domain) < 0) return NULL;
  const index_list *list = &model->large_list[domain];
  return index >= 0 && index < list->count ? &model->triangle[list->item[index]] : NULL;
}

static int valid_sample(const bkn_model *model, int x, int y, int sample)
{
  return model->tile_list && x >= 0 && y >= 0 && sample >= 0 && (uint32_t)x < model->desc.width &&
         (uint32_t)y < model->desc.height && (uint32_t)sample < model->desc.samples;
}

uint64_t bkn_model_pixel(const bkn_model *model, int target, int x, int y)
{
  if (!valid_sample(model, x, y, 0) || target < 0 || (uint32_t)target >= model->desc.targets) return 0;
  return bkn_resolve(model->desc.target[target].format, model->desc.samples,
                     &model->color[target][sample_index(&model->desc, (uint32_t)x, (uint32_t)y, 0)]);
}

uint64_t bkn_model_sample_color(const bkn_model *model, int target, int x, int y, int sample)
{
  if (!valid_sample(model, x, y, sample) || target < 0 || (uint32_t)target >= model->desc.targets) return 0;
  return model->color[target][sample_index(&model->desc, (uint32_t)x, (uint32_t)y, (uint32_t)sample)];
}

uint32_t bkn_model_sample_depth(const bkn_model *model, int x, int y, int sample)
{
  if (!valid_sample(model, x, y, sample) || !model->depth) return 0;
  return model->depth[sample_index(&model->desc, (uint32_t)x, (uint32_t)y, (uint32_t)sample)];
}

uint32_t bkn_model_sample_stencil(const bkn_model *model, int x, int y, int sample)
{
  if (!valid_sample(model, x, y, sample) || !model->stencil) return 0;
  return model->stencil[sample_index(&model->desc, (uint32_t)x, (uint32_t)y, (uint32_t)sample)];
}

/* Header area of a domain and the tiles it covers */

static uint64_t domain_header_base(const bkn_desc *desc, int domain)
{
  return desc->header_base + (desc->strip_mode ? (uint64_t)domain * desc->header_stride : 0);
}

static void domain_rows(const bkn_desc *desc, int domain, uint32_t *first, uint32_t *last)
{
  if (desc->strip_mode) {
    *first = (uint32_t)domain * desc->strip_rows;
    *last = *first + desc->strip_rows;
    if (*last > desc->tiles_y) *last = desc->tiles_y;
  } else {
    *first = 0;
    *last = desc->tiles_y;
  }
}

/* Lists read back from the design's memory image */

void bkn_model_collect_clear(bkn_model *model)
{
  int tiles = (int)(model->desc.tiles_x * model->desc.tiles_y);
  if (!model->collected_tile) return;
  for (int tile = 0; tile < tiles; tile++) model->collected_tile[tile].count = 0;
  for (uint32_t domain = 0; domain < model->desc.strips; domain++) model->collected_large[domain].count = 0;
}

static int read_list(bkn_model *model, uint64_t header_address, collected_list *list, const char *name)
{
  const bkn_desc *desc = &model->desc;
  uint32_t pointer = memory_read32(&model->design, header_address);
  uint32_t count = memory_read32(&model->design, header_address + 4);
  uint64_t pool_chunks = desc->pool_bytes / 128;

  if (count == 0) {
    if (pointer != 0) {
      printf("bkn_model: %s: empty list with head pointer %08x\n", name, pointer);
      return 1;
    }
    return 0;
  }
  for (uint32_t entry_index = 0; entry_index < count; entry_index++) {
    uint32_t slot_in_chunk = entry_index % 31;
    if (slot_in_chunk == 0) {
      if (!(pointer >> 31) || (pointer & 0x7FFFFFFFu) >= pool_chunks) {
        printf("bkn_model: %s: bad chunk pointer %08x at entry %u of %u\n", name, pointer, entry_index, count);
        return 1;
      }
    }
    uint64_t chunk = desc->pool_base + 128ull * (pointer & 0x7FFFFFFFu);
    uint32_t entry = memory_read32(&model->design, chunk + 4ull * slot_in_chunk);
    uint32_t slot = entry & 0xFu;
    uint32_t block = (entry >> 4) & 0xFFFFFFu;
    if ((entry >> 28) || slot >= 14 || 512ull * block >= desc->pool_bytes) {
      printf("bkn_model: %s: bad entry %08x at %u\n", name, entry, entry_index);
      return 1;
    }
    uint64_t block_address = desc->pool_base + 512ull * block;
    collected_entry collected;
    collected.prim_id = memory_read32(&model->design, block_address + 448 + 4ull * slot);
    for (int word = 0; word < BKN_RECORD_WORDS; word++)
      collected.words[word] = memory_read32(&model->design, block_address + 32ull * slot + 4ull * word);
    collected_append(list, &collected);
    if (slot_in_chunk == 30) pointer = memory_read32(&model->design, chunk + 124);
  }
  return 0;
}

int bkn_model_collect_domain(bkn_model *model, int domain)
{
  const bkn_desc *desc = &model->desc;
  uint32_t first, last;
  char name[64];
  int errors = 0;

  if (!model->collected_tile || domain < 0 || (uint32_t)domain >= desc->strips) return 1;
  uint64_t base = domain_header_base(desc, domain);
  domain_rows(desc, domain, &first, &last);

  snprintf(name, sizeof(name), "domain %d large list", domain);
  errors += read_list(model, base, &model->collected_large[domain], name);
  for (uint32_t tile_y = first; tile_y < last; tile_y++) {
    for (uint32_t tile_x = 0; tile_x < desc->tiles_x; tile_x++) {
      uint64_t header = base + 32 + 8ull * ((tile_y - first) * desc->tiles_x + tile_x);
      snprintf(name, sizeof(name), "tile (%u, %u)", tile_x, tile_y);
      errors += read_list(model, header, &model->collected_tile[tile_y * desc->tiles_x + tile_x], name);
    }
  }
  return errors;
}

static int compare_list(const bkn_model *model, const index_list *expected, const collected_list *seen,
                        const char *name, int shown)
{
  int mismatches = 0;

  if (expected->count != seen->count) {
    if (shown < 10) printf("bkn_model: %s: %d entries expected, %d seen\n", name, expected->count, seen->count);
    mismatches++;
  }
  int common = expected->count < seen->count ? expected->count : seen->count;
  for (int index = 0; index < common; index++) {
    const bkn_triangle *triangle = &model->triangle[expected->item[index]];
    uint32_t words[BKN_RECORD_WORDS];
    bkn_record_words(triangle, words);
    if (triangle->prim_id != seen->item[index].prim_id ||
        memcmp(words, seen->item[index].words, sizeof(words)) != 0) {
      if (shown + mismatches < 10)
        printf("bkn_model: %s: entry %d expected primitive %08x, seen %08x%s\n", name, index, triangle->prim_id,
               seen->item[index].prim_id,
               triangle->prim_id == seen->item[index].prim_id ? " with a different record" : "");
      mismatches++;
    }
  }
  return mismatches;
}

int bkn_model_compare_lists(bkn_model *model)
{
  const bkn_desc *desc = &model->desc;
  char name[64];
  int mismatches = 0;

  if (!model->collected_tile) return 1;
  for (uint32_t domain = 0; domain < desc->strips; domain++) {
    snprintf(name, sizeof(name), "domain %u large list", domain);
    mismatches += compare_list(model, &model->large_list[domain], &model->collected_large[domain], name, mismatches);
  }
  for (uint32_t tile = 0; tile < desc->tiles_x * desc->tiles_y; tile++) {
    snprintf(name, sizeof(name), "tile (%u, %u)", tile % desc->tiles_x, tile / desc->tiles_x);
    mismatches += compare_list(model, &model->tile_list[tile], &model->collected_tile[tile], name, mismatches);
  }
  return mismatches;
}

/* A list image in the design memory laid out as the specification's formats, for testing the reader */

static void write_list(bkn_model *model, uint64_t header, const index_list *list, const uint32_t *entry_of,
                       uint64_t *next_unit, uint32_t *free_chunks, uint64_t *chunk_cursor)
{
  const bkn_desc *desc = &model->desc;
  uint64_t previous = 0;

  memory_write32(&model->design, header, 0);
  memory_write32(&model->design, header + 4, (uint32_t)list->count);
  for (int index = 0; index < list->count; index++) {
    if (index % 31 == 0) {
      if (*free_chunks == 0) {
        *chunk_cursor = *next_unit;
        *next_unit += 512;
        *free_chunks = 4;
      }
      uint64_t chunk = *chunk_cursor;
      *chunk_cursor += 128;
      (*free_chunks)--;
      uint32_t pointer = 0x80000000u | (uint32_t)((chunk - desc->pool_base) / 128);
      memory_write32(&model->design, previous ? previous + 124 : header, pointer);
      memory_write32(&model->design, chunk + 124, 0);
      previous = chunk;
    }
    memory_write32(&model->design, previous + 4ull * (index % 31), entry_of[list->item[index]]);
  }
}

int bkn_model_write_list_image(bkn_model *model)
{
  const bkn_desc *desc = &model->desc;
  uint64_t next_unit = desc->pool_base;
  uint32_t *entry_of;

  if (!model->tile_list) return 1;
  entry_of = (uint32_t *)checked_calloc((size_t)model->triangles, sizeof(uint32_t));
  for (uint32_t domain = 0; domain < desc->strips; domain++) {
    uint32_t first, last, slot = 14;
    uint64_t block = 0;
    uint32_t free_chunks = 0;
    uint64_t chunk_cursor = 0;

    /* Records in submission order, 14 to a block */
    for (int index = 0; index < model->triangles; index++) {
      const bkn_triangle *triangle = &model->triangle[index];
      uint32_t words[BKN_RECORD_WORDS];
      if (desc->strip_mode && triangle->strip != domain) continue;
      if (slot == 14) {
        block = next_unit;
        next_unit += 512;
        slot = 0;
        for (int word = 0; word < 128; word++) memory_write32(&model->design, block + 4ull * word, 0);
      }
      bkn_record_words(triangle, words);
      for (int word = 0; word < BKN_RECORD_WORDS; word++)
        memory_write32(&model->design, block + 32ull * slot + 4ull * word, words[word]);
      memory_write32(&model->design, block + 448 + 4ull * slot, triangle->prim_id);
      entry_of[index] = (uint32_t)(((block - desc->pool_base) / 512) << 4) | slot;
      slot++;
    }

    uint64_t base = domain_header_base(desc, (int)domain);
    domain_rows(desc, (int)domain, &first, &last);
    write_list(model, base, &model->large_list[domain], entry_of, &next_unit, &free_chunks, &chunk_cursor);
    for (uint32_t tile_y = first; tile_y < last; tile_y++)
      for (uint32_t tile_x = 0; tile_x < desc->tiles_x; tile_x++)
        write_list(model, base + 32 + 8ull * ((tile_y - first) * desc->tiles_x + tile_x),
                   &model->tile_list[tile_y * desc->tiles_x + tile_x], entry_of, &next_unit, &free_chunks,
                   &chunk_cursor);
  }
  free(entry_of);
  return next_unit > desc->pool_base + desc->pool_bytes ? 1 : 0;
}
