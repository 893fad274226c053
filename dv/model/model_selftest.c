/* Reference model directed self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bkn_model.h"

static int checks;
static int failures;

#define CHECK(condition, ...)                            \
  do {                                                   \
    checks++;                                            \
    if (!(condition)) {                                  \
      failures++;                                        \
      if (failures <= 40) {                              \
        printf("  FAIL line %d: ", __LINE__);            \
        printf(__VA_ARGS__);                             \
        printf("\n");                                    \
      }                                                  \
    }                                                    \
  } while (0)

/* Sample offsets typed in from the specification, independent of the model's table */
static const int offsets_1x[1][2] = {{0, 0}};
static const int offsets_2x[2][2] = {{64, 64}, {-64, -64}};
static const int offsets_4x[4][2] = {{-32, -96}, {96, -32}, {-96, 32}, {32, 96}};

static const int (*sample_offsets(int samples))[2]
{
  return samples == 4 ? offsets_4x : samples == 2 ? offsets_2x : offsets_1x;
}

enum { BEAT_END_OF_STRIP = 1, BEAT_MARKER = 2, BEAT_LAST = 4 };

typedef struct {
  uint32_t desc[BKN_DESC_WORDS];
  uint32_t states[BKN_STATES * BKN_STATE_WORDS];
} pass_setup;

static uint32_t round_up256(uint32_t value)
{
  return (value + 255u) & ~255u;
}

/* One target, full scissor, generous pool, header and scratch regions */
static void setup_pass(pass_setup *setup, uint32_t width, uint32_t height, uint32_t tile_size, uint32_t samples_code,
                       uint32_t depth_format, uint32_t format)
{
  memset(setup, 0, sizeof(*setup));
  setup->desc[0] = tile_size | (samples_code << 2) | (depth_format << 6);
  setup->desc[1] = (width - 1) | ((height - 1) << 16);
  setup->desc[3] = width | (height << 16);
  setup->desc[6] = 0x00010000u;
  setup->desc[7] = (BKN_STATES - 1) << 8;
  setup->desc[8] = 0x00100000u;
  setup->desc[10] = 1u << 22;
  setup->desc[11] = 0x01000000u;
  setup->desc[13] = 1u << 22;
  setup->desc[14] = 0x02000000u;
  setup->desc[15] = 0x01;
  setup->desc[16] = 0xFFFFFF00u;
  setup->desc[17] = 0x10000000u;
  setup->desc[19] = round_up256(width * 8);
  setup->desc[24] = 0x20000000u;
  setup->desc[25] = format << 8;
  setup->desc[26] = round_up256(width * 8);
}

/* Stencil counts every covered sample, depth test off, blending off */
static void counting_state(uint32_t *state)
{
  memset(state, 0, BKN_STATE_WORDS * sizeof(uint32_t));
  state[0] = 1u << 8;
  state[1] = BKN_FUNC_ALWAYS | (BKN_STENCIL_INCR_WRAP << 9);
  state[2] = 0xFFu | (0xFFu << 8);
  state[3] = state[1];
  state[4] = state[2];
  for (int target = 0; target < BKN_MAX_TARGETS; target++) state[5 + target] = 0xFu << 24;
}

static void set_bits(uint32_t *words, int low, int width, uint32_t value)
{
  for (int bit = 0; bit < width; bit++) {
    int position = low + bit;
    words[position / 32] &= ~(1u << (position % 32));
    words[position / 32] |= ((value >> bit) & 1u) << (position % 32);
  }
}

static int push(bkn_model *model, uint32_t prim_id, uint32_t state_id, const int32_t vertex[3][2],
                const uint32_t z[3], int flags)
{
  uint32_t tdata[8] = {0};
  for (int index = 0; index < 3; index++) {
    set_bits(tdata, 80 * index, 24, (uint32_t)vertex[index][0] & 0xFFFFFFu);
    set_bits(tdata, 80 * index + 24, 24, (uint32_t)vertex[index][1] & 0xFFFFFFu);
    set_bits(tdata, 80 * index + 48, 32, z ? z[index] : 0x3F000000u);
  }
  uint64_t tuser = prim_id | ((uint64_t)state_id << 32) | ((uint64_t)((flags & BEAT_END_OF_STRIP) != 0) << 38) |
                   ((uint64_t)((flags & BEAT_MARKER) != 0) << 39);
  return bkn_model_push_beat(model, tdata, tuser, (flags & BEAT_LAST) != 0);
}

static void push_marker(bkn_model *model, int flags)
{
  const int32_t none[3][2] = {{0, 0}, {0, 0}, {0, 0}};
  push(model, 0, 0, none, NULL, flags | BEAT_MARKER);
}

/* Every covered sample's tile must list the triangle, or its domain's large list must */
static void check_conservative(bkn_model *model, const char *name)
{
  const bkn_desc *desc = bkn_model_desc(model);
  const int (*offset)[2] = sample_offsets((int)desc->samples);
  int missing = 0;

  for (uint32_t tile_y = 0; tile_y < desc->tiles_y; tile_y++) {
    for (uint32_t tile_x = 0; tile_x < desc->tiles_x; tile_x++) {
      int domain = bkn_model_tile_domain(model, (int)tile_x, (int)tile_y);
      for (int other_y = 0; other_y < (int)desc->tiles_y; other_y++) {
        for (int other_x = 0; other_x < (int)desc->tiles_x; other_x++) {
          for (int index = 0; index < bkn_model_tile_count(model, other_x, other_y); index++) {
            const bkn_triangle *triangle = bkn_model_tile_entry(model, other_x, other_y, index);
            int listed = 0;
            for (int own = 0; own < bkn_model_tile_count(model, (int)tile_x, (int)tile_y); own++)
              if (bkn_model_tile_entry(model, (int)tile_x, (int)tile_y, own)->sequence == triangle->sequence)
                listed = 1;
            for (int own = 0; own < bkn_model_large_count(model, domain); own++)
              if (bkn_model_large_entry(model, domain, own)->sequence == triangle->sequence) listed = 1;
            if (listed) continue;
            if (desc->strip_mode && triangle->strip != (uint32_t)domain) continue;
            for (uint32_t py = tile_y * desc->tile_height; py < (tile_y + 1) * desc->tile_height; py++)
              for (uint32_t px = tile_x * desc->tile_width; px < (tile_x + 1) * desc->tile_width; px++)
                for (uint32_t sample = 0; sample < desc->samples; sample++)
                  if (px < desc->width && py < desc->height &&
                      bkn_triangle_covers(triangle, 256 * (int64_t)px + 128 + offset[sample][0],
                                          256 * (int64_t)py + 128 + offset[sample][1]))
                    missing++;
          }
        }
      }
    }
  }
  CHECK(missing == 0, "%s: %d covered samples in tiles that do not list their triangle", name, missing);
}

