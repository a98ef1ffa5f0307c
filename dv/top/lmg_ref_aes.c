/* Lamongan-LL AES-256-GCM reference */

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

#define AES_ROUNDS 14
#define AES_KEY_WORDS 8
#define FLIT_BYTES 256
#define AAD_BYTES 19
#define DATA_OFFSET 16
#define DATA_BYTES 208
#define TAG_OFFSET 224

static uint8_t sbox[256];
static int sbox_ready;

static uint8_t gf_mul(uint8_t a, uint8_t b) {
  uint8_t p = 0;
  while (b) {
    if (b & 1) p ^= a;
    a = (uint8_t)((a << 1) ^ ((a & 0x80) ? 0x1B : 0x00));
    b >>= 1;
  }
  return p;
}

static uint8_t rotl8(uint8_t x, int n) { return (uint8_t)((x << n) | (x >> (8 - n))); }

/* Build the S-box from the inverse in GF(2^8) and the affine map */
static void sbox_init(void) {
  for (int x = 0; x < 256; x++) {
    uint8_t inv = 0;
    if (x) {
      for (int y = 1; y < 256; y++) {
        if (gf_mul((uint8_t)x, (uint8_t)y) == 1) {
          inv = (uint8_t)y;
          break;
        }
      }
    }
    sbox[x] = (uint8_t)(inv ^ rotl8(inv, 1) ^ rotl8(inv, 2) ^ rotl8(inv, 3) ^ rotl8(inv, 4) ^ 0x63);
  }
  sbox_ready = 1;
}

/* Expand a 256-bit key into 15 round keys */
static void aes256_expand(const uint8_t key[32], uint8_t round_keys[16 * (AES_ROUNDS + 1)]) {
  uint8_t rcon = 0x01;
  if (!sbox_ready) sbox_init();
  memcpy(round_keys, key, 32);
  for (int i = AES_KEY_WORDS; i < 4 * (AES_ROUNDS + 1); i++) {
    uint8_t t[4];
    memcpy(t, round_keys + 4 * (i - 1), 4);
    if (i % AES_KEY_WORDS == 0) {
      uint8_t first = t[0];
      t[0] = (uint8_t)(sbox[t[1]] ^ rcon);
      t[1] = sbox[t[2]];
      t[2] = sbox[t[3]];
      t[3] = sbox[first];
      rcon = gf_mul(rcon, 2);
    } else if (i % AES_KEY_WORDS == 4) {
      for (int k = 0; k < 4; k++) t[k] = sbox[t[k]];
    }
    for (int k = 0; k < 4; k++) round_keys[4 * i + k] = (uint8_t)(round_keys[4 * (i - AES_KEY_WORDS) + k] ^ t[k]);
  }
}

static void aes256_encrypt(const uint8_t round_keys[16 * (AES_ROUNDS + 1)], const uint8_t in[16],
                           uint8_t out[16]) {
  uint8_t s[16];
  for (int i = 0; i < 16; i++) s[i] = (uint8_t)(in[i] ^ round_keys[i]);
  for (int round = 1; round <= AES_ROUNDS; round++) {
    uint8_t t[16];

    /* SubBytes and ShiftRows; byte 4c + r is row r of column c */
    for (int c = 0; c < 4; c++) {
      for (int r = 0; r < 4; r++) t[4 * c + r] = sbox[s[4 * ((c + r) % 4) + r]];
    }

    /* MixColumns, skipped in the last round */
    if (round < AES_ROUNDS) {
      for (int c = 0; c < 4; c++) {
        uint8_t a0 = t[4 * c], a1 = t[4 * c + 1], a2 = t[4 * c + 2], a3 = t[4 * c + 3];
        s[4 * c] = (uint8_t)(gf_mul(a0, 2) ^ gf_mul(a1, 3) ^ a2 ^ a3);
        s[4 * c + 1] = (uint8_t)(a0 ^ gf_mul(a1, 2) ^ gf_mul(a2, 3) ^ a3);
        s[4 * c + 2] = (uint8_t)(a0 ^ a1 ^ gf_mul(a2, 2) ^ gf_mul(a3, 3));
        s[4 * c + 3] = (uint8_t)(gf_mul(a0, 3) ^ a1 ^ a2 ^ gf_mul(a3, 2));
      }
    } else {
      memcpy(s, t, 16);
    }
    for (int i = 0; i < 16; i++) s[i] ^= round_keys[16 * round + i];
  }
  memcpy(out, s, 16);
}

