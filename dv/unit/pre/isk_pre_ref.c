// Context preparation reference over OpenSSL
#include <openssl/bn.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

BIGNUM *isk_bn_from_sv(const svBitVecVal *v);
void isk_bn_to_sv(const BIGNUM *x, svBitVecVal *v);

// R mod m with R = 2^(64 nw)
void isk_pre_ref_rmod(const svBitVecVal *m, int nw, svBitVecVal *r) {
  BN_CTX *c = BN_CTX_new();
  BIGNUM *bm = isk_bn_from_sv(m), *big_r = BN_new(), *t = BN_new();
  BN_set_bit(big_r, 64 * nw);
  BN_mod(t, big_r, bm, c);
  isk_bn_to_sv(t, r);
  BN_free(bm);
  BN_free(big_r);
  BN_free(t);
  BN_CTX_free(c);
}

// Bit length
int isk_pre_ref_bits(const svBitVecVal *m) {
  BIGNUM *bm = isk_bn_from_sv(m);
  int bits = BN_num_bits(bm);
  BN_free(bm);
  return bits;
}

// Bit length and m' = -m^-1 mod 2^64 of a long modulus of 4,096 bits, m' zero for an even m
int isk_pre_ref_long(const svBitVecVal *m, svBitVecVal *mprime) {
  BN_CTX *c = BN_CTX_new();
  BIGNUM *bm = BN_lebin2bn((const unsigned char *)m, 512, NULL);
  BIGNUM *r = BN_new(), *low = BN_new(), *inv = BN_new(), *neg = BN_new();
  unsigned char out[8] = {0};
  int bits = BN_num_bits(bm);
  BN_set_bit(r, 64);
  BN_mod(low, bm, r, c);
  if (BN_is_odd(low) && BN_mod_inverse(inv, low, r, c) != NULL) {
    BN_sub(neg, r, inv);
    BN_mod(neg, neg, r, c);
    BN_bn2lebinpad(neg, out, 8);
  }
  mprime[0] = (svBitVecVal)out[0] | (svBitVecVal)out[1] << 8 | (svBitVecVal)out[2] << 16 |
              (svBitVecVal)out[3] << 24;
  mprime[1] = (svBitVecVal)out[4] | (svBitVecVal)out[5] << 8 | (svBitVecVal)out[6] << 16 |
              (svBitVecVal)out[7] << 24;
  BN_free(bm);
  BN_free(r);
  BN_free(low);
  BN_free(inv);
  BN_free(neg);
  BN_CTX_free(c);
  return bits;
}

// h n as a plain integer
void isk_pre_ref_hn(int h, const svBitVecVal *n, svBitVecVal *hn) {
  BIGNUM *bn = isk_bn_from_sv(n);
  BN_mul_word(bn, (BN_ULONG)h);
  isk_bn_to_sv(bn, hn);
  BN_free(bn);
}

// 1 when (p + 1 - hn)^2 <= 4 p and n^2 > 16 p
int isk_pre_ref_hasse(const svBitVecVal *p, const svBitVecVal *n, const svBitVecVal *hn) {
  BN_CTX *c = BN_CTX_new();
  BIGNUM *bp = isk_bn_from_sv(p), *bn = isk_bn_from_sv(n), *bhn = isk_bn_from_sv(hn);
  BIGNUM *d = BN_new(), *sq = BN_new(), *bound = BN_new();
  int pass;
  BN_copy(d, bp);
  BN_add_word(d, 1);
  BN_sub(d, d, bhn);
  BN_sqr(sq, d, c);
  BN_lshift(bound, bp, 2);
  pass = BN_cmp(sq, bound) <= 0;
  BN_sqr(sq, bn, c);
  BN_lshift(bound, bp, 4);
  pass = pass && BN_cmp(sq, bound) > 0;
  BN_free(bp);
  BN_free(bn);
  BN_free(bhn);
  BN_free(d);
  BN_free(sq);
  BN_free(bound);
  BN_CTX_free(c);
  return pass;
}

// hn = p + 1 + sign (floor(2 sqrt(p)) + delta), by Newton's integer square root of 4 p
void isk_pre_ref_hasse_edge(const svBitVecVal *p, int sign, int delta, svBitVecVal *hn) {
  BN_CTX *c = BN_CTX_new();
  BIGNUM *bp = isk_bn_from_sv(p), *four = BN_new(), *x = BN_new(), *y = BN_new();
  BIGNUM *q = BN_new(), *out = BN_new();
  BN_lshift(four, bp, 2);
  BN_set_bit(x, (BN_num_bits(four) + 1) / 2 + 1);
  for (;;) {
    BN_div(q, NULL, four, x, c);
    BN_add(y, x, q);
    BN_rshift1(y, y);
    if (BN_cmp(y, x) >= 0) break;
    BN_copy(x, y);
  }
  if (delta >= 0) BN_add_word(x, (BN_ULONG)delta);
  else BN_sub_word(x, (BN_ULONG)-delta);
  BN_copy(out, bp);
  BN_add_word(out, 1);
  if (sign < 0) BN_sub(out, out, x);
  else BN_add(out, out, x);
  isk_bn_to_sv(out, hn);
  BN_free(bp);
  BN_free(four);
  BN_free(x);
  BN_free(y);
  BN_free(q);
  BN_free(out);
  BN_CTX_free(c);
}

#ifdef __cplusplus
}
#endif
