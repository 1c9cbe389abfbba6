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

#ifdef __cplusplus
}
#endif
