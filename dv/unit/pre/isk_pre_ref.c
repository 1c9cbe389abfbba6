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

#ifdef __cplusplus
}
#endif