static void check_list(bkn_model *model, int tile_x, int tile_y, const uint32_t *expected, int count,
                       const char *name)
{
  int seen = bkn_model_tile_count(model, tile_x, tile_y);
  CHECK(seen == count, "%s: tile (%d, %d) lists %d triangles, expected %d", name, tile_x, tile_y, seen, count);
  for (int index = 0; index < count && index < seen; index++) {
    uint32_t prim = bkn_model_tile_entry(model, tile_x, tile_y, index)->prim_id;
    CHECK(prim == expected[index], "%s: tile (%d, %d) entry %d is %u, expected %u", name, tile_x, tile_y, index,
          prim, expected[index]);
  }
}

/* The list image written in the specification's formats must read back, and a corrupted entry must not */
static void check_list_image(bkn_model *model, const char *name)
{
  const bkn_desc *desc = bkn_model_desc(model);
  int errors = 0;

  bkn_model_design_clear(model);
  CHECK(bkn_model_write_list_image(model) == 0, "%s: list image does not fit the pool", name);
  bkn_model_collect_clear(model);
  for (int domain = 0; domain < bkn_model_domains(model); domain++) errors += bkn_model_collect_domain(model, domain);
  CHECK(errors == 0, "%s: %d malformed lists in the image", name, errors);
  CHECK(bkn_model_compare_lists(model) == 0, "%s: list image differs from the expected lists", name);

  /* Swap the first two entries of the first tile with two or more */
  for (uint32_t tile = 0; tile < desc->tiles_x * desc->tiles_y; tile++) {
    int tile_x = (int)(tile % desc->tiles_x), tile_y = (int)(tile / desc->tiles_x);
    if (bkn_model_tile_count(model, tile_x, tile_y) < 2) continue;
    int domain = bkn_model_tile_domain(model, tile_x, tile_y);
    uint32_t first_row = desc->strip_mode ? (uint32_t)domain * desc->strip_rows : 0;
    uint64_t header = desc->header_base + (desc->strip_mode ? (uint64_t)domain * desc->header_stride : 0) + 32 +
                      8ull * ((tile_y - first_row) * desc->tiles_x + tile_x);
    uint32_t pointer = bkn_model_design_read32(model, header);
    uint64_t chunk = desc->pool_base + 128ull * (pointer & 0x7FFFFFFFu);
    uint32_t first = bkn_model_design_read32(model, chunk);
    uint32_t second = bkn_model_design_read32(model, chunk + 4);
    bkn_model_design_write32(model, chunk, second);
    bkn_model_design_write32(model, chunk + 4, first);
    bkn_model_collect_clear(model);
    for (int index = 0; index < bkn_model_domains(model); index++) bkn_model_collect_domain(model, index);
    printf("  expect two reported entry mismatches below\n");
    CHECK(bkn_model_compare_lists(model) == 2, "%s: swapped entries not found", name);
    break;
  }
}

static int owner_of(const bkn_model *model, int x, int y, int sample, const uint32_t *prims, int count)
{
  uint64_t value = bkn_model_sample_color(model, 0, x, y, sample);
  for (int index = 0; index < count; index++) {
    bkn_shader_output output;
    bkn_shader(prims[index], 0, (uint32_t)x, (uint32_t)y, 0, &output);
    if (output.color == value) return (int)prims[index];
  }
  return -1;
}

/* Two triangles sharing a diagonal that runs through pixel centres, worked by hand */
static void test_shared_diagonal(bkn_model *model)
{
  pass_setup setup;
  printf("shared_diagonal: 1x, diagonal through four pixel centres\n");
  setup_pass(&setup, 16, 16, 0, 0, BKN_DEPTH_D24S8, BKN_FORMAT_RGBA16F);
  counting_state(setup.states);
  CHECK(bkn_model_begin_pass(model, setup.desc, setup.states) == 0, "descriptor refused");

  const int32_t lower_left[3][2] = {{0, 0}, {1024, 0}, {0, 1024}};
  const int32_t upper_right[3][2] = {{1024, 0}, {1024, 1024}, {0, 1024}};
  push(model, 1, 0, lower_left, NULL, 0);
  push(model, 2, 0, upper_right, NULL, BEAT_LAST);
  bkn_model_finish_pass(model);

  /* Centres on x + y = 4 sit on the second triangle's top-left edge */
  const uint32_t prims[2] = {1, 2};
  int covered_first = 0;
  for (int y = 0; y < 16; y++) {
    for (int x = 0; x < 16; x++) {
      uint32_t count = bkn_model_sample_stencil(model, x, y, 0);
      int inside = x < 4 && y < 4;
      CHECK(count == (uint32_t)inside, "pixel (%d, %d) hit %u times", x, y, count);
      if (!inside) continue;
      int expected = x + y <= 2 ? 1 : 2;
      int owner = owner_of(model, x, y, 0, prims, 2);
      CHECK(owner == expected, "pixel (%d, %d) written by %d, expected %d", x, y, owner, expected);
      covered_first += owner == 1;
    }
  }
  CHECK(covered_first == 6, "first triangle covers %d pixels, expected 6", covered_first);
  check_conservative(model, "shared_diagonal");
}

