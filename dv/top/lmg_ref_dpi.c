/* Lamongan-LL reference arithmetic */

#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef LMG_REF_STANDALONE
typedef uint32_t svBitVecVal;
#else
#include "svdpi.h"
#endif

#ifdef __cplusplus
extern "C" {
#endif

enum { FMT_FP32 = 0, FMT_BF16 = 1, FMT_INT32 = 2 };
enum { OP_SUM = 0, OP_MIN = 1, OP_MAX = 2 };

#define CANON_NAN32 0x7FC00000u
#define CANON_NAN16 0x7FC0u

static float bits_to_float(uint32_t u) {
  float f;
  memcpy(&f, &u, sizeof f);
  return f;
}

static uint32_t float_to_bits(float f) {
  uint32_t u;
  memcpy(&u, &f, sizeof u);
  return u;
}

static int is_nan32(uint32_t u) { return (u & 0x7F800000u) == 0x7F800000u && (u & 0x007FFFFFu) != 0; }

/* IEEE 754-2019 minimum and maximum on binary32 bit patterns, NaN canonical */
static uint32_t minmax32(uint32_t a, uint32_t b, int want_max) {
  float fa, fb;
  if (is_nan32(a) || is_nan32(b)) return CANON_NAN32;
  fa = bits_to_float(a);
  fb = bits_to_float(b);
  if (fa < fb) return want_max ? b : a;
  if (fb < fa) return want_max ? a : b;
  /* equal values: only the zeros differ in bits, and -0 is below +0 */
  return want_max ? (a & b) : (a | b);
}

static uint32_t fp32_op(int op, uint32_t a, uint32_t b) {
  volatile float fa = bits_to_float(a);
  volatile float fb = bits_to_float(b);
  volatile float r;
  uint32_t u;
  if (op == OP_SUM) {
    r = fa + fb;
    u = float_to_bits(r);
    return is_nan32(u) ? CANON_NAN32 : u;
  }
  return minmax32(a, b, op == OP_MAX);
}

/* Round a binary32 pattern to bfloat16, nearest even; NaN handled by the caller */
static uint16_t round_to_bf16(uint32_t u) {
  uint32_t lsb = (u >> 16) & 1u;
  return (uint16_t)((u + 0x7FFFu + lsb) >> 16);
}

static uint16_t bf16_op(int op, uint16_t a, uint16_t b) {
  uint32_t wa = (uint32_t)a << 16;
  uint32_t wb = (uint32_t)b << 16;
  uint32_t r;
  if (op == OP_SUM) {
    r = fp32_op(OP_SUM, wa, wb);
    if (r == CANON_NAN32) return CANON_NAN16;
    return round_to_bf16(r);
  }
  r = minmax32(wa, wb, op == OP_MAX);
  return r == CANON_NAN32 ? CANON_NAN16 : (uint16_t)(r >> 16);
}

static uint32_t int32_op(int op, uint32_t a, uint32_t b) {
  int32_t sa = (int32_t)a;
  int32_t sb = (int32_t)b;
  if (op == OP_SUM) return a + b;
  if (op == OP_MIN) return (uint32_t)(sa < sb ? sa : sb);
  return (uint32_t)(sa > sb ? sa : sb);
}

/* One 32-bit word of a block: one FP32 lane, two BF16 lanes (low half first) or one INT32 lane */
uint32_t lmg_ref_op32(int fmt, int op, uint32_t a, uint32_t b) {
  switch (fmt) {
    case FMT_FP32:
      return fp32_op(op, a, b);
    case FMT_BF16:
      return (uint32_t)bf16_op(op, (uint16_t)a, (uint16_t)b) |
             ((uint32_t)bf16_op(op, (uint16_t)(a >> 16), (uint16_t)(b >> 16)) << 16);
    default:
      return int32_op(op, a, b);
  }
}

/* CRC-64/XZ: ECMA-182 polynomial reflected, init and final XOR all ones */
static uint64_t crc_table[8][256];
static int crc_ready;

/* Table k holds the CRC of byte i followed by k zero bytes, for eight bytes per step */
static void crc_init(void) {
  const uint64_t poly = 0xC96C5795D7870F42ull;
  for (int i = 0; i < 256; i++) {
    uint64_t c = (uint64_t)i;
    for (int k = 0; k < 8; k++) c = (c & 1) ? (c >> 1) ^ poly : c >> 1;
    crc_table[0][i] = c;
  }
  for (int k = 1; k < 8; k++) {
    for (int i = 0; i < 256; i++) {
      uint64_t c = crc_table[k - 1][i];
      crc_table[k][i] = crc_table[0][c & 0xFF] ^ (c >> 8);
    }
  }
  crc_ready = 1;
}

static uint64_t crc_step8(uint64_t c) {
  return crc_table[7][c & 0xFF] ^ crc_table[6][(c >> 8) & 0xFF] ^ crc_table[5][(c >> 16) & 0xFF] ^
         crc_table[4][(c >> 24) & 0xFF] ^ crc_table[3][(c >> 32) & 0xFF] ^
         crc_table[2][(c >> 40) & 0xFF] ^ crc_table[1][(c >> 48) & 0xFF] ^ crc_table[0][c >> 56];
}

static uint64_t crc_step1(uint64_t c, uint8_t byte) { return crc_table[0][(c ^ byte) & 0xFF] ^ (c >> 8); }

uint64_t lmg_ref_crc64_bytes(const uint8_t* data, int nbytes) {
  uint64_t c = ~0ull;
  int i = 0;
  if (!crc_ready) crc_init();
  for (; i + 8 <= nbytes; i += 8) {
    uint64_t w = 0;
    for (int b = 7; b >= 0; b--) w = (w << 8) | data[i + b];
    c = crc_step8(c ^ w);
  }
  for (; i < nbytes; i++) c = crc_step1(c, data[i]);
  return ~c;
}

/* Byte i of a flit is in bits 8*(i%4) of word i/4, so two words make eight bytes */
static uint64_t crc64_words(const svBitVecVal* v, int nbytes) {
  uint64_t c = ~0ull;
  int i = 0;
  if (!crc_ready) crc_init();
  for (; i + 8 <= nbytes; i += 8) c = crc_step8(c ^ (((uint64_t)v[i / 4 + 1] << 32) | (uint64_t)v[i / 4]));
  for (; i < nbytes; i++) c = crc_step1(c, (uint8_t)(v[i / 4] >> (8 * (i % 4))));
  return ~c;
}

/* CRC over the first nbytes of a 2,048-bit flit, byte 0 in bits 7:0 */
uint64_t lmg_ref_crc64(const svBitVecVal* flit, int nbytes) { return crc64_words(flit, nbytes); }

/* Nonzero when bytes 240..247 hold the CRC of bytes 0..239, little-endian */
int lmg_ref_flit_ok(const svBitVecVal* flit) {
  uint64_t stored = ((uint64_t)flit[61] << 32) | (uint64_t)flit[60];
  return crc64_words(flit, 240) == stored;
}

/* GF(2^8) with polynomial 0x11D */
static uint8_t gf_mul(uint8_t a, uint8_t b) {
  uint8_t r = 0;
  while (b) {
    if (b & 1) r ^= a;
    a = (uint8_t)((a << 1) ^ ((a & 0x80) ? 0x1D : 0));
    b >>= 1;
  }
  return r;
}

static uint8_t flit_byte(const svBitVecVal* v, int i) { return (uint8_t)(v[i / 4] >> (8 * (i % 4))); }

static void set_flit_byte(svBitVecVal* v, int i, uint8_t b) {
  v[i / 4] = (v[i / 4] & ~(0xFFu << (8 * (i % 4)))) | ((svBitVecVal)b << (8 * (i % 4)));
}

/* Rewrite the CRC and the four RS(64,62) parity pairs of a flit after its bytes 0..239 changed.
   Codeword j holds bytes 4k+j, byte 0 side as the highest power; generator x^2 + 3x + 2. */
void lmg_ref_flit_reseal(svBitVecVal* flit) {
  uint64_t crc = crc64_words(flit, 240);
  for (int i = 0; i < 8; i++) set_flit_byte(flit, 240 + i, (uint8_t)(crc >> (8 * i)));
  for (int j = 0; j < 4; j++) {
    uint8_t r1 = 0, r0 = 0;
    for (int k = 0; k < 62; k++) {
      uint8_t f = flit_byte(flit, 4 * k + j) ^ r1;
      r1 = r0 ^ gf_mul(f, 3);
      r0 = gf_mul(f, 2);
    }
    set_flit_byte(flit, 248 + j, r1);
    set_flit_byte(flit, 252 + j, r0);
  }
}

/* Nonzero when both syndromes, at 1 and at alpha, of every codeword are zero */
int lmg_ref_rs_ok(const svBitVecVal* flit) {
  for (int j = 0; j < 4; j++) {
    uint8_t s0 = 0, s1 = 0;
    for (int k = 0; k < 64; k++) {
      uint8_t b = flit_byte(flit, 4 * k + j);
      s0 ^= b;
      s1 = gf_mul(s1, 2) ^ b;
    }
    if (s0 != 0 || s1 != 0) return 0;
  }
  return 1;
}

#ifdef __cplusplus
}
#endif
