// Field and curve reference functions over OpenSSL
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/objects.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ISK_REG_BITS 576
#define ISK_REG_CHUNKS (ISK_REG_BITS / 32)

static BN_CTX *ref_ctx(void) {
  static BN_CTX *ctx;
  if (!ctx) ctx = BN_CTX_new();
  return ctx;
}

// Convert between SystemVerilog bit vectors and BIGNUMs
BIGNUM *isk_bn_from_sv(const svBitVecVal *v) {
  unsigned char be[ISK_REG_BITS / 8];
  for (int i = 0; i < ISK_REG_CHUNKS; i++) {
    uint32_t w = v[i];
    int o = ISK_REG_BITS / 8 - 4 * (i + 1);
    be[o] = w >> 24;
    be[o + 1] = w >> 16;
    be[o + 2] = w >> 8;
    be[o + 3] = w;
  }
  return BN_bin2bn(be, sizeof be, NULL);
}

void isk_bn_to_sv(const BIGNUM *x, svBitVecVal *v) {
  unsigned char be[ISK_REG_BITS / 8];
  memset(v, 0, ISK_REG_CHUNKS * sizeof(svBitVecVal));
  if (BN_num_bytes(x) > (int)sizeof be) return;
  BN_bn2binpad(x, be, sizeof be);
  for (int i = 0; i < ISK_REG_CHUNKS; i++) {
    int o = ISK_REG_BITS / 8 - 4 * (i + 1);
    v[i] = ((uint32_t)be[o] << 24) | ((uint32_t)be[o + 1] << 16) | ((uint32_t)be[o + 2] << 8) |
           be[o + 3];
  }
}

// Montgomery product a*b*R^-1 mod m, R = 2^(64 nw)
void isk_ref_mont_mul(const svBitVecVal *a, const svBitVecVal *b, const svBitVecVal *m, int nw,
                      svBitVecVal *r) {
  BN_CTX *c = ref_ctx();
  BIGNUM *ba = isk_bn_from_sv(a), *bb = isk_bn_from_sv(b), *bm = isk_bn_from_sv(m);
  BIGNUM *rinv = BN_new(), *rr = BN_new(), *t = BN_new();
  BN_set_bit(rr, 64 * nw);
  BN_mod_inverse(rinv, rr, bm, c);
  BN_mod_mul(t, ba, bb, bm, c);
  BN_mod_mul(t, t, rinv, bm, c);
  isk_bn_to_sv(t, r);
  BN_free(ba);
  BN_free(bb);
  BN_free(bm);
  BN_free(rinv);
  BN_free(rr);
  BN_free(t);
}

// m' = -m^-1 mod 2^64, returned as two 32-bit halves
void isk_ref_mprime(const svBitVecVal *m, svBitVecVal *mprime) {
  BN_CTX *c = ref_ctx();
  BIGNUM *bm = isk_bn_from_sv(m), *w = BN_new(), *inv = BN_new();
  BN_set_bit(w, 64);
  BN_mod_inverse(inv, bm, w, c);
  BN_sub(inv, w, inv);
  unsigned char be[8];
  BN_bn2binpad(inv, be, 8);
  mprime[1] = ((uint32_t)be[0] << 24) | ((uint32_t)be[1] << 16) | ((uint32_t)be[2] << 8) | be[3];
  mprime[0] = ((uint32_t)be[4] << 24) | ((uint32_t)be[5] << 16) | ((uint32_t)be[6] << 8) | be[7];
  BN_free(bm);
  BN_free(w);
  BN_free(inv);
}

// ALU reference: op codes follow the micro-op numbers of isk_defs.vh
// flags: bit0 EQ, bit1 LT, bit2 ZERO, bit7 CARRY
void isk_ref_alu(int op, const svBitVecVal *a, const svBitVecVal *b, const svBitVecVal *m, int nw,
                 int imm, svBitVecVal *r, int *flags) {
  BN_CTX *c = ref_ctx();
  BIGNUM *ba = isk_bn_from_sv(a), *bb = isk_bn_from_sv(b), *bm = isk_bn_from_sv(m);
  BIGNUM *t = BN_new(), *w = BN_new();
  BN_set_bit(w, 64 * nw);
  *flags = 0;
  BN_zero(t);
  switch (op) {
    case 0x10: BN_mod_add(t, ba, bb, bm, c); break;
    case 0x11: BN_mod_sub(t, ba, bb, bm, c); break;
    case 0x12: {
      BIGNUM *two = BN_new(), *inv = BN_new();
      BN_set_word(two, 2);
      BN_mod_inverse(inv, two, bm, c);
      BN_mod_mul(t, ba, inv, bm, c);
      BN_free(two);
      BN_free(inv);
      break;
    }
    case 0x13:
    case 0x1C: {
      const BIGNUM *rhs = op == 0x13 ? bb : bm;
      int cmp = BN_cmp(ba, rhs);
      *flags = (cmp == 0 ? 1 : 0) | (cmp < 0 ? 2 : 0) | (BN_is_zero(ba) ? 4 : 0);
      BN_copy(t, ba);
      break;
    }
    case 0x14: {
      static const int k[4] = {2, 3, 4, 8};
      BIGNUM *bk = BN_new();
      BN_set_word(bk, k[imm & 3]);
      BN_mod_mul(t, ba, bk, bm, c);
      BN_free(bk);
      break;
    }
    case 0x15:
      BN_add(t, ba, bb);
      if (BN_cmp(t, w) >= 0) {
        *flags = 0x80;
        BN_sub(t, t, w);
      }
      break;
    case 0x16:
      BN_sub(t, ba, bb);
      if (BN_is_negative(t)) {
        *flags |= 2;
        BN_add(t, t, w);
      }
      if (BN_is_zero(t)) *flags |= 4;
      break;
    case 0x17: BN_rshift1(t, ba); break;
    case 0x18: BN_copy(t, ba); break;
    case 0x19: BN_copy(t, (imm >> 8) & 1 ? ba : bb); break;
    case 0x1A: BN_mod_sub(t, bm, ba, bm, c); break;
    case 0x1B: BN_set_word(t, imm & 0xffffff); break;
    default: break;
  }
  isk_bn_to_sv(t, r);
  BN_free(ba);
  BN_free(bb);
  BN_free(bm);
  BN_free(t);
  BN_free(w);
}