/* Four rectangles meeting at lines through sample positions, each split on its diagonal */
static void test_shared_grid(bkn_model *model)
{
  pass_setup setup;
  const int32_t left = 2 * 256, top = 2 * 256, right = 10 * 256, bottom = 10 * 256;
  const int32_t split_x = 6 * 256 + 160, split_y = 5 * 256 + 96;
  const int32_t columns[3] = {left, split_x, right};
  const int32_t rows[3] = {top, split_y, bottom};
  uint32_t prims[8];
  int prim_count = 0;

  printf("shared_grid: 4x, shared edges through sample positions\n");
  setup_pass(&setup, 16, 16, 0, 2, BKN_DEPTH_D24S8, BKN_FORMAT_RGBA16F);
  counting_state(setup.states);
  CHECK(bkn_model_begin_pass(model, setup.desc, setup.states) == 0, "descriptor refused");
  for (int row = 0; row < 2; row++) {
    for (int column = 0; column < 2; column++) {
      int32_t x0 = columns[column], x1 = columns[column + 1], y0 = rows[row], y1 = rows[row + 1];
      const int32_t first[3][2] = {{x0, y0}, {x1, y0}, {x1, y1}};
      const int32_t second[3][2] = {{x0, y0}, {x0, y1}, {x1, y1}};
      uint32_t id = (uint32_t)(10 * (2 * row + column + 1));
      prims[prim_count++] = id;
      prims[prim_count++] = id + 1;
      push(model, id, 0, first, NULL, 0);
      push(model, id + 1, 0, second, NULL, 0);
    }
  }
  push_marker(model, BEAT_LAST);
  bkn_model_finish_pass(model);

  int on_horizontal = 0, on_vertical = 0;
  for (int y = 0; y < 16; y++) {
    for (int x = 0; x < 16; x++) {
      for (int sample = 0; sample < 4; sample++) {
        int32_t sx = 256 * x + 128 + offsets_4x[sample][0];
        int32_t sy = 256 * y + 128 + offsets_4x[sample][1];
        int inside = x >= 2 && x < 10 && y >= 2 && y < 10;
        uint32_t count = bkn_model_sample_stencil(model, x, y, sample);
        CHECK(count == (uint32_t)inside, "sample (%d, %d, %d) hit %u times", x, y, sample, count);
        if (!inside) continue;
        int owner = owner_of(model, x, y, sample, prims, prim_count);
        int rectangle = owner / 10;

        /* A shared horizontal edge belongs to the triangle below it, a vertical one to the right */
        if (sy == split_y) {
          on_horizontal++;
          CHECK(rectangle == 3 || rectangle == 4, "sample (%d, %d, %d) on the horizontal edge owned by %d", x, y,
                sample, owner);
        }
        if (sx == split_x) {
          on_vertical++;
          CHECK(rectangle == 2 || rectangle == 4, "sample (%d, %d, %d) on the vertical edge owned by %d", x, y,
                sample, owner);
        }
      }
    }
  }
  CHECK(on_horizontal == 8 && on_vertical == 8, "samples on the edges: %d horizontal, %d vertical", on_horizontal,
        on_vertical);
  check_conservative(model, "shared_grid");
}

/* Eight triangles fanned around the corner shared by four 16x16 tiles */
static void test_fan_tile_corner(bkn_model *model)
{
  pass_setup setup;
  const int32_t centre[2] = {16 * 256, 16 * 256};
  const int32_t ring[8][2] = {{8, 8}, {16, 8}, {24, 8}, {24, 16}, {24, 24}, {16, 24}, {8, 24}, {8, 16}};

  printf("fan_tile_corner: 2x, eight triangles around a tile corner\n");
  setup_pass(&setup, 32, 32, 0, 1, BKN_DEPTH_D24S8, BKN_FORMAT_RGBA8);
  counting_state(setup.states);
  CHECK(bkn_model_begin_pass(model, setup.desc, setup.states) == 0, "descriptor refused");
  for (int index = 0; index < 8; index++) {
    int next = (index + 1) % 8;
    const int32_t vertex[3][2] = {{centre[0], centre[1]},
                                  {256 * ring[index][0], 256 * ring[index][1]},
                                  {256 * ring[next][0], 256 * ring[next][1]}};
    int flags = index == 7 ? BEAT_LAST : 0;
    CHECK(push(model, (uint32_t)index, 0, vertex, NULL, flags) == BKN_BEAT_LISTED, "fan triangle %d not listed",
          index);
  }
  bkn_model_finish_pass(model);

  for (int y = 0; y < 32; y++)
    for (int x = 0; x < 32; x++)
      for (int sample = 0; sample < 2; sample++) {
        int inside = x >= 8 && x < 24 && y >= 8 && y < 24;
        uint32_t count = bkn_model_sample_stencil(model, x, y, sample);
        CHECK(count == (uint32_t)inside, "sample (%d, %d, %d) hit %u times", x, y, sample, count);
      }

  /* The pixel box is inclusive of a vertex on a pixel boundary, worked by hand */
  const uint32_t top_left[] = {0, 7};
  const uint32_t top_right[] = {0, 1, 2, 7};
  const uint32_t bottom_left[] = {0, 5, 6, 7};
  const uint32_t bottom_right[] = {0, 1, 2, 3, 4, 5, 6, 7};
  check_list(model, 0, 0, top_left, 2, "fan_tile_corner");
  check_list(model, 1, 0, top_right, 4, "fan_tile_corner");
  check_list(model, 0, 1, bottom_left, 4, "fan_tile_corner");
  check_list(model, 1, 1, bottom_right, 8, "fan_tile_corner");
  check_conservative(model, "fan_tile_corner");
  check_list_image(model, "fan_tile_corner");
}

