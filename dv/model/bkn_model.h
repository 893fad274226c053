/* Baikonur-TBR reference model */

#ifndef BKN_MODEL_H
#define BKN_MODEL_H

#include <stdint.h>

#include "bkn_arith.h"

#ifdef __cplusplus
extern "C" {
#endif

enum {
  BKN_MAX_TARGETS = 4,
  BKN_STATES = 64,
  BKN_DESC_WORDS = 64,
  BKN_STATE_WORDS = 16,
  BKN_RECORD_WORDS = 8,
  BKN_MAX_SAMPLES = 4
};

/* Reasons for refusing a descriptor, OR-ed */
enum {
  BKN_DESC_ENCODING = 1 << 0,
  BKN_DESC_STRIP_ROWS = 1 << 1,
  BKN_DESC_SCISSOR = 1 << 2,
  BKN_DESC_ALIGNMENT = 1 << 3,
  BKN_DESC_PITCH = 1 << 4,
  BKN_DESC_POOL = 1 << 5,
  BKN_DESC_COLOR_FOOTPRINT = 1 << 6,
  BKN_DESC_DS_FOOTPRINT = 1 << 7,
  BKN_DESC_HEADER = 1 << 8,
  BKN_DESC_SCRATCH = 1 << 9
};

enum { BKN_FORMAT_RGBA8, BKN_FORMAT_RGB10A2, BKN_FORMAT_RGBA16F, BKN_FORMAT_R32F };
enum { BKN_DEPTH_NONE, BKN_DEPTH_D24S8, BKN_DEPTH_D32F_S8 };
enum { BKN_LAYOUT_LINEAR, BKN_LAYOUT_BLOCKED };
enum { BKN_CULL_NONE, BKN_CULL_FRONT, BKN_CULL_BACK };

enum {
  BKN_FUNC_NEVER, BKN_FUNC_LESS, BKN_FUNC_EQUAL, BKN_FUNC_LEQUAL,
  BKN_FUNC_GREATER, BKN_FUNC_NOTEQUAL, BKN_FUNC_GEQUAL, BKN_FUNC_ALWAYS
};

enum {
  BKN_STENCIL_KEEP, BKN_STENCIL_ZERO, BKN_STENCIL_REPLACE, BKN_STENCIL_INCR_SAT,
  BKN_STENCIL_DECR_SAT, BKN_STENCIL_INVERT, BKN_STENCIL_INCR_WRAP, BKN_STENCIL_DECR_WRAP
};

enum {
  BKN_FACTOR_ZERO, BKN_FACTOR_ONE, BKN_FACTOR_SRC_COLOR, BKN_FACTOR_ONE_MINUS_SRC_COLOR,
  BKN_FACTOR_DST_COLOR, BKN_FACTOR_ONE_MINUS_DST_COLOR, BKN_FACTOR_SRC_ALPHA,
  BKN_FACTOR_ONE_MINUS_SRC_ALPHA, BKN_FACTOR_DST_ALPHA, BKN_FACTOR_ONE_MINUS_DST_ALPHA,
  BKN_FACTOR_CONSTANT_COLOR, BKN_FACTOR_ONE_MINUS_CONSTANT_COLOR, BKN_FACTOR_CONSTANT_ALPHA,
  BKN_FACTOR_ONE_MINUS_CONSTANT_ALPHA, BKN_FACTOR_SRC_ALPHA_SATURATE
};

enum {
  BKN_EQUATION_ADD, BKN_EQUATION_SUBTRACT, BKN_EQUATION_REVERSE_SUBTRACT,
  BKN_EQUATION_MIN, BKN_EQUATION_MAX
};

/* Outcome of one stream beat */
enum {
  BKN_BEAT_DROPPED,
  BKN_BEAT_MARKER,
  BKN_BEAT_CULLED,
  BKN_BEAT_LISTED,
  BKN_BEAT_LARGE,
  BKN_BEAT_NO_HITS
};

/* Counters of the current pass */
enum {
  BKN_COUNT_BEATS,
  BKN_COUNT_TRIANGLES,
  BKN_COUNT_CULLED,
  BKN_COUNT_HITS,
  BKN_COUNT_LARGE,
  BKN_COUNT_RECORDS,
  BKN_COUNT_SAMPLES_COVERED,
  BKN_COUNT_SAMPLES_WRITTEN,
  BKN_COUNTERS
};

typedef struct {
  uint32_t func;
  uint32_t fail_op;
  uint32_t depth_fail_op;
  uint32_t pass_op;
  uint32_t reference;
  uint32_t read_mask;
  uint32_t write_mask;
} bkn_stencil_state;

typedef struct {
  uint32_t enable;
  uint32_t src_color;
  uint32_t dst_color;
  uint32_t color_equation;
  uint32_t src_alpha;
  uint32_t dst_alpha;
  uint32_t alpha_equation;
  uint32_t write_mask;
} bkn_blend_state;

typedef struct {
  uint32_t cull;
  uint32_t front_negative;
  uint32_t depth_enable;
  uint32_t depth_func;
  uint32_t depth_write;
  uint32_t stencil_enable;
  uint32_t writes_depth;
  uint32_t may_discard;
  bkn_stencil_state front;
  bkn_stencil_state back;
  bkn_blend_state blend[BKN_MAX_TARGETS];
  uint32_t blend_constant[4];
} bkn_state;

typedef struct {
  uint64_t base;
  uint32_t format;
  uint32_t pitch;
  uint32_t layout;
  uint64_t clear;
} bkn_target_desc;

typedef struct {
  uint32_t tile_size;
  uint32_t samples_code;
  uint32_t targets;
  uint32_t depth_format;
  uint32_t tile_order;
  uint32_t strip_mode;
  uint32_t strip_rows;
  uint32_t width;
  uint32_t height;
  uint32_t scissor_x0;
  uint32_t scissor_y0;
  uint32_t scissor_x1;
  uint32_t scissor_y1;
  uint32_t color_load;
  uint32_t color_discard;
  uint32_t depth_load;
  uint32_t depth_discard;
  uint32_t large_threshold;
  uint64_t state_base;
  uint32_t state_count;
  uint64_t pool_base;
  uint32_t pool_bytes;
  uint64_t header_base;
  uint32_t header_bytes;
  uint64_t scratch_base;
  uint32_t scratch_bytes;
  uint64_t depth_base;
  uint32_t depth_pitch;
  uint32_t depth_layout;
  uint32_t depth_clear;
  uint32_t stencil_clear;
  uint32_t pass_id;
  bkn_target_desc target[BKN_MAX_TARGETS];

  /* Derived */
  uint32_t samples;
  uint32_t tile_width;
  uint32_t tile_height;
  uint32_t tiles_x;
  uint32_t tiles_y;
  uint32_t strips;
  uint32_t color_footprint;
  uint32_t ds_footprint;
  uint64_t header_stride;
  uint64_t header_needed;
  uint64_t scratch_stride;
  uint64_t scratch_needed;
} bkn_desc;

/* A binned triangle as its record holds it, after the swap */
typedef struct {
  uint32_t prim_id;
  int32_t x[3];
  int32_t y[3];
  uint32_t z[3];
  uint32_t state_id;
  uint32_t front;
  int64_t area;
  uint32_t strip;
  uint32_t sequence;
} bkn_triangle;

typedef struct {
  uint64_t color;
  uint32_t depth;
  uint32_t discard;
} bkn_shader_output;

/* Test shader, the same function as the testbench's shader model */
uint32_t bkn_shader_mix(uint32_t value);
void bkn_shader(uint32_t prim_id, uint32_t state_id, uint32_t x, uint32_t y, uint32_t target,
                bkn_shader_output *output);

/* Pixel operations */
extern const int bkn_sample_offset[3][BKN_MAX_SAMPLES][2];
int bkn_compare(uint32_t func, uint32_t incoming, uint32_t stored);
uint32_t bkn_stencil_op(uint32_t op, uint32_t old, uint32_t reference);
uint64_t bkn_blend(uint32_t format, const bkn_blend_state *blend, const uint32_t constant[4],
                   uint64_t source, uint64_t destination);
uint64_t bkn_resolve(uint32_t format, uint32_t samples, const uint64_t *values);
uint32_t bkn_format_bytes(uint32_t format);
uint64_t bkn_surface_address(uint64_t base, uint32_t pitch, uint32_t layout, uint32_t bytes,
                             uint32_t x, uint32_t y);
uint32_t bkn_least_pitch(uint32_t width, uint32_t layout, uint32_t bytes);
uint32_t bkn_depth_of_clear(uint32_t depth_format, uint32_t value);

/* Descriptor and state record decoding */
uint32_t bkn_decode_desc(const uint32_t words[BKN_DESC_WORDS], bkn_desc *desc);
void bkn_decode_state(const uint32_t words[BKN_STATE_WORDS], bkn_state *state);
void bkn_record_words(const bkn_triangle *triangle, uint32_t words[BKN_RECORD_WORDS]);

/* Coverage of one sample position in 1/256 pixel */
int bkn_triangle_covers(const bkn_triangle *triangle, int64_t sample_x, int64_t sample_y);
int bkn_tile_test(const bkn_triangle *triangle, int64_t x0, int64_t y0, int64_t x1, int64_t y1);

/* Model instance */
typedef struct bkn_model bkn_model;

bkn_model *bkn_model_create(void);
void bkn_model_destroy(bkn_model *model);
void bkn_model_reset(bkn_model *model);

void bkn_model_write32(bkn_model *model, uint64_t address, uint32_t data);
uint32_t bkn_model_read32(bkn_model *model, uint64_t address);
void bkn_model_design_write32(bkn_model *model, uint64_t address, uint32_t data);
uint32_t bkn_model_design_read32(bkn_model *model, uint64_t address);
void bkn_model_design_clear(bkn_model *model);

uint32_t bkn_model_begin_pass(bkn_model *model, const uint32_t descriptor[BKN_DESC_WORDS],
                              const uint32_t *states);
uint32_t bkn_model_begin_pass_at(bkn_model *model, uint64_t address);
int bkn_model_push_beat(bkn_model *model, const uint32_t tdata[8], uint64_t tuser, int tlast);
int bkn_model_finish_pass(bkn_model *model);

const bkn_desc *bkn_model_desc(const bkn_model *model);
uint32_t bkn_model_counter(const bkn_model *model, int counter);
int bkn_model_domains(const bkn_model *model);
int bkn_model_tile_domain(const bkn_model *model, int tile_x, int tile_y);
int bkn_model_tile_count(const bkn_model *model, int tile_x, int tile_y);
const bkn_triangle *bkn_model_tile_entry(const bkn_model *model, int tile_x, int tile_y, int index);
int bkn_model_large_count(const bkn_model *model, int domain);
const bkn_triangle *bkn_model_large_entry(const bkn_model *model, int domain, int index);

uint64_t bkn_model_pixel(const bkn_model *model, int target, int x, int y);
uint64_t bkn_model_sample_color(const bkn_model *model, int target, int x, int y, int sample);
uint32_t bkn_model_sample_depth(const bkn_model *model, int x, int y, int sample);
uint32_t bkn_model_sample_stencil(const bkn_model *model, int x, int y, int sample);

/* Lists read back from a memory image written by the design */
void bkn_model_collect_clear(bkn_model *model);
int bkn_model_collect_domain(bkn_model *model, int domain);
int bkn_model_compare_lists(bkn_model *model);
int bkn_model_write_list_image(bkn_model *model);

#ifdef __cplusplus
}
#endif

#endif
