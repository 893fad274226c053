/* Reference model arithmetic */

#ifndef BKN_ARITH_H
#define BKN_ARITH_H

#include <stdint.h>

#define BKN_F16_ONE 0x3C00u
#define BKN_F16_NAN 0x7E00u
#define BKN_F32_ONE 0x3F800000u
#define BKN_F32_NAN 0x7FC00000u
#define BKN_D24_MAX 16777215u

/* Host check, zero when the host rounds to nearest and keeps subnormals */
int bkn_arith_host_check(void);

/* FP16, each rounded once to nearest even */
uint16_t bkn_f16_add(uint16_t x, uint16_t y);
uint16_t bkn_f16_sub(uint16_t x, uint16_t y);
uint16_t bkn_f16_mul(uint16_t x, uint16_t y);
int bkn_f16_lt(uint16_t x, uint16_t y);
uint16_t bkn_f16_min(uint16_t x, uint16_t y);
uint16_t bkn_f16_max(uint16_t x, uint16_t y);
int bkn_f16_is_nan(uint16_t x);
uint16_t bkn_f32_to_f16(uint32_t x);

/* FP32 */
uint32_t bkn_f32_add(uint32_t x, uint32_t y);
uint32_t bkn_f32_sub(uint32_t x, uint32_t y);
uint32_t bkn_f32_mul(uint32_t x, uint32_t y);
uint32_t bkn_f32_div(uint32_t x, uint32_t y);
int bkn_f32_lt(uint32_t x, uint32_t y);
uint32_t bkn_f32_min(uint32_t x, uint32_t y);
uint32_t bkn_f32_max(uint32_t x, uint32_t y);
int bkn_f32_is_nan(uint32_t x);
uint32_t bkn_i64_to_f32(int64_t value);

/* UNORM conversions, bits from 1 to 16 */
uint16_t bkn_unorm_to_f16(uint32_t value, int bits);
uint32_t bkn_f16_to_unorm(uint16_t value, int bits);
uint16_t bkn_f16_saturate(uint16_t value);
uint32_t bkn_f32_saturate(uint32_t value);

/* Fused depth sums c + a*dx + b*dy with one rounding */
uint32_t bkn_fused_f32(uint32_t c, uint32_t a, uint32_t b, int64_t dx, int64_t dy);
int64_t bkn_fused_int(uint32_t c, uint32_t a, uint32_t b, int64_t dx, int64_t dy);
uint32_t bkn_fused_d32(uint32_t c, uint32_t a, uint32_t b, int64_t dx, int64_t dy);
uint32_t bkn_fused_d24(uint32_t c, uint32_t a, uint32_t b, int64_t dx, int64_t dy);

/* Depth plane */
typedef struct {
  uint32_t z0;
  uint32_t a;
  uint32_t b;
  int32_t x0;
  int32_t y0;
} bkn_plane;

uint32_t bkn_vertex_depth(uint32_t z);
int64_t bkn_double_area(const int32_t x[3], const int32_t y[3]);
void bkn_plane_setup(const int32_t x[3], const int32_t y[3], const uint32_t z[3], int64_t area,
                     int d24, bkn_plane *plane);
void bkn_plane_gradients(const int32_t x[3], const int32_t y[3], const uint32_t z[3],
                         int64_t area, uint32_t *nx, uint32_t *ny, uint32_t *reciprocal);
uint32_t bkn_plane_origin(const bkn_plane *plane, int64_t tile_x, int64_t tile_y);
uint32_t bkn_plane_sample(const bkn_plane *plane, uint32_t origin, int64_t dx, int64_t dy, int d24);
uint32_t bkn_shader_depth_d32(uint32_t z);
uint32_t bkn_shader_depth_d24(uint32_t z);

#endif