/* One triangle with vertices at the coordinate limits over a 2048x2048 render area */
static void test_limits(bkn_model *model, uint32_t large_threshold)
{
  pass_setup setup;
  const int32_t vertex[3][2] = {{-8388608, -8388608}, {8388607, 0}, {0, 8388607}};
  const uint32_t z[3] = {0x00000000u, 0x3F800000u, 0x3F000000u};

  printf("limits: 2048x2048, 32x32 tiles, large threshold %u\n", large_threshold);
  setup_pass(&setup, 2048, 2048, 2, 0, BKN_DEPTH_D24S8, BKN_FORMAT_RGBA8);
  setup.desc[5] = large_threshold;
  counting_state(setup.states);
  setup.states[0] |= 1u << 3 | BKN_FUNC_ALWAYS << 4 | 1u << 7;
  CHECK(bkn_model_begin_pass(model, setup.desc, setup.states) == 0, "descriptor refused");
  int outcome = push(model, 7, 0, vertex, z, BEAT_LAST);
  CHECK(outcome == (large_threshold ? BKN_BEAT_LARGE : BKN_BEAT_LISTED), "outcome %d", outcome);
  bkn_model_finish_pass(model);

  const uint32_t expected[1] = {7};
  int listed = 0;
  for (int tile_y = 0; tile_y < 64; tile_y++)
    for (int tile_x = 0; tile_x < 64; tile_x++) listed += bkn_model_tile_count(model, tile_x, tile_y) == 1;
  if (large_threshold) {
    CHECK(listed == 0, "%d tiles list a large triangle", listed);
    CHECK(bkn_model_large_count(model, 0) == 1, "large list holds %d", bkn_model_large_count(model, 0));
  } else {
    CHECK(listed == 4096, "%d of 4096 tiles list the triangle", listed);
    check_list(model, 63, 63, expected, 1, "limits");
    CHECK(bkn_model_large_count(model, 0) == 0, "large list holds %d", bkn_model_large_count(model, 0));
  }

  /* Every sample once, depth near the plane through the three vertices */
  int wrong_count = 0, wrong_depth = 0;
  double x0 = vertex[0][0], y0 = vertex[0][1];
  double ex1 = vertex[1][0] - x0, ey1 = vertex[1][1] - y0, ex2 = vertex[2][0] - x0, ey2 = vertex[2][1] - y0;
  double determinant = ex1 * ey2 - ex2 * ey1;
  for (int y = 0; y < 2048; y++) {
    for (int x = 0; x < 2048; x++) {
      if (bkn_model_sample_stencil(model, x, y, 0) != 1) wrong_count++;
      double px = 256.0 * x + 128 - x0, py = 256.0 * y + 128 - y0;
      double u = (px * ey2 - py * ex2) / determinant, v = (ex1 * py - ey1 * px) / determinant;
      double plane = (u * 1.0 + v * 0.5) * 16777215.0;
      double seen = bkn_model_sample_depth(model, x, y, 0);
      if (seen < plane - 4 || seen > plane + 4) wrong_depth++;
    }
  }
  CHECK(wrong_count == 0, "%d samples not hit exactly once", wrong_count);
  CHECK(wrong_depth == 0, "%d depths away from the plane", wrong_depth);
}

/* A sliver one 1/256 pixel high along the pixel centres of row 0, and its neighbour below */
static void test_sliver(bkn_model *model)
{
  pass_setup setup;
  const int32_t upper[3][2] = {{128, 128}, {25728, 128}, {25728, 129}};
  const int32_t lower[3][2] = {{25728, 128}, {128, 128}, {25728, 127}};

  printf("sliver: 1x, centres on the shared long edge\n");
  setup_pass(&setup, 128, 16, 0, 0, BKN_DEPTH_D24S8, BKN_FORMAT_RGBA8);
  counting_state(setup.states);
  CHECK(bkn_model_begin_pass(model, setup.desc, setup.states) == 0, "descriptor refused");
  push(model, 1, 0, upper, NULL, 0);
  push(model, 2, 0, lower, NULL, BEAT_LAST);
  bkn_model_finish_pass(model);

  /* Centres x = 0.5 to 99.5 lie on the upper sliver's top edge, x = 100.5 on its right edge */
  for (int y = 0; y < 16; y++)
    for (int x = 0; x < 128; x++) {
      uint32_t count = bkn_model_sample_stencil(model, x, y, 0);
      uint32_t expected = y == 0 && x < 100;
      CHECK(count == expected, "pixel (%d, %d) hit %u times", x, y, count);
    }
  const uint32_t both[2] = {1, 2};
  for (int tile_x = 0; tile_x < 8; tile_x++) check_list(model, tile_x, 0, both, tile_x < 7 ? 2 : 0, "sliver");
  check_conservative(model, "sliver");

  printf("sliver: 4x, no sample inside the box\n");
  setup_pass(&setup, 128, 16, 0, 2, BKN_DEPTH_D24S8, BKN_FORMAT_RGBA8);
  counting_state(setup.states);
  CHECK(bkn_model_begin_pass(model, setup.desc, setup.states) == 0, "descriptor refused");
  CHECK(push(model, 1, 0, upper, NULL, BEAT_LAST) == BKN_BEAT_CULLED, "4x sliver not culled");
  bkn_model_finish_pass(model);
  CHECK(bkn_model_counter(model, BKN_COUNT_CULLED) == 1, "culled count %u", bkn_model_counter(model, BKN_COUNT_CULLED));
}

