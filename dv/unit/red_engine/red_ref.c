/* Reduction reference arithmetic for tb_red_engine */

#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FP32_QNAN 0x7FC00000u
#define BF16_QNAN 0x7FC0u

static float as_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t as_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static int is_nan32(uint32_t bits) {
  return ((bits >> 23) & 0xFFu) == 0xFFu && (bits & 0x7FFFFFu) != 0;
}

static int is_zero32(uint32_t bits) { return (bits & 0x7FFFFFFFu) == 0; }

/* IEEE 754-2019 minimum and maximum on binary32 bit patterns */
static uint32_t fp32_minmax(int is_max, uint32_t a, uint32_t b) {
  if (is_nan32(a) || is_nan32(b)) return FP32_QNAN;
  if (is_zero32(a) && is_zero32(b)) return is_max ? (a & b) : (a | b);
  if (is_max) return as_float(a) >= as_float(b) ? a : b;
  return as_float(a) <= as_float(b) ? a : b;
}

/* Binary32 sum with the canonical NaN */
static uint32_t fp32_add(uint32_t a, uint32_t b) {
  uint32_t sum;
  if (is_nan32(a) || is_nan32(b)) return FP32_QNAN;
  sum = as_bits(as_float(a) + as_float(b));
  return is_nan32(sum) ? FP32_QNAN : sum;
}

/* Round a binary32 value to bfloat16, nearest even */
static uint32_t to_bf16(uint32_t bits) {
  if (is_nan32(bits)) return BF16_QNAN;
  return (bits + 0x7FFFu + ((bits >> 16) & 1u)) >> 16;
}

static uint32_t bf16_op(int op, uint32_t a, uint32_t b) {
  uint32_t wide_a = a << 16;
  uint32_t wide_b = b << 16;
  if (op == 0) return to_bf16(fp32_add(wide_a, wide_b));
  return fp32_minmax(op == 2, wide_a, wide_b) >> 16;
}

static uint32_t int32_op(int op, uint32_t a, uint32_t b) {
  int32_t sa = (int32_t)a;
  int32_t sb = (int32_t)b;
  if (op == 0) return a + b;
  if (op == 1) return sa <= sb ? a : b;
  return sa >= sb ? a : b;
}

/* One 32-bit word of a block: fmt 0 FP32, 1 BF16 (two elements), 2 INT32 */
uint32_t red_ref_word(int fmt, int op, uint32_t a, uint32_t b) {
  if (fmt == 0) return op == 0 ? fp32_add(a, b) : fp32_minmax(op == 2, a, b);
  if (fmt == 1) {
    uint32_t low = bf16_op(op, a & 0xFFFFu, b & 0xFFFFu);
    uint32_t high = bf16_op(op, a >> 16, b >> 16);
    return (high << 16) | (low & 0xFFFFu);
  }
  return int32_op(op, a, b);
}

#ifdef __cplusplus
}
#endif