/* Product in GF(2^128) with the bit order of GCM: bit 0 of the block is the MSB of byte 0 */
static void ghash_mul(const uint8_t x[16], const uint8_t h[16], uint8_t out[16]) {
  uint8_t z[16] = {0};
  uint8_t v[16];
  memcpy(v, h, 16);
  for (int i = 0; i < 128; i++) {
    if ((x[i / 8] >> (7 - i % 8)) & 1) {
      for (int k = 0; k < 16; k++) z[k] ^= v[k];
    }
    int lsb = v[15] & 1;
    for (int k = 15; k > 0; k--) v[k] = (uint8_t)((v[k] >> 1) | (v[k - 1] << 7));
    v[0] >>= 1;
    if (lsb) v[0] ^= 0xE1;
  }
  memcpy(out, z, 16);
}

static void ghash_blocks(uint8_t y[16], const uint8_t h[16], const uint8_t* data, int len) {
  for (int off = 0; off < len; off += 16) {
    uint8_t block[16] = {0};
    int n = len - off < 16 ? len - off : 16;
    memcpy(block, data + off, (size_t)n);
    for (int k = 0; k < 16; k++) y[k] ^= block[k];
    ghash_mul(y, h, y);
  }
}

static void counter_block(const uint8_t iv[12], uint32_t counter, uint8_t block[16]) {
  memcpy(block, iv, 12);
  block[12] = (uint8_t)(counter >> 24);
  block[13] = (uint8_t)(counter >> 16);
  block[14] = (uint8_t)(counter >> 8);
  block[15] = (uint8_t)counter;
}

/* GCM with a 96-bit IV; encrypt or decrypt in place of out, tag over the ciphertext */
static void gcm_crypt(const uint8_t key[32], const uint8_t iv[12], const uint8_t* aad, int aad_len,
                      const uint8_t* in, int len, int decrypt, uint8_t* out, uint8_t tag[16]) {
  uint8_t round_keys[16 * (AES_ROUNDS + 1)];
  uint8_t h[16];
  uint8_t zero[16] = {0};
  uint8_t y[16] = {0};
  uint8_t block[16];
  uint8_t stream[16];
  uint8_t lengths[16];
  uint64_t aad_bits = (uint64_t)aad_len * 8;
  uint64_t data_bits = (uint64_t)len * 8;

  aes256_expand(key, round_keys);
  aes256_encrypt(round_keys, zero, h);

  /* Hash the AAD, and the ciphertext before a decryption changes it */
  ghash_blocks(y, h, aad, aad_len);
  if (decrypt) ghash_blocks(y, h, in, len);

  /* Counter mode from inc32(J0) */
  for (int off = 0; off < len; off += 16) {
    int n = len - off < 16 ? len - off : 16;
    counter_block(iv, (uint32_t)(2 + off / 16), block);
    aes256_encrypt(round_keys, block, stream);
    for (int k = 0; k < n; k++) out[off + k] = (uint8_t)(in[off + k] ^ stream[k]);
  }
  if (!decrypt) ghash_blocks(y, h, out, len);

  /* Lengths block, then the tag against E(J0) */
  for (int k = 0; k < 8; k++) {
    lengths[k] = (uint8_t)(aad_bits >> (56 - 8 * k));
    lengths[8 + k] = (uint8_t)(data_bits >> (56 - 8 * k));
  }
  ghash_blocks(y, h, lengths, 16);
  counter_block(iv, 1, block);
  aes256_encrypt(round_keys, block, stream);
  for (int k = 0; k < 16; k++) tag[k] = (uint8_t)(y[k] ^ stream[k]);
}