/* Depth written for constant planes and clamped vertex depths */
static void test_constant_depth(bkn_model *model)
{
  pass_setup setup;
  const int32_t square[2][3][2] = {{{0, 0}, {2048, 0}, {0, 2048}}, {{2048, 0}, {2048, 2048}, {0, 2048}}};
  struct {
    uint32_t format;
    uint32_t z;
    uint32_t expected;
  } cases[] = {
      {BKN_DEPTH_D24S8, 0x3F000000u, 8388608u},
      {BKN_DEPTH_D24S8, 0x3F800000u, 16777215u},
      {BKN_DEPTH_D24S8, 0x40000000u, 16777215u},
      {BKN_DEPTH_D24S8, 0x7FC00000u, 0u},
      {BKN_DEPTH_D24S8, 0xBF000000u, 0u},
      {BKN_DEPTH_D32F_S8, 0x3F000000u, 0x3F000000u},
      {BKN_DEPTH_D32F_S8, 0x80000000u, 0u},
      {BKN_DEPTH_D32F_S8, 0x3E800001u, 0x3E800001u},
  };

  printf("constant_depth: D24 tie at 0.5, clamps\n");
  for (size_t index = 0; index < sizeof(cases) / sizeof(cases[0]); index++) {
    setup_pass(&setup, 16, 16, 0, 2, cases[index].format, BKN_FORMAT_RGBA8);
    setup.desc[20] = 0x3F800000u;
    setup.states[0] = 1u << 3 | BKN_FUNC_LESS << 4 | 1u << 7;
    CHECK(bkn_model_begin_pass(model, setup.desc, setup.states) == 0, "descriptor refused");
    const uint32_t z[3] = {cases[index].z, cases[index].z, cases[index].z};
    push(model, 1, 0, square[0], z, 0);
    push(model, 2, 0, square[1], z, BEAT_LAST);
    bkn_model_finish_pass(model);
    int wrong = 0;
    uint32_t clear = cases[index].format == BKN_DEPTH_D24S8 ? 16777215u : 0x3F800000u;
    for (int y = 0; y < 16; y++)
      for (int x = 0; x < 16; x++)
        for (int sample = 0; sample < 4; sample++) {
          uint32_t expected = x < 8 && y < 8 && cases[index].expected < clear ? cases[index].expected : clear;
          wrong += bkn_model_sample_depth(model, x, y, sample) != expected;
        }
    CHECK(wrong == 0, "case %zu: %d samples with a depth other than %08x", index, wrong, cases[index].expected);
  }
}

/* Strip binning: a triangle repeated in two strips renders once per sample */
static void test_strips(bkn_model *model)
{
  pass_setup setup;
  const int32_t tall[3][2] = {{256, 256}, {256 * 30, 256 * 2}, {256 * 2, 256 * 30}};
  const int32_t wide[3][2] = {{0, 0}, {256 * 64, 0}, {0, 256 * 64}};

  printf("strips: one tile row per strip, repeated triangle\n");
  setup_pass(&setup, 64, 64, 0, 0, BKN_DEPTH_D24S8, BKN_FORMAT_RGBA8);
  setup.desc[0] |= 1u << 10 | 1u << 16;
  counting_state(setup.states);
  CHECK(bkn_model_begin_pass(model, setup.desc, setup.states) == 0, "descriptor refused");
  CHECK(bkn_model_domains(model) == 4, "%d domains", bkn_model_domains(model));

  push(model, 1, 0, tall, NULL, 0);
  push(model, 2, 0, wide, NULL, BEAT_END_OF_STRIP);
  push(model, 1, 0, tall, NULL, BEAT_END_OF_STRIP);
  push_marker(model, BEAT_LAST);
  bkn_model_finish_pass(model);

  /* The wide triangle was sent in strip 0 only, so it stops at row 16 */
  int wrong = 0;
  for (int y = 0; y < 64; y++)
    for (int x = 0; x < 64; x++) {
      int64_t sx = 256 * x + 128, sy = 256 * y + 128;
      bkn_triangle shape;
      memset(&shape, 0, sizeof(shape));
      const int32_t (*v)[2] = tall;
      for (int vertex = 0; vertex < 3; vertex++) {
        shape.x[vertex] = v[vertex][0];
        shape.y[vertex] = v[vertex][1];
      }
      uint32_t expected = (y < 32 && bkn_triangle_covers(&shape, sx, sy)) + (y < 16 && x + y < 63);
      if (bkn_model_sample_stencil(model, x, y, 0) != expected) wrong++;
    }
  CHECK(wrong == 0, "%d pixels with a wrong hit count", wrong);

  const uint32_t strip0[2] = {1, 2};
  const uint32_t strip1[1] = {1};
  check_list(model, 0, 0, strip0, 2, "strips");
  check_list(model, 0, 1, strip1, 1, "strips");
  check_list(model, 0, 2, strip1, 0, "strips");
  CHECK(bkn_model_tile_domain(model, 3, 3) == 3, "tile (3, 3) in domain %d", bkn_model_tile_domain(model, 3, 3));
  check_conservative(model, "strips");
  check_list_image(model, "strips");
}