// Deterministic random bits, so that a test draws the same operands on every run
// OpenSSL's BN_rand is seeded by the system and would give other operands each time.
static uint64_t ref_rand_state = 0x2545f4914f6cdd1dULL;

static uint64_t ref_rand64(void) {
  uint64_t z = (ref_rand_state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static void ref_rand_bits(BIGNUM *t, int bits) {
  unsigned char be[ISK_REG_BITS / 8 + 8];
  int bytes = (bits + 7) / 8;
  for (int i = 0; i < bytes; i++) be[i] = (unsigned char)ref_rand64();
  BN_bin2bn(be, bytes, t);
  BN_mask_bits(t, bits);
}

// Random odd modulus of exactly bits bits, and a random value below m
void isk_ref_rand_modulus(int bits, svBitVecVal *m) {
  BIGNUM *t = BN_new();
  ref_rand_bits(t, bits);
  BN_set_bit(t, bits - 1);
  BN_set_bit(t, 0);
  isk_bn_to_sv(t, m);
  BN_free(t);
}

void isk_ref_rand_below(const svBitVecVal *m, svBitVecVal *r) {
  BIGNUM *bm = isk_bn_from_sv(m), *t = BN_new();
  int bits = BN_num_bits(bm);
  do {
    ref_rand_bits(t, bits);
  } while (BN_cmp(t, bm) >= 0);
  isk_bn_to_sv(t, r);
  BN_free(bm);
  BN_free(t);
}

// Named prime curves from OpenSSL, 160 to 521 bits
static int prime_curve_nids(int *out, int max) {
  size_t n = EC_get_builtin_curves(NULL, 0);
  EC_builtin_curve *all = (EC_builtin_curve *)malloc(n * sizeof *all);
  EC_get_builtin_curves(all, n);
  int k = 0;
  BIGNUM *p = BN_new(), *a = BN_new(), *b = BN_new();
  for (size_t i = 0; i < n && k < max; i++) {
    EC_GROUP *g = EC_GROUP_new_by_curve_name(all[i].nid);
    if (!g) continue;
    if (EC_GROUP_get_field_type(g) == NID_X9_62_prime_field &&
        EC_GROUP_get_curve(g, p, a, b, NULL)) {
      int bits = BN_num_bits(p);
      if (bits >= 160 && bits <= 521) out[k++] = all[i].nid;
    }
    EC_GROUP_free(g);
  }
  BN_free(p);
  BN_free(a);
  BN_free(b);
  free(all);
  return k;
}

int isk_ref_curve_count(void) {
  int nids[256];
  return prime_curve_nids(nids, 256);
}

// Curve parameters of the idx-th named prime curve; returns its NID
int isk_ref_curve(int idx, svBitVecVal *p, svBitVecVal *a, svBitVecVal *b, svBitVecVal *n,
                  svBitVecVal *gx, svBitVecVal *gy) {
  int nids[256];
  int k = prime_curve_nids(nids, 256);
  if (idx < 0 || idx >= k) return 0;
  EC_GROUP *g = EC_GROUP_new_by_curve_name(nids[idx]);
  BIGNUM *bp = BN_new(), *ba = BN_new(), *bb = BN_new(), *x = BN_new(), *y = BN_new();
  EC_GROUP_get_curve(g, bp, ba, bb, NULL);
  EC_POINT_get_affine_coordinates(g, EC_GROUP_get0_generator(g), x, y, NULL);
  isk_bn_to_sv(bp, p);
  isk_bn_to_sv(ba, a);
  isk_bn_to_sv(bb, b);
  isk_bn_to_sv(EC_GROUP_get0_order(g), n);
  isk_bn_to_sv(x, gx);
  isk_bn_to_sv(y, gy);
  BN_free(bp);
  BN_free(ba);
  BN_free(bb);
  BN_free(x);
  BN_free(y);
  EC_GROUP_free(g);
  return nids[idx];
}

const char *isk_ref_curve_name(int nid) { return OBJ_nid2sn(nid); }

#ifdef __cplusplus
}
#endif