/* Byte buffers, for the vector generator */
void lmg_ref_aes256_block(const uint8_t* key, const uint8_t* in, uint8_t* out) {
  uint8_t round_keys[16 * (AES_ROUNDS + 1)];
  aes256_expand(key, round_keys);
  aes256_encrypt(round_keys, in, out);
}

void lmg_ref_gcm_seal_bytes(const uint8_t* key, const uint8_t* iv, const uint8_t* aad, int aad_len,
                            const uint8_t* pt, int pt_len, uint8_t* ct, uint8_t* tag) {
  gcm_crypt(key, iv, aad, aad_len, pt, pt_len, 0, ct, tag);
}

/* Packed vectors hold byte i in bits 8i+7:8i */
static void vec_to_bytes(const svBitVecVal* v, uint8_t* out, int nbytes) {
  for (int i = 0; i < nbytes; i++) out[i] = (uint8_t)(v[i / 4] >> (8 * (i % 4)));
}

static void bytes_to_vec(const uint8_t* in, svBitVecVal* v, int nbytes) {
  for (int w = 0; w < (nbytes + 3) / 4; w++) v[w] = 0;
  for (int i = 0; i < nbytes; i++) v[i / 4] |= (svBitVecVal)in[i] << (8 * (i % 4));
}

/* GCM seal over packed vectors: key 256 bits, IV 96, AAD up to 512, data up to 2,048 */
void lmg_ref_gcm_seal(const svBitVecVal* key, const svBitVecVal* iv, const svBitVecVal* aad,
                      int aad_len, const svBitVecVal* pt, int pt_len, svBitVecVal* ct,
                      svBitVecVal* tag) {
  uint8_t k[32], n[12], a[64], p[256], c[256], t[16];
  if (aad_len < 0 || aad_len > 64 || pt_len < 0 || pt_len > 256) {
    memset(c, 0, sizeof c);
    memset(t, 0, sizeof t);
  } else {
    vec_to_bytes(key, k, 32);
    vec_to_bytes(iv, n, 12);
    vec_to_bytes(aad, a, 64);
    vec_to_bytes(pt, p, 256);
    memset(c, 0, sizeof c);
    gcm_crypt(k, n, a, aad_len, p, pt_len, 0, c, t);
  }
  bytes_to_vec(c, ct, 256);
  bytes_to_vec(t, tag, 16);
}

/* Open one sealed flit: IV, AAD and slot layout of the flit protection rules.
 * Returns 1 when the tag matches; plain is the flit with slots 0 to 12 decrypted. */
int lmg_ref_flit_open(const svBitVecVal* key, unsigned int salt, uint64_t ext_seq, int key_slot,
                      const svBitVecVal* flit, svBitVecVal* plain) {
  uint8_t k[32], f[FLIT_BYTES], iv[12], aad[AAD_BYTES], tag[16];
  vec_to_bytes(key, k, 32);
  vec_to_bytes(flit, f, FLIT_BYTES);

  /* IV: salt byte 0 first, then the extended sequence big-endian */
  for (int i = 0; i < 4; i++) iv[i] = (uint8_t)(salt >> (8 * i));
  for (int i = 0; i < 8; i++) iv[4 + i] = (uint8_t)(ext_seq >> (56 - 8 * i));

  /* AAD: extended sequence, key slot, descriptor bytes */
  for (int i = 0; i < 8; i++) aad[i] = iv[4 + i];
  aad[8] = (uint8_t)(key_slot & 1);
  memcpy(aad + 9, f + 6, 10);

  gcm_crypt(k, iv, aad, AAD_BYTES, f + DATA_OFFSET, DATA_BYTES, 1, f + DATA_OFFSET, tag);
  {
    uint8_t stored[16];
    int ok;
    memcpy(stored, f + TAG_OFFSET, 16);
    ok = memcmp(stored, tag, 16) == 0;
    bytes_to_vec(f, plain, FLIT_BYTES);
    return ok;
  }
}

#ifdef __cplusplus
}
#endif