/* Facing, culls and the state index */
static void test_culls(bkn_model *model)
{
  pass_setup setup;
  const int32_t clockwise[3][2] = {{0, 0}, {2048, 0}, {0, 2048}};
  const int32_t counter[3][2] = {{0, 0}, {0, 2048}, {2048, 0}};
  const int32_t flat[3][2] = {{0, 0}, {1024, 1024}, {2048, 2048}};
  const int32_t outside[3][2] = {{256 * 20, 0}, {256 * 30, 0}, {256 * 20, 256 * 10}};

  printf("culls: facing, zero area, off-screen, state index\n");
  setup_pass(&setup, 16, 16, 0, 0, BKN_DEPTH_NONE, BKN_FORMAT_RGBA8);
  setup.desc[7] = 1u << 8;
  setup.states[0] = BKN_CULL_BACK;
  setup.states[BKN_STATE_WORDS] = BKN_CULL_BACK | 1u << 2;
  CHECK(bkn_model_begin_pass(model, setup.desc, setup.states) == 0, "descriptor refused");
  CHECK(push(model, 1, 0, clockwise, NULL, 0) == BKN_BEAT_LISTED, "front face culled");
  CHECK(push(model, 2, 0, counter, NULL, 0) == BKN_BEAT_CULLED, "back face kept");
  CHECK(push(model, 3, 1, counter, NULL, 0) == BKN_BEAT_LISTED, "front_negative ignored");
  CHECK(push(model, 4, 1, clockwise, NULL, 0) == BKN_BEAT_CULLED, "front_negative back face kept");
  CHECK(push(model, 5, 9, counter, NULL, 0) == BKN_BEAT_CULLED, "state beyond the count is not state 0");
  CHECK(push(model, 6, 0, flat, NULL, 0) == BKN_BEAT_CULLED, "zero area kept");
  CHECK(push(model, 7, 0, outside, NULL, BEAT_LAST) == BKN_BEAT_CULLED, "off-screen kept");
  bkn_model_finish_pass(model);
  CHECK(bkn_model_counter(model, BKN_COUNT_CULLED) == 5, "culled %u", bkn_model_counter(model, BKN_COUNT_CULLED));

  const bkn_triangle *swapped = bkn_model_tile_entry(model, 0, 0, 1);
  CHECK(swapped && swapped->prim_id == 3 && swapped->front && swapped->x[1] == 2048 && swapped->y[2] == 2048,
        "record of the swapped triangle");
}

/* Descriptor check, by hand */
static void test_descriptor_check(bkn_model *model)
{
  pass_setup setup;
  bkn_desc desc;

  printf("descriptor_check: footprints, encodings, regions\n");
  setup_pass(&setup, 64, 64, 2, 2, BKN_DEPTH_D24S8, BKN_FORMAT_RGBA16F);
  setup.desc[0] |= 1u << 4;
  setup.desc[29] = BKN_FORMAT_RGBA16F << 8;
  setup.desc[28] = 0x30000000u;
  setup.desc[30] = 512;
  CHECK(bkn_decode_desc(setup.desc, &desc) == 0, "two RGBA16F targets at 4x 32x32 refused");
  CHECK(desc.color_footprint == 65536 && desc.ds_footprint == 16384, "footprints %u %u", desc.color_footprint,
        desc.ds_footprint);

  setup.desc[0] = (setup.desc[0] & ~0xC0u) | BKN_DEPTH_D32F_S8 << 6;
  CHECK(bkn_decode_desc(setup.desc, &desc) == BKN_DESC_DS_FOOTPRINT, "D32F at 4x 32x32 not refused");

  setup_pass(&setup, 64, 64, 3, 0, BKN_DEPTH_NONE, BKN_FORMAT_RGBA8);
  CHECK(bkn_decode_desc(setup.desc, &desc) == BKN_DESC_ENCODING, "tile size 3 not refused");

  setup_pass(&setup, 64, 64, 0, 0, BKN_DEPTH_NONE, BKN_FORMAT_RGBA8);
  setup.desc[10] = 4096;
  setup.desc[13] = 32 + 8 * 16 - 1;
  setup.desc[2] = 64;
  CHECK(bkn_decode_desc(setup.desc, &desc) == (BKN_DESC_POOL | BKN_DESC_HEADER | BKN_DESC_SCISSOR),
        "pool, header and scissor not refused");

  setup_pass(&setup, 64, 64, 0, 0, BKN_DEPTH_NONE, BKN_FORMAT_RGBA8);
  setup.desc[26] = 0x180;
  setup.desc[8] = 0x00100100u;
  CHECK(bkn_decode_desc(setup.desc, &desc) == (BKN_DESC_PITCH | BKN_DESC_ALIGNMENT), "pitch and alignment");

  setup_pass(&setup, 64, 64, 0, 0, BKN_DEPTH_NONE, BKN_FORMAT_RGBA8);
  setup.desc[0] |= 1u << 10;
  CHECK(bkn_decode_desc(setup.desc, &desc) == BKN_DESC_STRIP_ROWS, "strip rows 0 not refused");

  /* A refused pass drops its beats up to TLAST */
  setup.desc[0] |= 2u << 16;
  setup.desc[13] = 256 + 32 + 8 * 4 * 2 - 1;
  CHECK(bkn_model_begin_pass(model, setup.desc, setup.states) == BKN_DESC_HEADER, "strip header area not refused");
  const int32_t any[3][2] = {{0, 0}, {2048, 0}, {0, 2048}};
  CHECK(push(model, 1, 0, any, NULL, BEAT_LAST) == BKN_BEAT_DROPPED, "beat of a refused pass kept");
  bkn_model_finish_pass(model);
}

/* Loaded and stored surfaces of both layouts, addressed by hand */
static uint64_t hand_address(uint64_t base, uint32_t pitch, int blocked, uint32_t bytes, uint32_t x, uint32_t y)
{
  if (!blocked) return base + y * pitch + x * bytes;
  uint64_t block_row = base + (uint64_t)(y >> 4) * (pitch << 4);
  return block_row + (x >> 4) * (bytes << 8) + (((y & 15u) << 4) + (x & 15u)) * bytes;
}

