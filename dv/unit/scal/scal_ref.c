// Entropy and blinding reference arithmetic over OpenSSL
#include <openssl/bn.h>
#include <stdint.h>
#include <string.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Convert between little-endian bit vectors of 32-bit chunks and BIGNUMs
static BIGNUM *scal_from_sv(const svBitVecVal *v, int chunks) {
  unsigned char be[512];
  for (int i = 0; i < chunks; i++) {
    uint32_t w = v[i];
    int o = 4 * (chunks - 1 - i);
    be[o] = w >> 24;
    be[o + 1] = w >> 16;
    be[o + 2] = w >> 8;
    be[o + 3] = w;
  }
  return BN_bin2bn(be, 4 * chunks, NULL);
}

static void scal_to_sv(const BIGNUM *x, svBitVecVal *v, int chunks) {
  unsigned char be[128];
  memset(v, 0, chunks * sizeof(svBitVecVal));
  if (BN_num_bytes(x) > 4 * chunks) return;
  BN_bn2binpad(x, be, 4 * chunks);
  for (int i = 0; i < chunks; i++) {
    int o = 4 * (chunks - 1 - i);
    v[i] = ((uint32_t)be[o] << 24) | ((uint32_t)be[o + 1] << 16) | ((uint32_t)be[o + 2] << 8) |
           be[o + 3];
  }
}

// Reduce the low bits of entropy mod m
void scal_ref_rnd(const svBitVecVal *entropy, int bits, const svBitVecVal *m, svBitVecVal *r) {
  BN_CTX *ctx = BN_CTX_new();
  BIGNUM *x = scal_from_sv(entropy, 20), *bm = scal_from_sv(m, 18), *t = BN_new();
  BN_mask_bits(x, bits);
  BN_mod(t, x, bm, ctx);
  scal_to_sv(t, r, 18);
  BN_free(x);
  BN_free(bm);
  BN_free(t);
  BN_CTX_free(ctx);
}

// Blind k by lambda n, adding n once more when the sum is even
void scal_ref_blind(const svBitVecVal *k, const svBitVecVal *lambda, const svBitVecVal *n,
                    svBitVecVal *kp) {
  BN_CTX *ctx = BN_CTX_new();
  BIGNUM *bk = scal_from_sv(k, 18), *bl = scal_from_sv(lambda, 2), *bn = scal_from_sv(n, 18);
  BIGNUM *t = BN_new();
  BN_mul(t, bl, bn, ctx);
  BN_add(t, t, bk);
  if (!BN_is_odd(t)) BN_add(t, t, bn);
  scal_to_sv(t, kp, 20);
  BN_free(bk);
  BN_free(bl);
  BN_free(bn);
  BN_free(t);
  BN_CTX_free(ctx);
}

// Digit k of the fixed w-bit windows of e, keeping the low 8 le bits of the 4,096-bit e
int scal_ref_lwin_digit(const svBitVecVal *e, int le, int w, int k) {
  BIGNUM *be = scal_from_sv(e, 128);
  int digit = 0;
  for (int b = w - 1; b >= 0; b--) {
    int pos = k * w + b;
    digit = 2 * digit + (pos < 8 * le && BN_is_bit_set(be, pos));
  }
  BN_free(be);
  return digit;
}

#ifdef __cplusplus
}
#endif
