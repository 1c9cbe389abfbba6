// Long-mode reference over OpenSSL
#include <openssl/bn.h>
#include <stdint.h>
#include <string.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define LONG_BITS 4096
#define LONG_CHUNKS (LONG_BITS / 32)

static BN_CTX *long_ctx(void) {
  static BN_CTX *ctx;
  if (!ctx) ctx = BN_CTX_new();
  return ctx;
}

// Convert between 4,096-bit vectors and BIGNUMs, least significant byte first
static BIGNUM *long_from_sv(const svBitVecVal *v) {
  unsigned char le[LONG_BITS / 8];
  for (int i = 0; i < LONG_CHUNKS; i++) {
    uint32_t w = v[i];
    le[4 * i] = w;
    le[4 * i + 1] = w >> 8;
    le[4 * i + 2] = w >> 16;
    le[4 * i + 3] = w >> 24;
  }
  return BN_lebin2bn(le, sizeof le, NULL);
}

static void long_to_sv(const BIGNUM *x, svBitVecVal *v) {
  unsigned char le[LONG_BITS / 8];
  memset(v, 0, LONG_CHUNKS * sizeof(svBitVecVal));
  if (BN_num_bytes(x) > (int)sizeof le) return;
  BN_bn2lebinpad(x, le, sizeof le);
  for (int i = 0; i < LONG_CHUNKS; i++) {
    v[i] = (uint32_t)le[4 * i] | ((uint32_t)le[4 * i + 1] << 8) | ((uint32_t)le[4 * i + 2] << 16) |
           ((uint32_t)le[4 * i + 3] << 24);
  }
}

// R = 2^(64 n)
static BIGNUM *long_r(int n) {
  BIGNUM *r = BN_new();
  BN_set_bit(r, 64 * n);
  return r;
}

// Montgomery product a b R^-1 mod m
void isk_long_ref_mont(const svBitVecVal *a, const svBitVecVal *b, const svBitVecVal *m, int n,
                       svBitVecVal *out) {
  BN_CTX *c = long_ctx();
  BIGNUM *ba = long_from_sv(a), *bb = long_from_sv(b), *bm = long_from_sv(m);
  BIGNUM *r = long_r(n), *rinv = BN_new(), *t = BN_new();
  BN_mod_inverse(rinv, r, bm, c);
  BN_mod_mul(t, ba, bb, bm, c);
  BN_mod_mul(t, t, rinv, bm, c);
  long_to_sv(t, out);
  BN_free(ba);
  BN_free(bb);
  BN_free(bm);
  BN_free(r);
  BN_free(rinv);
  BN_free(t);
}

// R mod m
void isk_long_ref_rmod(const svBitVecVal *m, int n, svBitVecVal *out) {
  BIGNUM *bm = long_from_sv(m), *r = long_r(n), *t = BN_new();
  BN_mod(t, r, bm, long_ctx());
  long_to_sv(t, out);
  BN_free(bm);
  BN_free(r);
  BN_free(t);
}

// 2^n a mod m
void isk_long_ref_double(const svBitVecVal *a, const svBitVecVal *m, int n, svBitVecVal *out) {
  BIGNUM *ba = long_from_sv(a), *bm = long_from_sv(m), *t = BN_new();
  BN_lshift(t, ba, n);
  BN_mod(t, t, bm, long_ctx());
  long_to_sv(t, out);
  BN_free(ba);
  BN_free(bm);
  BN_free(t);
}

// m' = -m^-1 mod 2^64 as two 32-bit halves
void isk_long_ref_mprime(const svBitVecVal *m, svBitVecVal *mprime) {
  BIGNUM *bm = long_from_sv(m), *w = BN_new(), *inv = BN_new();
  BN_set_bit(w, 64);
  BN_mod_inverse(inv, bm, w, long_ctx());
  BN_sub(inv, w, inv);
  unsigned char le[8];
  BN_bn2lebinpad(inv, le, 8);
  mprime[0] = (uint32_t)le[0] | ((uint32_t)le[1] << 8) | ((uint32_t)le[2] << 16) |
              ((uint32_t)le[3] << 24);
  mprime[1] = (uint32_t)le[4] | ((uint32_t)le[5] << 8) | ((uint32_t)le[6] << 16) |
              ((uint32_t)le[7] << 24);
  BN_free(bm);
  BN_free(w);
  BN_free(inv);
}

// Deterministic random bits, so that every run draws the same operands for one seed
static uint64_t long_rand_state = 0x6a09e667f3bcc909ULL;

void isk_long_ref_seed(int seed) { long_rand_state = 0x6a09e667f3bcc909ULL ^ (uint64_t)seed; }

static uint64_t long_rand64(void) {
  uint64_t z = (long_rand_state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static void long_rand_bits(BIGNUM *t, int bits) {
  unsigned char le[LONG_BITS / 8];
  int bytes = (bits + 7) / 8;
  for (int i = 0; i < bytes; i++) le[i] = (unsigned char)long_rand64();
  BN_lebin2bn(le, bytes, t);
  BN_mask_bits(t, bits);
}

// Random odd modulus of exactly bits bits
void isk_long_ref_modulus(int bits, svBitVecVal *m) {
  BIGNUM *t = BN_new();
  long_rand_bits(t, bits);
  BN_set_bit(t, bits - 1);
  BN_set_bit(t, 0);
  long_to_sv(t, m);
  BN_free(t);
}

// Random value below m
void isk_long_ref_below(const svBitVecVal *m, svBitVecVal *out) {
  BIGNUM *bm = long_from_sv(m), *t = BN_new();
  int bits = BN_num_bits(bm);
  do {
    long_rand_bits(t, bits);
  } while (BN_cmp(t, bm) >= 0);
  long_to_sv(t, out);
  BN_free(bm);
  BN_free(t);
}

// Random value of up to bits bits
void isk_long_ref_bits(int bits, svBitVecVal *out) {
  BIGNUM *t = BN_new();
  long_rand_bits(t, bits);
  long_to_sv(t, out);
  BN_free(t);
}

#ifdef __cplusplus
}
#endif