static void test_layouts(bkn_model *model)
{
  static const struct {
    uint32_t format;
    uint32_t depth_format;
    int target_blocked;
    int depth_blocked;
  } cases[] = {
      {BKN_FORMAT_RGBA16F, BKN_DEPTH_D32F_S8, 1, 1},
      {BKN_FORMAT_RGBA8, BKN_DEPTH_D24S8, 1, 0},
      {BKN_FORMAT_R32F, BKN_DEPTH_D24S8, 0, 1},
  };
  const uint32_t width = 40, height = 20, area_rows = 32;

  printf("layouts: linear and blocked loads and stores of targets and depth\n");
  for (size_t index = 0; index < sizeof(cases) / sizeof(cases[0]); index++) {
    pass_setup setup;
    setup_pass(&setup, width, height, 0, 0, cases[index].depth_format, cases[index].format);
    setup.desc[4] = 1u | (1u << 16);
    setup.desc[19] |= (uint32_t)cases[index].depth_blocked << 24;
    setup.desc[26] |= (uint32_t)cases[index].target_blocked << 24;
    uint64_t target_base = setup.desc[24], depth_base = setup.desc[17];
    uint32_t target_pitch = setup.desc[26] & 0xFFFFFFu, depth_pitch = setup.desc[19] & 0xFFFFFFu;
    uint32_t bytes = bkn_format_bytes(cases[index].format);
    uint32_t depth_bytes = cases[index].depth_format == BKN_DEPTH_D24S8 ? 4u : 8u;
    bkn_model_reset(model);

    /* Fill every block row with a sentinel, then the loaded pixels */
    for (uint32_t offset = 0; offset < area_rows * target_pitch; offset += 4)
      bkn_model_write32(model, target_base + offset, 0xA5A5A5A5u ^ offset);
    for (uint32_t offset = 0; offset < area_rows * depth_pitch; offset += 4)
      bkn_model_write32(model, depth_base + offset, 0x5A5A5A5Au ^ offset);
    for (uint32_t y = 0; y < height; y++) {
      for (uint32_t x = 0; x < width; x++) {
        uint64_t color = hand_address(target_base, target_pitch, cases[index].target_blocked, bytes, x, y);
        uint64_t depth = hand_address(depth_base, depth_pitch, cases[index].depth_blocked, depth_bytes, x, y);
        for (uint32_t word = 0; word < bytes / 4; word++)
          bkn_model_write32(model, color + 4 * word, 0x3C000000u + (y << 12) + (x << 4) + word);
        bkn_model_write32(model, depth, 0x3E000000u + (y << 8) + x);
        if (depth_bytes == 8) bkn_model_write32(model, depth + 4, 0x55u ^ x);
      }
    }

    CHECK(bkn_model_begin_pass(model, setup.desc, setup.states) == 0, "case %zu: descriptor refused", index);
    push_marker(model, BEAT_LAST);
    bkn_model_finish_pass(model);

    /* The loaded values come back at the same addresses, and the block padding keeps its sentinel */
    int wrong_loaded = 0, wrong_stored = 0, wrong_padding = 0;
    for (uint32_t y = 0; y < area_rows; y++) {
      for (uint32_t x = 0; x < target_pitch / bytes; x++) {
        uint64_t color = hand_address(target_base, target_pitch, cases[index].target_blocked, bytes, x, y);
        int inside = x < width && y < height;
        if (!cases[index].target_blocked && y >= height) continue;
        for (uint32_t word = 0; word < bytes / 4; word++) {
          uint32_t seen = bkn_model_read32(model, color + 4 * word);
          uint32_t expected = inside ? 0x3C000000u + (y << 12) + (x << 4) + word
                                     : 0xA5A5A5A5u ^ (uint32_t)(color + 4 * word - target_base);
          if (seen != expected) {
            if (inside) wrong_stored++;
            else wrong_padding++;
          }
        }
      }
    }
    for (uint32_t y = 0; y < height; y++) {
      for (uint32_t x = 0; x < width; x++) {
        uint64_t depth = hand_address(depth_base, depth_pitch, cases[index].depth_blocked, depth_bytes, x, y);
        uint32_t expected = 0x3E000000u + (y << 8) + x;
        uint32_t stencil = depth_bytes == 8 ? (0x55u ^ x) : (expected >> 24);
        if (cases[index].depth_format == BKN_DEPTH_D24S8) expected &= 0xFFFFFFu;
        if (bkn_model_sample_depth(model, (int)x, (int)y, 0) != expected ||
            bkn_model_sample_stencil(model, (int)x, (int)y, 0) != stencil)
          wrong_loaded++;
        if (bkn_model_read32(model, depth) != 0x3E000000u + (y << 8) + x) wrong_stored++;
        uint64_t color = 0x3C000000u + (y << 12) + (x << 4);
        if (bytes == 8) color |= (color + 1) << 32;
        if (bkn_model_sample_color(model, 0, (int)x, (int)y, 0) != color) wrong_loaded++;
      }
    }
    CHECK(wrong_loaded == 0, "case %zu: %d samples loaded wrongly", index, wrong_loaded);
    CHECK(wrong_stored == 0, "case %zu: %d words stored at the wrong address or value", index, wrong_stored);
    CHECK(wrong_padding == 0, "case %zu: %d words outside the render area written", index, wrong_padding);
  }
}

/* Pixel operations, by hand */
static void test_pixel_ops(void)
{
  bkn_blend_state blend;
  const uint32_t constant[4] = {0x3F800000u, 0x3F000000u, 0x40000000u, 0x3E800000u};
  uint64_t values[4];

  printf("pixel_ops: blend, resolve, stencil operations\n");
  memset(&blend, 0, sizeof(blend));
  blend.write_mask = 0xF;

  /* Disabled blend converts the source, 0.5 x 255 = 127.5 ties to 128 */
  uint64_t source = 0x3C00u | 0x3800ull << 16 | 0xBC00ull << 32 | 0x7E00ull << 48;
  CHECK(bkn_blend(BKN_FORMAT_RGBA8, &blend, constant, source, 0) == 0x000080FFu, "RGBA8 store %llx",
        (unsigned long long)bkn_blend(BKN_FORMAT_RGBA8, &blend, constant, source, 0));

  /* 0.25 + 64/255 in FP16 is 0x3802, 0.5009765625 x 255 rounds to 128 */
  blend.enable = 1;
  blend.src_color = blend.dst_color = blend.src_alpha = blend.dst_alpha = BKN_FACTOR_ONE;
  blend.write_mask = 0x1;
  CHECK(bkn_blend(BKN_FORMAT_RGBA8, &blend, constant, 0x3400u, 0xAABBCC40u) == 0xAABBCC80u, "RGBA8 add %llx",
        (unsigned long long)bkn_blend(BKN_FORMAT_RGBA8, &blend, constant, 0x3400u, 0xAABBCC40u));

  /* 1.0 x 0.25 - 0.5 x 0.75 = -0.125 */
  blend.color_equation = BKN_EQUATION_SUBTRACT;
  blend.src_color = BKN_FACTOR_SRC_ALPHA;
  blend.dst_color = BKN_FACTOR_ONE_MINUS_SRC_ALPHA;
  blend.write_mask = 0x1;
  CHECK(bkn_blend(BKN_FORMAT_RGBA16F, &blend, constant, 0x3C00u | 0x3400ull << 48, 0x3800u) == 0xB000u,
        "RGBA16F subtract");

  /* Constant alpha 0.25, red 1.0 x 0.25 + 0.5 x 1.0 */
  blend.color_equation = BKN_EQUATION_ADD;
  blend.src_color = BKN_FACTOR_CONSTANT_ALPHA;
  blend.dst_color = BKN_FACTOR_ONE;
  CHECK(bkn_blend(BKN_FORMAT_RGBA16F, &blend, constant, 0x3C00u, 0x3800u) == 0x3A00u, "RGBA16F constant alpha");

  /* MIN keeps a NaN source, written as the canonical NaN */
  blend.color_equation = BKN_EQUATION_MIN;
  CHECK(bkn_blend(BKN_FORMAT_RGBA16F, &blend, constant, 0x7D01u, 0x3800u) == 0x7E00u, "RGBA16F min NaN");

  /* R32F destination alpha is 1.0, so 1.5 + 2.0 x 1.0 */
  blend.color_equation = BKN_EQUATION_ADD;
  blend.src_color = BKN_FACTOR_ONE;
  blend.dst_color = BKN_FACTOR_DST_ALPHA;
  CHECK(bkn_blend(BKN_FORMAT_R32F, &blend, constant, 0x3FC00000u, 0x40000000u) == 0x40600000u, "R32F add");

  /* SRC_ALPHA_SATURATE on R32F is min(As, 0) */
  blend.src_color = BKN_FACTOR_SRC_ALPHA_SATURATE;
  blend.dst_color = BKN_FACTOR_ZERO;
  CHECK(bkn_blend(BKN_FORMAT_R32F, &blend, constant, 0x3FC00000u | 0x3F000000ull << 32, 0x40000000u) == 0,
        "R32F saturate");

  /* RGB10A2 write mask keeps alpha and blue */
  blend.enable = 0;
  blend.write_mask = 0x3;
  CHECK(bkn_blend(BKN_FORMAT_RGB10A2, &blend, constant, 0x3C00u | 0x3C00ull << 16, 0xC0000000u | 5u << 20) ==
            (0xC0000000u | 5u << 20 | 1023u << 10 | 1023u),
        "RGB10A2 mask");

  /* Resolve rounds half up for UNORM */
  values[0] = 1;
  values[1] = 2;
  values[2] = 3;
  values[3] = 4;
  CHECK(bkn_resolve(BKN_FORMAT_RGBA8, 4, values) == 3, "4x UNORM resolve");
  CHECK(bkn_resolve(BKN_FORMAT_RGBA8, 2, values) == 2, "2x UNORM resolve");
  values[0] = 0x3C00;
  values[1] = 0x3800;
  CHECK(bkn_resolve(BKN_FORMAT_RGBA16F, 2, values) == 0x3A00, "2x FP16 resolve");
  values[0] = 0x3F800000u;
  values[1] = 0x3F800000u;
  values[2] = 0x40000000u;
  values[3] = 0;
  CHECK(bkn_resolve(BKN_FORMAT_R32F, 4, values) == 0x3F800000u, "4x FP32 resolve");

  CHECK(bkn_stencil_op(BKN_STENCIL_INCR_SAT, 255, 0) == 255, "INCR_SAT");
  CHECK(bkn_stencil_op(BKN_STENCIL_DECR_SAT, 0, 0) == 0, "DECR_SAT");
  CHECK(bkn_stencil_op(BKN_STENCIL_INCR_WRAP, 255, 0) == 0, "INCR_WRAP");
  CHECK(bkn_stencil_op(BKN_STENCIL_DECR_WRAP, 0, 0) == 255, "DECR_WRAP");
  CHECK(bkn_stencil_op(BKN_STENCIL_INVERT, 0x0F, 0) == 0xF0, "INVERT");
  CHECK(bkn_stencil_op(BKN_STENCIL_REPLACE, 3, 0x5A) == 0x5A, "REPLACE");
  CHECK(bkn_compare(BKN_FUNC_LEQUAL, 5, 5) && !bkn_compare(BKN_FUNC_LESS, 5, 5), "compare");
}

int main(void)
{
  bkn_model *model = bkn_model_create();

  test_pixel_ops();
  test_shared_diagonal(model);
  test_shared_grid(model);
  test_fan_tile_corner(model);
  test_limits(model, 0);
  test_limits(model, 1);
  test_sliver(model);
  test_constant_depth(model);
  test_strips(model);
  test_culls(model);
  test_descriptor_check(model);
  test_layouts(model);
  bkn_model_destroy(model);

  printf("%d checks, %d failed\n", checks, failures);
  if (checks == 0) {
    printf("TEST FAILED: no checks run\n");
    return 1;
  }
  if (failures) {
    printf("TEST FAILED: %d checks failed\n", failures);
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}
