// Transaction-level reference model
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/err.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>
#include <openssl/objects.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

// Opcodes and status codes
enum {
  OPC_CTX_LOAD = 0x01,
  OPC_VERIFY = 0x02,
  OPC_KEY_CHECK = 0x03,
  OPC_DECOMPRESS = 0x04,
  OPC_ED_VERIFY = 0x05,
  OPC_FADD = 0x10,
  OPC_FSUB = 0x11,
  OPC_FMUL = 0x12,
  OPC_FSQR = 0x13,
  OPC_FINV = 0x14,
  OPC_FEXP = 0x15,
  OPC_PADD = 0x20,
  OPC_PDBL = 0x21,
  OPC_PCHECK = 0x22,
  OPC_PMUL = 0x23,
  OPC_PMUL2 = 0x24,
  OPC_SIGN = 0x30,
  OPC_ECDH = 0x31,
  OPC_KEYGEN = 0x32,
  OPC_ED_SIGN = 0x33,
  OPC_ED_KEYGEN = 0x34,
  OPC_XDH = 0x35,
  OPC_XDH_KEYGEN = 0x36,
  OPC_MODEXP = 0x40
};

enum {
  ST_OK = 0,
  ST_SIG_INVALID = 1,
  ST_RANGE = 2,
  ST_NOT_ON_CURVE = 3,
  ST_NOT_SQUARE = 4,
  ST_INFINITY = 5,
  ST_CTX_INVALID = 6,
  ST_CTX_PARAM = 8,
  ST_KEY_EMPTY = 9,
  ST_BAD_OPCODE = 10,
  ST_KEY_INVALID = 14,
  ST_SUBGROUP = 15,
  ST_MODULUS = 16,
  ST_FORM = 17,
  ST_NOT_MODELED = 31
};

enum { FLAG_MOD_N = 1, FLAG_Y_ODD = 2 };

// Curve forms of the FORM flags
enum { FORM_W = 0, FORM_E = 1, FORM_M = 2 };

// Generator variants, shared with the testbench package
enum {
  GEN_VALID = 0,
  GEN_R_ZERO = 1,
  GEN_S_ZERO = 2,
  GEN_R_EQ_N = 3,
  GEN_S_GE_N = 4,
  GEN_FLIP_SIG = 5,
  GEN_FLIP_DIGEST = 6,
  GEN_OFF_CURVE = 7,
  GEN_Q_RANGE = 8,
  GEN_FORGED_R = 9,
  GEN_INFINITY = 10,
  GEN_P_EQ_Q = 11,
  GEN_Q_EQ_G = 12,
  GEN_Q_NEG_G = 13,
  GEN_X_GE_N = 14,
  GEN_FORGED_PN = 15,
  GEN_PADDED = 16,
  GEN_ZERO = 17,
  GEN_MAX = 18,
  GEN_SAME = 19,
  GEN_NEGATED = 20,
  GEN_WIDE = 21,
  GEN_KINDS = 22,
  GEN_TWO = 22,
  GEN_PLUS_TWO = 23,
  GEN_TWO_PLUS = 24,
  GEN_X_BELOW_N = 25
};

// MODEXP operand kinds, shared with the testbench package
enum { MODEXP_M_ODD = 0, MODEXP_M_EVEN = 1, MODEXP_M_ONE = 2, MODEXP_M_ZERO = 3, MODEXP_M_ONES = 4 };
enum {
  MODEXP_B_RANDOM = 0,
  MODEXP_B_ZERO = 1,
  MODEXP_B_ONE = 2,
  MODEXP_B_M_MINUS_1 = 3,
  MODEXP_B_M = 4,
  MODEXP_B_ABOVE_M = 5
};
enum { MODEXP_E_RANDOM = 0, MODEXP_E_ZERO = 1, MODEXP_E_EMPTY = 2, MODEXP_E_ONE = 3, MODEXP_E_TWO = 4, MODEXP_E_ONES = 5 };

#define MAX_CURVES 512
#define MAX_OPERANDS 4
#define CURVE_FIELDS 6

typedef struct {
  EC_GROUP *group;
  BIGNUM *p, *a, *b, *gx, *gy, *n;
  BIGNUM *tx;
  int nid;

  // CTX_LOAD's record that the group order is certainly n, and the number of points where it is known
  int order_certain;
  BIGNUM *order;

  // Forms E and M: d or A, the Montgomery A and B of the curve, and for M the twist's factor and model
  int form;
  int cofactor;
  BIGNUM *coef, *mont_a, *mont_b, *twist_g;
  EC_GROUP *twist;
  char label[32];
} curve_t;

static curve_t curves[MAX_CURVES];
static int curve_total;
static BN_CTX *bn_ctx;
static uint64_t rng_state = 0x1234567887654321ull;

static char *gen_operand[MAX_OPERANDS];
static char *result_hex;
static char *field_hex;
static int load_handle = -1;
static int gen_hit;
static unsigned fault_mask;
static int full_build;
static int predict_slot = -1;
static int predicted_key = -1;

static int predict_keyed(const curve_t *c, int opcode, const char *h0);
static int predict_modexp(const char *hm, const char *hb, const char *he);
static void gen_keyed(const curve_t *c, int opcode, int kind, int digest_len);
static int predict_em(int handle, int opcode, int flags, const char *h0, const char *h1, const char *h2,
                      const char *h3, int *st);
static void gen_em(const curve_t *c, int opcode, int kind);

static BN_CTX *ctx(void) {
  if (!bn_ctx) bn_ctx = BN_CTX_new();
  return bn_ctx;
}

// Deterministic random source
static uint64_t rng_next(void) {
  uint64_t z = (rng_state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

void isk_model_seed(long long seed) { rng_state = (uint64_t)seed * 0x2545f4914f6cdd1dull + 1; }

int isk_model_urandom(int range) { return range <= 0 ? 0 : (int)(rng_next() % (uint64_t)range); }

static void rng_bytes(unsigned char *buf, int len) {
  for (int i = 0; i < len; i++) buf[i] = (unsigned char)rng_next();
}

static BIGNUM *rand_below(const BIGNUM *m) {
  int len = (BN_num_bits(m) + 64 + 7) / 8;
  unsigned char *buf = (unsigned char *)malloc(len);
  rng_bytes(buf, len);
  BIGNUM *t = BN_bin2bn(buf, len, NULL);
  BN_mod(t, t, m, ctx());
  free(buf);
  return t;
}

static BIGNUM *rand_nonzero_below(const BIGNUM *m) {
  BIGNUM *t;
  do {
    t = rand_below(m);
    if (!BN_is_zero(t)) break;
    BN_free(t);
  } while (1);
  return t;
}

// Hex conversion
static int hex_nibble(char c) {
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  return 0;
}

static unsigned char *hex_to_bytes(const char *hex, int *len) {
  int n = hex ? (int)strlen(hex) / 2 : 0;
  unsigned char *b = (unsigned char *)malloc(n + 1);
  for (int i = 0; i < n; i++) b[i] = (unsigned char)(hex_nibble(hex[2 * i]) << 4 | hex_nibble(hex[2 * i + 1]));
  *len = n;
  return b;
}

static char *bytes_to_hex(const unsigned char *b, int len) {
  static const char digits[] = "0123456789abcdef";
  char *h = (char *)malloc(2 * len + 1);
  for (int i = 0; i < len; i++) {
    h[2 * i] = digits[b[i] >> 4];
    h[2 * i + 1] = digits[b[i] & 15];
  }
  h[2 * len] = 0;
  return h;
}

static char *bn_to_hex(const BIGNUM *x, int width) {
  unsigned char *b = (unsigned char *)calloc(width + 1, 1);
  BN_bn2binpad(x, b, width);
  char *h = bytes_to_hex(b, width);
  free(b);
  return h;
}

static char *concat_hex(char *first, char *second) {
  char *h = (char *)malloc(strlen(first) + strlen(second) + 1);
  strcpy(h, first);
  strcat(h, second);
  free(first);
  free(second);
  return h;
}

static void set_string(char **slot, char *value) {
  free(*slot);
  *slot = value;
}

static int bytes_of(const BIGNUM *m) { return (BN_num_bits(m) + 7) / 8; }
static int words_of(const BIGNUM *m) { return (BN_num_bits(m) + 63) / 64; }

// Operand as a big-endian string split into parts
typedef struct {
  BIGNUM *value[2];
  int parts;
  int ok;
} operand_t;

static operand_t parse_operand(const char *hex, int parts) {
  operand_t o = {{NULL, NULL}, parts, 1};
  int len;
  unsigned char *b = hex_to_bytes(hex, &len);
  if (parts == 2 && (len & 1)) o.ok = 0;
  int half = parts == 2 ? len / 2 : len;
  o.value[0] = BN_bin2bn(b, half, NULL);
  if (parts == 2) o.value[1] = BN_bin2bn(b + half, half, NULL);
  free(b);
  return o;
}

static void free_operand(operand_t *o) {
  BN_free(o->value[0]);
  BN_free(o->value[1]);
}

static int fits_words(const BIGNUM *v, const BIGNUM *m) { return BN_num_bits(v) <= 64 * words_of(m); }

// Curve table
static int curve_add(BIGNUM *p, BIGNUM *a, BIGNUM *b, BIGNUM *gx, BIGNUM *gy, BIGNUM *n, int nid) {
  if (curve_total >= MAX_CURVES) {
    fprintf(stderr, "isk_model: curve table full\n");
    exit(2);
  }
  curve_t *c = &curves[curve_total];
  c->p = p;
  c->a = a;
  c->b = b;
  c->gx = gx;
  c->gy = gy;
  c->n = n;
  c->nid = nid;
  c->tx = NULL;
  c->order = NULL;
  c->group = EC_GROUP_new_curve_GFp(p, a, b, ctx());

  // Record 2n > p + 1 + 2^(ceil(bitlen(p) / 2) + 1)
  BIGNUM *bound = BN_new(), *twice = BN_new();
  BN_zero(bound);
  BN_set_bit(bound, (BN_num_bits(p) + 1) / 2 + 1);
  BN_add(bound, bound, p);
  BN_add_word(bound, 1);
  BN_lshift1(twice, n);
  c->order_certain = BN_cmp(twice, bound) > 0;
  BN_free(bound);
  BN_free(twice);
  return curve_total++;
}

static int named_nids(int *out, int max) {
  size_t total = EC_get_builtin_curves(NULL, 0);
  EC_builtin_curve *all = (EC_builtin_curve *)malloc(total * sizeof *all);
  EC_get_builtin_curves(all, total);
  int k = 0;
  BIGNUM *p = BN_new();
  for (size_t i = 0; i < total && k < max; i++) {
    EC_GROUP *g = EC_GROUP_new_by_curve_name(all[i].nid);
    if (!g) continue;
    if (EC_GROUP_get_field_type(g) == NID_X9_62_prime_field && EC_GROUP_get_curve(g, p, NULL, NULL, NULL)) {
      int bits = BN_num_bits(p);
      if (bits >= 160 && bits <= 521) out[k++] = all[i].nid;
    }
    EC_GROUP_free(g);
  }
  BN_free(p);
  free(all);
  return k;
}

int isk_model_curve_count(void) {
  int nids[256];
  return named_nids(nids, 256);
}

int isk_model_curve_nid(int idx) {
  int nids[256];
  int k = named_nids(nids, 256);
  return idx >= 0 && idx < k ? nids[idx] : 0;
}

int isk_model_curve_index(const char *name) {
  int nids[256];
  int k = named_nids(nids, 256);
  for (int i = 0; i < k; i++)
    if (!strcmp(OBJ_nid2sn(nids[i]), name)) return i;
  return -1;
}

const char *isk_model_curve_name(int idx) {
  int nid = isk_model_curve_nid(idx);
  return nid ? OBJ_nid2sn(nid) : "";
}

// Load named curve idx into the table and return its handle
int isk_model_curve_named(int idx) {
  int nid = isk_model_curve_nid(idx);
  if (!nid) return -1;
  EC_GROUP *g = EC_GROUP_new_by_curve_name(nid);
  BIGNUM *p = BN_new(), *a = BN_new(), *b = BN_new(), *gx = BN_new(), *gy = BN_new();
  EC_GROUP_get_curve(g, p, a, b, ctx());
  EC_POINT_get_affine_coordinates(g, EC_GROUP_get0_generator(g), gx, gy, ctx());
  BIGNUM *n = BN_dup(EC_GROUP_get0_order(g));
  EC_GROUP_free(g);
  return curve_add(p, a, b, gx, gy, n, nid);
}

// Random a and b over the prime of named curve idx, G random, n an odd number of p's length
int isk_model_curve_random(int idx) {
  int base = isk_model_curve_named(idx);
  if (base < 0) return -1;
  curve_t *c = &curves[base];
  BIGNUM *p = BN_dup(c->p), *a = rand_below(p), *gx = rand_below(p), *gy = rand_below(p);
  BIGNUM *b = BN_new(), *t = BN_new();

  // Solve b from G
  BN_mod_sqr(b, gy, p, ctx());
  BN_mod_sqr(t, gx, p, ctx());
  BN_mod_mul(t, t, gx, p, ctx());
  BN_mod_sub(b, b, t, p, ctx());
  BN_mod_mul(t, a, gx, p, ctx());
  BN_mod_sub(b, b, t, p, ctx());

  // Pick an odd n of p's length
  BIGNUM *n = rand_below(p);
  BN_set_bit(n, BN_num_bits(p) - 1);
  BN_set_bit(n, 0);
  BN_free(t);
  return curve_add(p, a, b, gx, gy, n, 0);
}

// Curve of even order over the prime of named curve idx: a is 0, -3 or random by a_class,
// b = -x0^3 - a x0 puts T = (x0, 0) of order two on it, G is random and n an odd number of p's length
int isk_model_curve_even(int idx, int a_class) {
  int base = isk_model_curve_named(idx);
  if (base < 0) return -1;
  BIGNUM *p = BN_dup(curves[base].p), *a = BN_new(), *b = BN_new(), *tx = NULL;
  BIGNUM *t = BN_new(), *u = BN_new(), *gx = NULL, *gy = BN_new();
  if (a_class == 0) {
    BN_zero(a);
  } else if (a_class == 1) {
    BN_copy(a, p);
    BN_sub_word(a, 3);
  } else {
    BN_free(a);
    a = rand_nonzero_below(p);
  }

  // Draw x0 until the curve is not singular
  do {
    BN_free(tx);
    tx = rand_nonzero_below(p);
    BN_mod_sqr(t, tx, p, ctx());
    BN_mod_add(t, t, a, p, ctx());
    BN_mod_mul(t, t, tx, p, ctx());
    BN_mod_sub(b, p, t, p, ctx());
    BN_mod_sqr(t, a, p, ctx());
    BN_mod_mul(t, t, a, p, ctx());
    BN_mul_word(t, 4);
    BN_mod_sqr(u, b, p, ctx());
    BN_mul_word(u, 27);
    BN_add(t, t, u);
    BN_nnmod(t, t, p, ctx());
  } while (BN_is_zero(t));

  // Draw G until x^3 + a x + b has a root
  do {
    BN_free(gx);
    gx = rand_below(p);
    BN_mod_sqr(t, gx, p, ctx());
    BN_mod_add(t, t, a, p, ctx());
    BN_mod_mul(t, t, gx, p, ctx());
    BN_mod_add(t, t, b, p, ctx());
  } while (BN_is_zero(t) || !BN_mod_sqrt(gy, t, p, ctx()));
  ERR_clear_error();

  BIGNUM *n = rand_below(p);
  BN_set_bit(n, BN_num_bits(p) - 1);
  BN_set_bit(n, 0);
  BN_free(t);
  BN_free(u);
  int handle = curve_add(p, a, b, gx, gy, n, 0);
  curves[handle].tx = tx;
  return handle;
}

// Field k of a curve as a hex string: p, a, b, Gx, Gy, n
const char *isk_model_curve_field(int handle, int field) {
  curve_t *c = &curves[handle];
  const BIGNUM *v[CURVE_FIELDS] = {c->p, c->a, c->b, c->gx, c->gy, c->n};
  set_string(&field_hex, bn_to_hex(v[field], field == 5 ? bytes_of(c->n) : bytes_of(c->p)));
  return field_hex;
}

int isk_model_curve_bits(int handle, int of_n) { return BN_num_bits(of_n ? curves[handle].n : curves[handle].p); }

int isk_model_curve_same(int first, int second) {
  if (first < 0 || second < 0) return first == second;
  curve_t *x = &curves[first], *y = &curves[second];
  return !BN_cmp(x->p, y->p) && !BN_cmp(x->a, y->a) && !BN_cmp(x->b, y->b) && !BN_cmp(x->gx, y->gx) &&
         !BN_cmp(x->gy, y->gy) && !BN_cmp(x->n, y->n);
}

// Point helpers
static int on_curve(const curve_t *c, const BIGNUM *x, const BIGNUM *y) {
  BIGNUM *l = BN_new(), *r = BN_new(), *t = BN_new();
  BN_mod_sqr(l, y, c->p, ctx());
  BN_mod_sqr(r, x, c->p, ctx());
  BN_mod_add(r, r, c->a, c->p, ctx());
  BN_mod_mul(r, r, x, c->p, ctx());
  BN_mod_add(r, r, c->b, c->p, ctx());
  int ok = !BN_cmp(l, r);
  BN_free(l);
  BN_free(r);
  BN_free(t);
  return ok;
}

static EC_POINT *point_of(const curve_t *c, const BIGNUM *x, const BIGNUM *y) {
  EC_POINT *q = EC_POINT_new(c->group);
  EC_POINT_set_affine_coordinates(c->group, q, x, y, ctx());
  return q;
}

// k P on a group with no order set, so that a random curve's made-up n never reduces k
static EC_POINT *point_mul(const curve_t *c, const EC_POINT *pt, const BIGNUM *k) {
  EC_POINT *acc = EC_POINT_new(c->group);
  if (BN_is_zero(k))
    EC_POINT_set_to_infinity(c->group, acc);
  else
    EC_POINT_mul(c->group, acc, NULL, pt, k, ctx());
  return acc;
}

static EC_POINT *point_mul2(const curve_t *c, const EC_POINT *p1, const BIGNUM *k1, const EC_POINT *p2,
                            const BIGNUM *k2) {
  EC_POINT *a = point_mul(c, p1, k1), *b = point_mul(c, p2, k2);
  EC_POINT_add(c->group, a, a, b, ctx());
  EC_POINT_free(b);
  return a;
}

static EC_POINT *generator(const curve_t *c) { return point_of(c, c->gx, c->gy); }

// Inverse by Fermat's little theorem, k^(n - 2) mod n, as the engine and ECDSA_do_verify form it; it is no
// inverse when n is not prime
static void fermat_inverse(BIGNUM *w, const BIGNUM *k, const BIGNUM *n) {
  BIGNUM *e = BN_dup(n);
  BN_sub_word(e, 2);
  BN_mod_exp(w, k, e, n, ctx());
  BN_free(e);
}

static char *point_hex(const curve_t *c, const EC_POINT *pt) {
  BIGNUM *x = BN_new(), *y = BN_new();
  EC_POINT_get_affine_coordinates(c->group, pt, x, y, ctx());
  char *h = concat_hex(bn_to_hex(x, bytes_of(c->p)), bn_to_hex(y, bytes_of(c->p)));
  BN_free(x);
  BN_free(y);
  return h;
}

// Curves of even order with a known number of points N, over the primes of named curves. The j-invariant is
// 1728 (y^2 = x^3 + a x, which has p + 1 points for p = 3 mod 4), 0 (y^2 = x^3 + b) or given. N and its prime
// factor n of at least 160 bits were computed outside the model, for a given j by complex multiplication of
// discriminant D (Cornacchia's algorithm on 4p = t^2 + |D| v^2, N = p + 1 - t). The model draws a random twist,
// keeps one whose random points N takes to infinity, and checks n and the order of G in OpenSSL.
typedef struct {
  const char *prime_of;
  const char *j;
  const char *points;
  const char *n;
} order_curve_t;

static const order_curve_t order_curves[] = {
    // D = -15, N = 2^4 27107361 n
    {"prime256v1", "a62f02c0a0c2825df1bc917dd02f1e28712487ae4dc86c1fafb0172fe2b2c05f",
     "ffffffff000000010000000000000001f50d6cc684ccc68d80bfa7d28b91e9f0",
     "9e715e0aea56dc5d067ab4abdcda12befeec75d9ce16de5687221e6bf"},
    // supersingular, p = 3 mod 4: N = p + 1 = 2^3 3 1362443 159202372385813543473 n
    {"brainpoolP256r1", "1728", "a9fb57dba1eea9bc3e660a909d838d726e3bf623d52620282013481d1f6e5378",
     "a1b09e3407cea7c831b8abc56a4ec260b7da24cbf"},
    // supersingular, p = 3 mod 4: N = p + 1 = 2^3 53 n
    {"secp192k1", "1728", "fffffffffffffffffffffffffffffffffffffffeffffee38",
     "9a90e7d95bc609a90e7d95bc609a90e7d95bc6090e7d8b"},
};

int isk_model_order_curve_count(void) { return (int)(sizeof order_curves / sizeof order_curves[0]); }

const char *isk_model_order_curve_name(int which) { return order_curves[which].prime_of; }

static BIGNUM *bn_hex(const char *hex) {
  BIGNUM *v = NULL;
  BN_hex2bn(&v, hex);
  return v;
}

static int point_is_zero(const curve_t *c, const EC_POINT *pt) { return EC_POINT_is_at_infinity(c->group, pt); }

// Random point of the curve, from a random x with a square root
static EC_POINT *random_point(const curve_t *c) {
  BIGNUM *x = NULL, *y = BN_new(), *t = BN_new();
  do {
    BN_free(x);
    x = rand_below(c->p);
    BN_mod_sqr(t, x, c->p, ctx());
    BN_mod_add(t, t, c->a, c->p, ctx());
    BN_mod_mul(t, t, x, c->p, ctx());
    BN_mod_add(t, t, c->b, c->p, ctx());
  } while (!BN_mod_sqrt(y, t, c->p, ctx()));
  ERR_clear_error();
  if (isk_model_urandom(2)) BN_mod_sub(y, c->p, y, c->p, ctx());
  EC_POINT *pt = point_of(c, x, y);
  BN_free(x);
  BN_free(y);
  BN_free(t);
  return pt;
}

// Point of order 2^twos n^with_n, or NULL. The part of 2 need not be cyclic, so a random point's odd part is
// cleared first and its part of 2 is then doubled down to the order asked for.
static EC_POINT *point_of_order(const curve_t *c, int twos, int with_n) {
  BIGNUM *m = BN_dup(c->order);
  while (!BN_is_odd(m)) BN_rshift1(m, m);
  if (with_n) BN_div(m, NULL, m, c->n, ctx());
  EC_POINT *found = NULL;
  for (int tries = 0; tries < 64 && !found; tries++) {
    EC_POINT *r = random_point(c), *s = point_mul(c, r, m), *two_part;
    EC_POINT_free(r);
    two_part = with_n ? point_mul(c, s, c->n) : EC_POINT_dup(s, c->group);

    // Count the doublings that take the part of 2 to infinity
    int level = 0;
    while (!point_is_zero(c, two_part) && level < 64) {
      EC_POINT_dbl(c->group, two_part, two_part, ctx());
      level++;
    }
    EC_POINT_free(two_part);
    if (level >= twos) {
      for (int i = 0; i < level - twos; i++) EC_POINT_dbl(c->group, s, s, ctx());
      EC_POINT *check = EC_POINT_dup(s, c->group);
      for (int i = 0; i < twos; i++) EC_POINT_dbl(c->group, check, check, ctx());
      if (with_n ? !point_is_zero(c, check) : point_is_zero(c, check) && (twos == 0 || !point_is_zero(c, s)))
        found = EC_POINT_dup(s, c->group);
      EC_POINT_free(check);
    }
    EC_POINT_free(s);
  }
  BN_free(m);
  return found;
}

// Random twist of table entry which, with G of order n; -1 when no twist takes the number of points
int isk_model_order_curve(int which) {
  const order_curve_t *e = &order_curves[which];
  int base = isk_model_curve_named(isk_model_curve_index(e->prime_of));
  if (base < 0) return -1;
  BIGNUM *p = curves[base].p, *order = bn_hex(e->points), *n = bn_hex(e->n), *j = NULL;
  BIGNUM *k = BN_new(), *t = BN_new(), *w = NULL, *a0 = BN_new(), *b0 = BN_new();
  int special = !strcmp(e->j, "1728") ? 1 : !strcmp(e->j, "0") ? 2 : 0;

  // Curve of j: k = j / (1728 - j), a = 3 k, b = 2 k
  if (!special) {
    j = bn_hex(e->j);
    BN_set_word(t, 1728);
    BN_mod_sub(t, t, j, p, ctx());
    BN_mod_inverse(t, t, p, ctx());
    BN_mod_mul(k, j, t, p, ctx());
    BN_set_word(t, 3);
    BN_mod_mul(a0, k, t, p, ctx());
    BN_set_word(t, 2);
    BN_mod_mul(b0, k, t, p, ctx());
  }
  int handle = -1;
  for (int tries = 0; tries < 200 && handle < 0; tries++) {
    BIGNUM *a = BN_new(), *b = BN_new();
    BN_free(w);
    w = rand_nonzero_below(p);

    // Twist by w: a w^2, b w^3, or a = w or b = w for j = 1728 and j = 0, which reaches every twist
    if (special == 1) {
      BN_copy(a, w);
      BN_zero(b);
    } else if (special == 2) {
      BN_zero(a);
      BN_copy(b, w);
    } else {
      BN_mod_sqr(t, w, p, ctx());
      BN_mod_mul(a, a0, t, p, ctx());
      BN_mod_mul(t, t, w, p, ctx());
      BN_mod_mul(b, b0, t, p, ctx());
    }
    curve_t probe = {NULL, p, a, b, NULL, NULL, n, NULL, 0, 0, order};
    probe.group = EC_GROUP_new_curve_GFp(p, a, b, ctx());

    // Keep the twist when N kills two random points; G is a random point times N / n
    int ok = 1;
    EC_POINT *g = NULL;
    for (int i = 0; i < 2 && ok; i++) {
      EC_POINT *r = random_point(&probe), *z = point_mul(&probe, r, order);
      ok = point_is_zero(&probe, z);
      EC_POINT_free(z);
      EC_POINT_free(r);
    }
    BIGNUM *cof = BN_new();
    BN_div(cof, NULL, order, n, ctx());
    while (ok && !g) {
      EC_POINT *r = random_point(&probe);
      g = point_mul(&probe, r, cof);
      if (point_is_zero(&probe, g)) {
        EC_POINT_free(g);
        g = NULL;
      }
      EC_POINT_free(r);
    }
    if (ok) {
      BIGNUM *gx = BN_new(), *gy = BN_new();
      EC_POINT_get_affine_coordinates(probe.group, g, gx, gy, ctx());
      handle = curve_add(BN_dup(p), BN_dup(a), BN_dup(b), gx, gy, BN_dup(n), 0);
      curves[handle].order = BN_dup(order);
    }
    EC_POINT_free(g);
    EC_GROUP_free(probe.group);
    BN_free(cof);
    BN_free(a);
    BN_free(b);
  }
  BN_free(order);
  BN_free(n);
  BN_free(j);
  BN_free(k);
  BN_free(t);
  BN_free(w);
  BN_free(a0);
  BN_free(b0);
  return handle;
}

int isk_model_order_certain(int handle) { return curves[handle].order_certain; }

// Digest value: leftmost min(8 L, bitlen(n)) bits, reduced once mod n
static BIGNUM *digest_value(const curve_t *c, const char *hex) {
  int len;
  unsigned char *b = hex_to_bytes(hex, &len);
  int nbits = BN_num_bits(c->n);
  BIGNUM *e = BN_bin2bn(b, len, NULL);
  if (8 * len > nbits) BN_rshift(e, e, 8 * len - nbits);
  if (BN_cmp(e, c->n) >= 0) BN_sub(e, e, c->n);
  free(b);
  return e;
}

// Keep the first fault as the status and note every fault, because with several the engine may report any
static int fault(int st, int found) {
  fault_mask |= 1u << found;
  return st == ST_OK ? found : st;
}

// Point operand check: length, range, curve equation on the reduced coordinates
static int check_point(const curve_t *c, operand_t *o) {
  if (!o->ok) return fault(ST_OK, ST_RANGE);
  int st = ST_OK;
  if (BN_cmp(o->value[0], c->p) >= 0 || BN_cmp(o->value[1], c->p) >= 0) st = fault(st, ST_RANGE);
  BIGNUM *x = BN_new(), *y = BN_new();
  BN_nnmod(x, o->value[0], c->p, ctx());
  BN_nnmod(y, o->value[1], c->p, ctx());
  if (!on_curve(c, x, y)) st = fault(st, ST_NOT_ON_CURVE);
  BN_free(x);
  BN_free(y);
  return st;
}

static int predict_verify(const curve_t *c, const char *key, const char *sig, const char *digest) {
  operand_t q = parse_operand(key, 2), rs = parse_operand(sig, 2);
  int st = ST_OK;
  if (!rs.ok) st = fault(st, ST_RANGE);
  if (!fits_words(rs.value[0], c->n) || !fits_words(rs.value[1], c->n)) st = fault(st, ST_SIG_INVALID);
  int key_st = check_point(c, &q);
  if (key_st != ST_OK) st = fault(st, key_st);
  const BIGNUM *r = rs.value[0], *s = rs.value[1];
  if (BN_is_zero(r) || BN_is_zero(s) || BN_cmp(r, c->n) >= 0 || BN_cmp(s, c->n) >= 0) st = fault(st, ST_SIG_INVALID);
  if (st == ST_OK) {
    BIGNUM *e = digest_value(c, digest), *w = BN_new(), *u1 = BN_new(), *u2 = BN_new();
    BIGNUM *x = BN_new();
    fermat_inverse(w, rs.value[1], c->n);
    BN_mod_mul(u1, e, w, c->n, ctx());
    BN_mod_mul(u2, rs.value[0], w, c->n, ctx());
    EC_POINT *g = generator(c), *pq = point_of(c, q.value[0], q.value[1]);
    EC_POINT *sum = point_mul2(c, g, u1, pq, u2);
    if (EC_POINT_is_at_infinity(c->group, sum))
      st = ST_SIG_INVALID;
    else {
      EC_POINT_get_affine_coordinates(c->group, sum, x, NULL, ctx());
      BN_mod(x, x, c->n, ctx());
      st = BN_cmp(x, rs.value[0]) ? ST_SIG_INVALID : ST_OK;
    }
    EC_POINT_free(g);
    EC_POINT_free(pq);
    EC_POINT_free(sum);
    BN_free(e);
    BN_free(w);
    BN_free(u1);
    BN_free(u2);
    BN_free(x);
  }
  free_operand(&q);
  free_operand(&rs);
  return st;
}

static int predict_load(const char *hp, const char *hab, const char *hg, const char *hn) {
  operand_t p = parse_operand(hp, 1), ab = parse_operand(hab, 2), g = parse_operand(hg, 2), n = parse_operand(hn, 1);
  int st = ST_OK;
  if (!ab.ok || !g.ok) st = ST_RANGE;
  BIGNUM *P = p.value[0], *N = n.value[0];
  int pbits = BN_num_bits(P), nbits = BN_num_bits(N);
  if (st == ST_OK) {
    if (!BN_is_odd(P) || !BN_is_odd(N) || pbits < 160 || pbits > 521 || nbits < 160 || nbits > pbits + 1)
      st = ST_CTX_PARAM;
    else if (BN_cmp(ab.value[0], P) >= 0 || BN_cmp(ab.value[1], P) >= 0 || BN_cmp(g.value[0], P) >= 0 ||
             BN_cmp(g.value[1], P) >= 0)
      st = ST_CTX_PARAM;
  }
  if (st == ST_OK) {
    BIGNUM *t = BN_new(), *u = BN_new(), *k = BN_new();
    BN_mod_sqr(t, ab.value[0], P, ctx());
    BN_mod_mul(t, t, ab.value[0], P, ctx());
    BN_set_word(k, 4);
    BN_mod_mul(t, t, k, P, ctx());
    BN_mod_sqr(u, ab.value[1], P, ctx());
    BN_set_word(k, 27);
    BN_mod_mul(u, u, k, P, ctx());
    BN_mod_add(t, t, u, P, ctx());
    if (BN_is_zero(t)) st = ST_CTX_PARAM;
    BN_free(t);
    BN_free(u);
    BN_free(k);
  }
  if (st == ST_OK) {
    curve_t probe = {NULL, P, ab.value[0], ab.value[1], NULL, NULL, N, 0};
    if (!on_curve(&probe, g.value[0], g.value[1])) st = ST_CTX_PARAM;
  }
  load_handle = -1;
  if (st == ST_OK)
    load_handle = curve_add(BN_dup(P), BN_dup(ab.value[0]), BN_dup(ab.value[1]), BN_dup(g.value[0]),
                            BN_dup(g.value[1]), BN_dup(N), 0);
  free_operand(&p);
  free_operand(&ab);
  free_operand(&g);
  free_operand(&n);
  return st;
}

static int predict_field(const curve_t *c, int opcode, int flags, const char *h0, const char *h1) {
  const BIGNUM *m = (flags & FLAG_MOD_N) ? c->n : c->p;
  operand_t a = parse_operand(h0, 1), b = parse_operand(h1, 1);
  int two = opcode == OPC_FADD || opcode == OPC_FSUB || opcode == OPC_FMUL;
  int st = ST_OK;
  if (BN_cmp(a.value[0], m) >= 0) st = fault(st, ST_RANGE);
  if (two && BN_cmp(b.value[0], m) >= 0) st = fault(st, ST_RANGE);
  if (opcode == OPC_FEXP && !fits_words(b.value[0], m)) st = fault(st, ST_RANGE);
  if (opcode == OPC_FINV && BN_is_zero(a.value[0])) st = fault(st, ST_RANGE);
  if (st == ST_OK) {
    BIGNUM *r = BN_new();
    switch (opcode) {
      case OPC_FADD: BN_mod_add(r, a.value[0], b.value[0], m, ctx()); break;
      case OPC_FSUB: BN_mod_sub(r, a.value[0], b.value[0], m, ctx()); break;
      case OPC_FMUL: BN_mod_mul(r, a.value[0], b.value[0], m, ctx()); break;
      case OPC_FSQR: BN_mod_sqr(r, a.value[0], m, ctx()); break;
      case OPC_FINV: {
        // Fermat inverse, which is what the engine computes for any modulus
        BIGNUM *e = BN_dup(m);
        BN_sub_word(e, 2);
        BN_mod_exp(r, a.value[0], e, m, ctx());
        BN_free(e);
        break;
      }
      default: BN_mod_exp(r, a.value[0], b.value[0], m, ctx()); break;
    }
    set_string(&result_hex, bn_to_hex(r, bytes_of(m)));
    BN_free(r);
  }
  free_operand(&a);
  free_operand(&b);
  return st;
}

static int predict_point(const curve_t *c, int opcode, const char *h0, const char *h1, const char *h2,
                         const char *h3) {
  operand_t p = parse_operand(h0, 2), k = parse_operand(h1, opcode == OPC_PADD ? 2 : 1);
  operand_t q = parse_operand(h2, 2), t = parse_operand(h3, 1);
  int st = check_point(c, &p);
  int second_st = opcode == OPC_PADD ? check_point(c, &k) : opcode == OPC_PMUL2 ? check_point(c, &q) : ST_OK;
  if (st == ST_OK) st = second_st;
  if ((opcode == OPC_PMUL || opcode == OPC_PMUL2) && BN_cmp(k.value[0], c->n) >= 0) st = fault(st, ST_RANGE);
  if (opcode == OPC_PMUL2 && BN_cmp(t.value[0], c->n) >= 0) st = fault(st, ST_RANGE);
  if (st == ST_OK && opcode != OPC_PCHECK) {
    EC_POINT *pp = point_of(c, p.value[0], p.value[1]), *r = EC_POINT_new(c->group);
    if (opcode == OPC_PADD) {
      EC_POINT *pk = point_of(c, k.value[0], k.value[1]);
      EC_POINT_add(c->group, r, pp, pk, ctx());
      EC_POINT_free(pk);
    } else if (opcode == OPC_PDBL) {
      EC_POINT_dbl(c->group, r, pp, ctx());
    } else if (opcode == OPC_PMUL) {
      EC_POINT_free(r);
      r = point_mul(c, pp, k.value[0]);
    } else {
      EC_POINT *pq = point_of(c, q.value[0], q.value[1]);
      EC_POINT_free(r);
      r = point_mul2(c, pp, k.value[0], pq, t.value[0]);
      EC_POINT_free(pq);
    }
    if (EC_POINT_is_at_infinity(c->group, r))
      st = ST_INFINITY;
    else
      set_string(&result_hex, point_hex(c, r));
    EC_POINT_free(pp);
    EC_POINT_free(r);
  }
  free_operand(&p);
  free_operand(&k);
  free_operand(&q);
  free_operand(&t);
  return st;
}

static int predict_decompress(const curve_t *c, int flags, const char *h0) {
  if (BN_mod_word(c->p, 4) != 3) return ST_CTX_PARAM;
  operand_t x = parse_operand(h0, 1);
  int st = BN_cmp(x.value[0], c->p) >= 0 ? ST_RANGE : ST_OK;
  if (st == ST_OK) {
    BIGNUM *rhs = BN_new(), *y = BN_new(), *e = BN_new(), *chk = BN_new();
    BN_mod_sqr(rhs, x.value[0], c->p, ctx());
    BN_mod_add(rhs, rhs, c->a, c->p, ctx());
    BN_mod_mul(rhs, rhs, x.value[0], c->p, ctx());
    BN_mod_add(rhs, rhs, c->b, c->p, ctx());
    BN_copy(e, c->p);
    BN_add_word(e, 1);
    BN_rshift(e, e, 2);
    BN_mod_exp(y, rhs, e, c->p, ctx());
    BN_mod_sqr(chk, y, c->p, ctx());
    if (BN_cmp(chk, rhs))
      st = ST_NOT_SQUARE;
    else {
      if (!BN_is_zero(y) && (BN_is_odd(y) != !!(flags & FLAG_Y_ODD))) BN_sub(y, c->p, y);
      set_string(&result_hex, concat_hex(bn_to_hex(x.value[0], bytes_of(c->p)), bn_to_hex(y, bytes_of(c->p))));
    }
    BN_free(rhs);
    BN_free(y);
    BN_free(e);
    BN_free(chk);
  }
  free_operand(&x);
  return st;
}

// Predict status and result of one descriptor; handle is the context's curve or -1 when not VALID
int isk_model_predict(int handle, int opcode, int flags, const char *h0, const char *h1, const char *h2,
                      const char *h3) {
  set_string(&result_hex, strdup(""));
  load_handle = -1;
  fault_mask = 0;
  predicted_key = -1;
  int em_st;
  if (predict_em(handle, opcode, flags, h0, h1, h2, h3, &em_st)) return em_st;
  switch (opcode) {
    case OPC_CTX_LOAD: return predict_load(h0, h1, h2, h3);
    case OPC_MODEXP: return predict_modexp(h0, h1, h2);
    case OPC_VERIFY:
    case OPC_KEY_CHECK:
    case OPC_DECOMPRESS:
    case OPC_FADD:
    case OPC_FSUB:
    case OPC_FMUL:
    case OPC_FSQR:
    case OPC_FINV:
    case OPC_FEXP:
    case OPC_PADD:
    case OPC_PDBL:
    case OPC_PCHECK:
    case OPC_PMUL:
    case OPC_PMUL2: break;
    case OPC_SIGN:
    case OPC_ECDH:
    case OPC_KEYGEN:
      if (full_build) break;
      return ST_BAD_OPCODE;
    default: return ST_BAD_OPCODE;
  }
  if (handle < 0 || handle >= curve_total) return ST_CTX_INVALID;
  const curve_t *c = &curves[handle];
  switch (opcode) {
    case OPC_SIGN:
    case OPC_ECDH:
    case OPC_KEYGEN: return predict_keyed(c, opcode, h0);
    case OPC_VERIFY: return predict_verify(c, h0, h1, h2);
    case OPC_KEY_CHECK: {
      operand_t q = parse_operand(h0, 2);
      int st = check_point(c, &q);
      free_operand(&q);
      return st;
    }
    case OPC_DECOMPRESS: return predict_decompress(c, flags, h0);
    case OPC_PADD:
    case OPC_PDBL:
    case OPC_PCHECK:
    case OPC_PMUL:
    case OPC_PMUL2: return predict_point(c, opcode, h0, h1, h2, h3);
    default: return predict_field(c, opcode, flags, h0, h1);
  }
}

const char *isk_model_result(void) { return result_hex ? result_hex : ""; }

// Every status the last prediction allows, one bit per status
int isk_model_allowed(int status) { return (int)(fault_mask | 1u << status); }

int isk_model_load_handle(void) { return load_handle; }

// Test data generation
static void set_operand(int k, char *hex) { set_string(&gen_operand[k], hex); }

const char *isk_model_operand(int k) { return gen_operand[k] ? gen_operand[k] : ""; }

// 1 when the last generator call produced the case it was asked for
int isk_model_gen_hit(void) { return gen_hit; }

static char *pad_hex(char *hex, int extra) {
  char *zeros = (char *)calloc(2 * extra + 1, 1);
  memset(zeros, '0', 2 * extra);
  return concat_hex(zeros, hex);
}

static char *pair_hex(const BIGNUM *x, const BIGNUM *y, int width) {
  return concat_hex(bn_to_hex(x, width), bn_to_hex(y, width));
}

// Operands of one job on a curve of known order, with Q = T + d G for T of order 1, 2 or 4, so that Q has
// order 2, 4, n, 2n or 4n (order code 0 to 4). VERIFY gets a valid signature (GEN_VALID), one whose x(u1 G +
// u2 Q) is below n (GEN_X_BELOW_N, see isk_model_gen_hit), one with a bit of r flipped (GEN_FLIP_SIG) or one
// whose u1 G + u2 Q is at infinity (GEN_INFINITY); KEY_CHECK, ECDH and the
// point commands get Q, DECOMPRESS its x. Returns 0 when the curve has no point of that order.
int isk_model_gen_order(int handle, int opcode, int order_code, int kind) {
  const curve_t *c = &curves[handle];
  static const int two_power[] = {1, 2, 0, 1, 2};
  int twos = two_power[order_code];
  int with_g = order_code >= 2;
  for (int i = 0; i < MAX_OPERANDS; i++) set_operand(i, strdup(""));
  if (!c->order) return 0;

  // T of order 2^twos, d nonzero when G takes part
  BIGNUM *t = BN_new(), *d = BN_new();
  EC_POINT *tp = twos ? point_of_order(c, twos, 0) : EC_POINT_new(c->group);
  if (!tp) {
    BN_free(t);
    BN_free(d);
    return 0;
  }
  if (!twos) EC_POINT_set_to_infinity(c->group, tp);
  BN_zero(d);
  if (with_g) {
    BN_free(d);
    d = rand_nonzero_below(c->n);
  }
  EC_POINT *g = generator(c), *q = point_mul(c, g, d);
  EC_POINT_add(c->group, q, q, tp, ctx());
  BIGNUM *qx = BN_new(), *qy = BN_new();
  EC_POINT_get_affine_coordinates(c->group, q, qx, qy, ctx());
  int pw = bytes_of(c->p), nw = bytes_of(c->n);
  gen_hit = 1;
  set_operand(0, opcode == OPC_DECOMPRESS ? bn_to_hex(qx, pw) : pair_hex(qx, qy, pw));

  if (opcode == OPC_VERIFY) {
    BIGNUM *u1 = BN_new(), *u2 = NULL, *r = BN_new(), *s = BN_new(), *e = BN_new(), *x = BN_new();
    if (kind == GEN_INFINITY) {
      // u2 a multiple of T's order and u1 = -u2 d: the sum is at infinity, and r is any value
      do {
        BN_free(u2);
        u2 = rand_nonzero_below(c->n);
        BN_rshift(u2, u2, twos);
        BN_lshift(u2, u2, twos);
      } while (BN_is_zero(u2));
      BN_mod_mul(u1, u2, d, c->n, ctx());
      BN_mod_sub(u1, c->n, u1, c->n, ctx());
      BN_free(r);
      r = rand_nonzero_below(c->n);
    } else {
      // Random u1 and u2 with the sum off infinity and r nonzero, and for GEN_X_BELOW_N with x below n, so
      // that r is x itself
      for (int tries = 0;; tries++) {
        BN_free(u1);
        BN_free(u2);
        u1 = rand_nonzero_below(c->n);
        u2 = rand_nonzero_below(c->n);
        EC_POINT *sum = point_mul2(c, g, u1, q, u2);
        int usable = !point_is_zero(c, sum);
        if (usable) {
          EC_POINT_get_affine_coordinates(c->group, sum, x, NULL, ctx());
          BN_nnmod(r, x, c->n, ctx());
          usable = !BN_is_zero(r);
          if (kind == GEN_X_BELOW_N && BN_cmp(x, c->n) >= 0 && tries < 4096) usable = 0;
          gen_hit = kind != GEN_X_BELOW_N || BN_cmp(x, c->n) < 0;
        }
        EC_POINT_free(sum);
        if (usable) break;
      }
    }

    // s = r / u2 and e = u1 s, so that e / s = u1 and r / s = u2
    BN_mod_inverse(s, u2, c->n, ctx());
    BN_mod_mul(s, s, r, c->n, ctx());
    BN_mod_mul(e, u1, s, c->n, ctx());
    if (kind == GEN_FLIP_SIG) BN_is_bit_set(r, 1) ? BN_clear_bit(r, 1) : BN_set_bit(r, 1);
    set_operand(1, pair_hex(r, s, nw));

    // Digest of n's byte length whose leftmost bitlen(n) bits hold e
    BN_lshift(e, e, 8 * nw - BN_num_bits(c->n));
    set_operand(2, bn_to_hex(e, nw));
    BN_free(u1);
    BN_free(u2);
    BN_free(r);
    BN_free(s);
    BN_free(e);
    BN_free(x);
  }
  EC_POINT_free(tp);
  EC_POINT_free(g);
  EC_POINT_free(q);
  BN_free(t);
  BN_free(d);
  BN_free(qx);
  BN_free(qy);
  return 1;
}

static void gen_verify(const curve_t *c, int kind, int digest_len) {
  int pw = bytes_of(c->p), nw = bytes_of(c->n);
  unsigned char *digest = (unsigned char *)malloc(digest_len + 1);
  BIGNUM *d = NULL, *k = NULL, *r = BN_new(), *s = BN_new(), *w = BN_new(), *t = BN_new();
  BIGNUM *qx = BN_new(), *qy = BN_new(), *x = BN_new();
  EC_POINT *g = generator(c), *q = NULL, *kg = NULL;
  gen_hit = 1;

  // Draw digest and nonce point
  rng_bytes(digest, digest_len);
  set_operand(2, bytes_to_hex(digest, digest_len));
  BIGNUM *e = digest_value(c, gen_operand[2]);
  for (int tries = 0;; tries++) {
    BN_free(k);
    EC_POINT_free(kg);
    k = rand_nonzero_below(c->n);
    kg = point_mul(c, g, k);
    EC_POINT_get_affine_coordinates(c->group, kg, x, NULL, ctx());
    if (kind != GEN_X_GE_N || BN_cmp(x, c->n) >= 0) break;
    if (tries == 256 || BN_cmp(c->p, c->n) <= 0) {
      gen_hit = 0;
      break;
    }
  }
  BN_nnmod(r, x, c->n, ctx());

  // Choose the key
  if (kind == GEN_INFINITY) {
    // e + r d = 0 mod n puts u1 G + u2 Q at infinity
    d = BN_new();
    BN_mod_inverse(w, r, c->n, ctx());
    BN_mod_mul(d, e, w, c->n, ctx());
    BN_mod_sub(d, c->n, d, c->n, ctx());
  } else if (kind == GEN_P_EQ_Q) {
    // d = e / r makes u1 G equal u2 Q, so the final addition is a doubling
    d = BN_new();
    BN_mod_inverse(w, r, c->n, ctx());
    BN_mod_mul(d, e, w, c->n, ctx());
  } else if (kind == GEN_Q_EQ_G) {
    d = BN_new();
    BN_one(d);
  } else if (kind == GEN_Q_NEG_G) {
    d = BN_dup(c->n);
    BN_sub_word(d, 1);
  } else {
    d = rand_nonzero_below(c->n);
  }
  if (BN_is_zero(d)) BN_one(d);
  q = point_mul(c, g, d);
  EC_POINT_get_affine_coordinates(c->group, q, qx, qy, ctx());

  // Sign: s = (e + r d) / k, or s = 2 e / k for the doubling case
  if (kind == GEN_P_EQ_Q) {
    BN_mod_add(t, e, e, c->n, ctx());
  } else {
    BN_mod_mul(t, r, d, c->n, ctx());
    BN_mod_add(t, t, e, c->n, ctx());
  }
  BN_mod_inverse(w, k, c->n, ctx());
  BN_mod_mul(s, t, w, c->n, ctx());
  if (kind == GEN_INFINITY) {
    BN_free(s);
    s = rand_nonzero_below(c->n);
  }
  if (BN_is_zero(s)) BN_one(s);

  // Apply the fault
  switch (kind) {
    case GEN_R_ZERO: BN_zero(r); break;
    case GEN_S_ZERO: BN_zero(s); break;
    case GEN_R_EQ_N: BN_copy(r, c->n); break;
    case GEN_S_GE_N: BN_add_word(BN_copy(s, c->n), (BN_ULONG)isk_model_urandom(3)); break;
    case GEN_FLIP_SIG: BN_is_bit_set(r, 1) ? BN_clear_bit(r, 1) : BN_set_bit(r, 1); break;
    case GEN_FLIP_DIGEST: {
      int bit = isk_model_urandom(8 * digest_len < BN_num_bits(c->n) ? 8 * digest_len : BN_num_bits(c->n));
      digest[bit / 8] ^= (unsigned char)(0x80 >> (bit % 8));
      set_operand(2, bytes_to_hex(digest, digest_len));
      break;
    }
    case GEN_OFF_CURVE: BN_mod_add(qy, qy, BN_value_one(), c->p, ctx()); break;
    case GEN_Q_RANGE:
      BN_add(qx, qx, c->p);
      pw = 8 * words_of(c->p);
      if (BN_num_bits(qx) > 8 * pw) BN_copy(qx, c->p);
      break;
    case GEN_FORGED_R: {
      // r + 2^(64 words) mod n: a Montgomery-domain value of x in place of x itself
      BN_zero(t);
      BN_set_bit(t, 64 * words_of(c->n));
      BN_mod_add(r, r, t, c->n, ctx());
      break;
    }
    case GEN_WIDE: {
      // A nonzero byte just above n's word count
      BN_zero(t);
      BN_set_bit(t, 64 * words_of(c->n));
      BN_add(r, r, t);
      break;
    }
    case GEN_FORGED_PN: {
      // r + |p - n| mod n: x reduced by the wrong modulus
      BN_sub(t, c->p, c->n);
      BN_set_negative(t, 0);
      if (BN_is_zero(t)) BN_one(t);
      BN_mod_add(r, r, t, c->n, ctx());
      break;
    }
    default: break;
  }
  if (BN_num_bits(r) > 8 * nw || BN_num_bits(s) > 8 * nw) {
    int widest = BN_num_bits(r) > BN_num_bits(s) ? BN_num_bits(r) : BN_num_bits(s);
    nw = (widest + 7) / 8;
  }
  set_operand(0, pair_hex(qx, qy, pw));
  set_operand(1, pair_hex(r, s, nw));
  if (kind == GEN_PADDED) {
    int extra = isk_model_urandom(4);
    int limit = 8 * words_of(c->p) - bytes_of(c->p);
    if (extra > limit) extra = limit;
    set_operand(0, concat_hex(pad_hex(bn_to_hex(qx, pw), extra), pad_hex(bn_to_hex(qy, pw), extra)));
  }
  set_operand(3, strdup(""));
  free(digest);
  BN_free(d);
  BN_free(k);
  BN_free(r);
  BN_free(s);
  BN_free(w);
  BN_free(t);
  BN_free(qx);
  BN_free(qy);
  BN_free(x);
  BN_free(e);
  EC_POINT_free(g);
  EC_POINT_free(q);
  EC_POINT_free(kg);
}

static char *field_value(const BIGNUM *m, int kind) {
  BIGNUM *v;
  if (kind == GEN_ZERO)
    v = BN_new();
  else if (kind == GEN_MAX) {
    v = BN_dup(m);
    BN_sub_word(v, 1);
  } else if (kind == GEN_Q_RANGE)
    v = BN_dup(m);
  else
    v = rand_nonzero_below(m);
  int width = bytes_of(m);
  if (kind == GEN_WIDE) {
    BN_set_bit(v, 64 * words_of(m));
    width = 8 * words_of(m) + 1;
  }
  if (kind == GEN_PADDED) width += isk_model_urandom(9);
  if (kind == GEN_S_ZERO) width = (BN_num_bytes(v) > 0 ? BN_num_bytes(v) : 1);
  char *h = bn_to_hex(v, width);
  BN_free(v);
  return h;
}

static void gen_point_operands(const curve_t *c, int opcode, int kind) {
  EC_POINT *g = generator(c);
  BIGNUM *k1 = rand_nonzero_below(c->n), *k2 = rand_nonzero_below(c->n);
  BIGNUM *x = BN_new(), *y = BN_new();
  int pw = bytes_of(c->p);

  // Draw P and Q as multiples of G
  EC_POINT *p = point_mul(c, g, k1), *q = point_mul(c, g, k2);
  if (kind == GEN_SAME) EC_POINT_copy(q, p);
  if (kind == GEN_NEGATED) {
    EC_POINT_copy(q, p);
    EC_POINT_invert(c->group, q, ctx());
  }
  if (EC_POINT_is_at_infinity(c->group, p)) EC_POINT_copy(p, g);
  if (EC_POINT_is_at_infinity(c->group, q)) EC_POINT_copy(q, g);

  // Mix in the point of order two
  if (c->tx && (kind == GEN_TWO || kind == GEN_PLUS_TWO || kind == GEN_TWO_PLUS)) {
    EC_POINT *two = EC_POINT_new(c->group);
    BN_zero(y);
    EC_POINT_set_affine_coordinates(c->group, two, c->tx, y, ctx());
    if (kind == GEN_PLUS_TWO) EC_POINT_add(c->group, p, p, two, ctx());
    else EC_POINT_copy(p, two);
    if (kind == GEN_TWO_PLUS) EC_POINT_add(c->group, q, q, two, ctx());
    else EC_POINT_copy(q, two);
    EC_POINT_free(two);
  }
  int has_q = opcode == OPC_PADD || opcode == OPC_PMUL2;
  int has_scalar = opcode == OPC_PMUL || opcode == OPC_PMUL2;
  int fault_q = has_q && isk_model_urandom(2);
  char *point_hex_of[2];
  for (int i = 0; i < 2; i++) {
    int faulted = i == fault_q;
    EC_POINT_get_affine_coordinates(c->group, i ? q : p, x, y, ctx());
    int width = pw;
    if (faulted && kind == GEN_OFF_CURVE) BN_mod_add(y, y, BN_value_one(), c->p, ctx());
    if (faulted && kind == GEN_Q_RANGE) {
      // x + p when it fits the word count, else p, which also leaves the point off the curve
      BN_add(x, x, c->p);
      width = 8 * words_of(c->p);
      if (BN_num_bits(x) > 8 * width) BN_copy(x, c->p);
    }
    if (faulted && kind == GEN_WIDE && !has_scalar) {
      BN_set_bit(x, 64 * words_of(c->p));
      width = 8 * words_of(c->p) + 1;
    }
    if (i == 0 && kind == GEN_PADDED) width = pw + isk_model_urandom(8 * words_of(c->p) - pw + 1);
    point_hex_of[i] = pair_hex(x, y, width);
  }
  set_operand(0, point_hex_of[0]);
  char *qhex = point_hex_of[1];

  // Scalars
  BIGNUM *s = rand_nonzero_below(c->n), *t = rand_nonzero_below(c->n);
  int fault_t = opcode == OPC_PMUL2 && isk_model_urandom(2);
  if (kind == GEN_ZERO) BN_zero(s);
  if (kind == GEN_MAX) BN_copy(fault_t ? t : s, c->n);
  if (kind == GEN_WIDE) BN_set_bit(fault_t ? t : s, 64 * words_of(c->n));
  if (kind == GEN_INFINITY) {
    // s P + t Q with Q = P and t = n - s
    BN_sub(t, c->n, s);
    free(qhex);
    qhex = strdup(gen_operand[0]);
  }
  int nw = bytes_of(c->n);
  if (kind == GEN_WIDE) nw = 8 * words_of(c->n) + 1;
  if (opcode == OPC_PADD) {
    set_operand(1, qhex);
    set_operand(2, strdup(""));
    set_operand(3, strdup(""));
  } else if (has_scalar) {
    set_operand(1, bn_to_hex(s, nw));
    set_operand(2, opcode == OPC_PMUL2 ? qhex : strdup(""));
    set_operand(3, opcode == OPC_PMUL2 ? bn_to_hex(t, nw) : strdup(""));
    if (opcode == OPC_PMUL) free(qhex);
  } else {
    free(qhex);
    for (int i = 1; i < MAX_OPERANDS; i++) set_operand(i, strdup(""));
  }
  EC_POINT_free(g);
  EC_POINT_free(p);
  EC_POINT_free(q);
  BN_free(k1);
  BN_free(k2);
  BN_free(x);
  BN_free(y);
  BN_free(s);
  BN_free(t);
}

// Operands for one descriptor on curve handle; read them back with isk_model_operand
void isk_model_gen(int handle, int opcode, int flags, int kind, int digest_len) {
  const curve_t *c = &curves[handle];
  const BIGNUM *m = (flags & FLAG_MOD_N) ? c->n : c->p;
  if (c->form != FORM_W && opcode != OPC_FADD && opcode != OPC_FSUB && opcode != OPC_FMUL && opcode != OPC_FSQR &&
      opcode != OPC_FINV && opcode != OPC_FEXP) {
    gen_em(c, opcode, kind);
    return;
  }
  gen_hit = 1;
  for (int i = 0; i < MAX_OPERANDS; i++) set_operand(i, strdup(""));
  switch (opcode) {
    case OPC_CTX_LOAD:
      set_operand(0, bn_to_hex(c->p, bytes_of(c->p)));
      set_operand(1, pair_hex(c->a, c->b, bytes_of(c->p)));
      set_operand(2, pair_hex(c->gx, c->gy, bytes_of(c->p)));
      set_operand(3, bn_to_hex(c->n, bytes_of(c->n)));
      break;
    case OPC_VERIFY: gen_verify(c, kind, digest_len); break;
    case OPC_SIGN:
    case OPC_ECDH:
    case OPC_KEYGEN: gen_keyed(c, opcode, kind, digest_len); break;
    case OPC_KEY_CHECK:
    case OPC_PADD:
    case OPC_PDBL:
    case OPC_PCHECK:
    case OPC_PMUL:
    case OPC_PMUL2: gen_point_operands(c, opcode, kind); break;
    case OPC_DECOMPRESS: {
      BIGNUM *x = kind == GEN_Q_RANGE ? BN_dup(c->p) : rand_below(c->p);
      int width = bytes_of(c->p);
      if (kind == GEN_WIDE) {
        BN_set_bit(x, 64 * words_of(c->p));
        width = 8 * words_of(c->p) + 1;
      }
      set_operand(0, bn_to_hex(x, width));
      BN_free(x);
      break;
    }
    case OPC_FEXP: {
      // Any exponent that fits m's word count is in range
      set_operand(0, field_value(m, kind == GEN_WIDE ? GEN_VALID : kind));
      BIGNUM *e = rand_below(m);
      int width = bytes_of(m);
      if (kind == GEN_MAX) {
        BN_zero(e);
        BN_set_bit(e, 64 * words_of(m));
        BN_sub_word(e, 1);
        width = 8 * words_of(m);
      }
      if (kind == GEN_WIDE) {
        BN_set_bit(e, 64 * words_of(m));
        width = 8 * words_of(m) + 1;
      }
      if (kind == GEN_PADDED) width += isk_model_urandom(9);
      set_operand(1, bn_to_hex(e, width));
      BN_free(e);
      break;
    }
    default:
      set_operand(0, field_value(m, kind));
      set_operand(1, field_value(m, kind == GEN_Q_RANGE ? GEN_VALID : kind));
      break;
  }
}

// MODEXP: the engine keeps the low 512 bytes of an operand, and a nonzero byte above them is RANGE
#define MODEXP_BYTES 512

static BIGNUM *modexp_operand(const char *hex, int *wide) {
  int len;
  unsigned char *b = hex_to_bytes(hex, &len);
  int keep = len < MODEXP_BYTES ? len : MODEXP_BYTES;
  for (int i = 0; i < len - keep; i++)
    if (b[i]) *wide = 1;
  BIGNUM *v = BN_bin2bn(b + len - keep, keep, NULL);
  free(b);
  return v;
}

static int predict_modexp(const char *hm, const char *hb, const char *he) {
  int wide = 0;
  BIGNUM *m = modexp_operand(hm, &wide);
  BIGNUM *b = modexp_operand(hb, &wide);
  BIGNUM *e = modexp_operand(he, &wide);
  int st = ST_OK;
  if (wide)
    st = ST_RANGE;
  else if (!BN_is_odd(m) || BN_cmp(m, BN_value_one()) <= 0)
    st = ST_MODULUS;
  else if (BN_cmp(b, m) >= 0)
    st = ST_RANGE;
  if (st == ST_OK) {
    // Both OpenSSL paths must agree; build F's result comes from the constant-time one
    BIGNUM *plain = BN_new();
    BIGNUM *fixed = BN_new();
    BN_mod_exp(plain, b, e, m, ctx());
    BN_mod_exp_mont_consttime(fixed, b, e, m, ctx(), NULL);
    if (BN_cmp(plain, fixed)) {
      fprintf(stderr, "model: BN_mod_exp and BN_mod_exp_mont_consttime disagree for m %s\n", hm);
      abort();
    }
    set_string(&result_hex, bn_to_hex(full_build ? fixed : plain, bytes_of(m)));
    BN_free(plain);
    BN_free(fixed);
  }
  BN_free(m);
  BN_free(b);
  BN_free(e);
  return st;
}

// Random value of exactly bits bits, or zero for no bits
static BIGNUM *rand_bits(int bits) {
  BIGNUM *v = BN_new();
  if (bits <= 0) return v;
  int len = (bits + 7) / 8;
  unsigned char *buf = (unsigned char *)malloc(len);
  rng_bytes(buf, len);
  BN_bin2bn(buf, len, v);
  free(buf);
  BN_mask_bits(v, bits);
  BN_set_bit(v, bits - 1);
  return v;
}

// MODEXP operands m, b and e; read them back with isk_model_operand. m takes m_bits bits and b m's byte
// length, e takes e_bits bits in ceil(e_bits / 8) bytes.
void isk_model_gen_modexp(int m_bits, int m_kind, int b_kind, int e_bits, int e_kind) {
  BIGNUM *m;
  for (int i = 0; i < MAX_OPERANDS; i++) set_operand(i, strdup(""));
  switch (m_kind) {
    case MODEXP_M_EVEN:
      m = rand_bits(m_bits < 2 ? 2 : m_bits);
      BN_clear_bit(m, 0);
      break;
    case MODEXP_M_ONE:
      m = BN_new();
      BN_one(m);
      break;
    case MODEXP_M_ZERO: m = BN_new(); break;
    case MODEXP_M_ONES:
      m = BN_new();
      BN_set_bit(m, m_bits);
      BN_sub_word(m, 1);
      break;
    default:
      m = rand_bits(m_bits < 2 ? 2 : m_bits);
      BN_set_bit(m, 0);
      break;
  }
  int width = bytes_of(m) ? bytes_of(m) : 1;
  BIGNUM *b;
  if (BN_cmp(m, BN_value_one()) <= 0) {
    b = BN_new();
    BN_set_word(b, b_kind == MODEXP_B_ZERO ? 0 : isk_model_urandom(256));
  } else {
    switch (b_kind) {
      case MODEXP_B_ZERO: b = BN_new(); break;
      case MODEXP_B_ONE:
        b = BN_new();
        BN_one(b);
        break;
      case MODEXP_B_M_MINUS_1:
        b = BN_dup(m);
        BN_sub_word(b, 1);
        break;
      case MODEXP_B_M: b = BN_dup(m); break;
      case MODEXP_B_ABOVE_M: {
        // Any value of m's byte length from m up
        BIGNUM *room = BN_new();
        BN_set_bit(room, 8 * width);
        BN_sub(room, room, m);
        b = rand_below(room);
        BN_add(b, b, m);
        BN_free(room);
        break;
      }
      default: b = rand_below(m); break;
    }
  }
  BIGNUM *e;
  switch (e_kind) {
    case MODEXP_E_ZERO:
    case MODEXP_E_EMPTY: e = BN_new(); break;
    case MODEXP_E_ONE:
    case MODEXP_E_TWO:
      e = BN_new();
      BN_set_word(e, e_kind == MODEXP_E_ONE ? 1 : 2);
      break;
    case MODEXP_E_ONES:
      e = BN_new();
      BN_set_bit(e, e_bits);
      BN_sub_word(e, 1);
      break;
    default: e = rand_bits(e_bits); break;
  }
  int e_width = e_kind == MODEXP_E_EMPTY ? 0 : (e_bits + 7) / 8;
  if (e_kind != MODEXP_E_EMPTY && e_width < bytes_of(e)) e_width = bytes_of(e);
  if (e_kind == MODEXP_E_ZERO && e_width == 0) e_width = 1;
  set_operand(0, bn_to_hex(m, width));
  set_operand(1, bn_to_hex(b, width));
  set_operand(2, bn_to_hex(e, e_width));
  BN_free(m);
  BN_free(b);
  BN_free(e);
}

// Build F: key store, entropy stream and the checks of SIGN, ECDH and KEYGEN
void isk_model_set_full(int full) { full_build = full; }

int isk_model_full(void) { return full_build; }

// Key records: one per key ever written, so that a job keeps the key it was predicted with
typedef struct {
  BIGNUM *d;
  BIGNUM *qx, *qy;
  int q_handle;
  int keygen;
} key_record_t;

static key_record_t *key_records;
static int key_record_total, key_record_room;
static int key_slot[32] = {-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1,
                           -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1};
static char *message;
static char *secret_hex;
static long match_offset = -1;
static int redraw_seen;

static int key_record_new(void) {
  if (key_record_total == key_record_room) {
    key_record_room = key_record_room ? 2 * key_record_room : 256;
    key_records = (key_record_t *)realloc(key_records, key_record_room * sizeof *key_records);
  }
  key_record_t *k = &key_records[key_record_total];
  memset(k, 0, sizeof *k);
  k->q_handle = -1;
  return key_record_total++;
}

static void say(const char *fmt, const char *detail) {
  char buf[512];
  snprintf(buf, sizeof buf, fmt, detail);
  set_string(&message, strdup(buf));
}

const char *isk_model_message(void) { return message ? message : ""; }

// Write slot from an s_key message: hex holds the key words, most significant first
int isk_model_key_set(int slot, const char *hex) {
  int id = key_record_new();
  int len;
  unsigned char *b = hex_to_bytes(hex, &len);
  key_records[id].d = BN_bin2bn(b, len, NULL);
  free(b);
  key_slot[slot & 31] = id;
  return id;
}

// Zeroize and reset
void isk_model_key_clear(void) {
  for (int i = 0; i < 32; i++) key_slot[i] = -1;
}

int isk_model_key_id(int slot) { return key_slot[slot & 31]; }

// Point a slot at an existing record, for a KEYGEN whose key survived a zeroize
void isk_model_key_assign(int slot, int id) { key_slot[slot & 31] = id; }

int isk_model_key_valid_mask(void) {
  unsigned mask = 0;
  for (int i = 0; i < 32; i++)
    if (key_slot[i] >= 0) mask |= 1u << i;
  return (int)mask;
}

// Key of a record as 9 words, most significant first, or "" when the model does not know it
const char *isk_model_key_hex(int id) {
  if (id < 0 || id >= key_record_total || !key_records[id].d) return "";
  set_string(&secret_hex, bn_to_hex(key_records[id].d, 72));
  return secret_hex;
}

// Slot for the next isk_model_predict of a keyed opcode
void isk_model_set_slot(int slot) { predict_slot = slot; }

int isk_model_predicted_key(void) { return predicted_key; }

// Key for a test: 0 random, 1 one, 2 n - 1, 3 zero, 4 n, 5 a word above n's words, 6 random padded to 9 words
const char *isk_model_gen_key(int handle, int kind) {
  const curve_t *c = &curves[handle];
  int words = words_of(c->n);
  BIGNUM *d = kind == 0 || kind >= 5 ? rand_nonzero_below(c->n) : BN_new();
  if (kind == 1) BN_one(d);
  if (kind == 2) {
    BN_copy(d, c->n);
    BN_sub_word(d, 1);
  }
  if (kind == 4) BN_copy(d, c->n);
  if (kind == 5 && words < 9) {
    BN_set_bit(d, 64 * words + isk_model_urandom(64));
    words++;
  } else if (kind == 5) {
    // n fills nine words, so set a bit between bitlen(n) and the top of the ninth word
    BN_set_bit(d, BN_num_bits(c->n) + isk_model_urandom(576 - BN_num_bits(c->n)));
  }
  if (kind == 6) words = 9;
  set_string(&secret_hex, bn_to_hex(d, 8 * words));
  BN_free(d);
  return secret_hex;
}

// Entropy: the DRBG the s_rng driver draws from, and the words in the order the engine took them
static uint64_t drbg_state = 0x0123456789abcdefull;
static uint64_t *arrived;
static long arrived_total, arrived_room;

void isk_model_rng_seed(long long seed) { drbg_state = (uint64_t)seed * 0x9e3779b97f4a7c15ull ^ 0xd1b54a32d192ed03ull; }

long long isk_model_rng_draw(void) {
  uint64_t z = (drbg_state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 33)) * 0xff51afd7ed558ccdull;
  z = (z ^ (z >> 33)) * 0xc4ceb9fe1a85ec53ull;
  return (long long)(z ^ (z >> 33));
}

void isk_model_rng_arrive(long long word) {
  if (arrived_total == arrived_room) {
    arrived_room = arrived_room ? 2 * arrived_room : 4096;
    arrived = (uint64_t *)realloc(arrived, arrived_room * sizeof *arrived);
  }
  arrived[arrived_total++] = (uint64_t)word;
}

long long isk_model_rng_count(void) { return arrived_total; }

long long isk_model_rng_word(long long offset) {
  return offset >= 0 && offset < arrived_total ? (long long)arrived[offset] : 0;
}

// Words one draw takes: bitlen(m) + 64 bits, least significant word first
static int draw_words(const BIGNUM *m) { return (BN_num_bits(m) + 64 + 63) / 64; }

int isk_model_draw_words(int handle, int of_n) {
  return draw_words(of_n ? curves[handle].n : curves[handle].p);
}

// Value of a draw starting at arrival offset, reduced mod m, or NULL past the arrived words
static BIGNUM *draw_at(const BIGNUM *m, long offset) {
  int words = draw_words(m);
  if (offset < 0 || offset + words > arrived_total) return NULL;
  int len = 8 * words;
  unsigned char *b = (unsigned char *)malloc(len);
  for (int i = 0; i < words; i++)
    for (int j = 0; j < 8; j++) b[len - 1 - 8 * i - j] = (unsigned char)(arrived[offset + i] >> (8 * j));
  BIGNUM *v = BN_bin2bn(b, len, NULL);
  free(b);
  BN_mask_bits(v, BN_num_bits(m) + 64);
  BN_mod(v, v, m, ctx());
  return v;
}

// Words of a draw that reduces to zero mod m, most significant first
const char *isk_model_zero_draw(int handle, int of_n) {
  const BIGNUM *m = of_n ? curves[handle].n : curves[handle].p;
  BIGNUM *v = BN_dup(m);
  BN_lshift(v, v, 63);
  set_string(&secret_hex, bn_to_hex(v, 8 * draw_words(m)));
  BN_free(v);
  return secret_hex;
}

long long isk_model_match_offset(void) { return match_offset; }

int isk_model_redraw(void) { return redraw_seen; }

// Public key of a record on curve c, or NULL when neither d nor a matching Q is known
static EC_POINT *public_key(const curve_t *c, const key_record_t *k) {
  if (k->d) {
    EC_POINT *g = generator(c), *q = point_mul(c, g, k->d);
    EC_POINT_free(g);
    return q;
  }
  if (k->qx && k->q_handle >= 0 && isk_model_curve_same(k->q_handle, (int)(c - curves)))
    return point_of(c, k->qx, k->qy);
  return NULL;
}

// Group with the curve's order, for ECDSA_do_verify
static EC_GROUP *ordered_group(const curve_t *c) {
  EC_GROUP *g = EC_GROUP_new_curve_GFp(c->p, c->a, c->b, ctx());
  EC_POINT *gen = point_of(c, c->gx, c->gy);
  BIGNUM *one = BN_new();
  BN_one(one);
  EC_GROUP_set_generator(g, gen, c->n, one);
  EC_POINT_free(gen);
  BN_free(one);
  return g;
}

// Peer keys of generated ECDH operands, by operand string
#define PEER_ROOM 4096
static char *peer_hex[PEER_ROOM];
static BIGNUM *peer_scalar[PEER_ROOM];
static int peer_next;

static void peer_add(const char *hex, const BIGNUM *u) {
  free(peer_hex[peer_next]);
  BN_free(peer_scalar[peer_next]);
  peer_hex[peer_next] = strdup(hex);
  peer_scalar[peer_next] = BN_dup(u);
  peer_next = (peer_next + 1) % PEER_ROOM;
}

static const BIGNUM *peer_find(const char *hex) {
  for (int i = 0; i < PEER_ROOM; i++)
    if (peer_hex[i] && !strcmp(peer_hex[i], hex)) return peer_scalar[i];
  return NULL;
}

// Status of a keyed job: operand checks, then the slot
static int predict_keyed(const curve_t *c, int opcode, const char *h0) {
  int st = ST_OK;
  predicted_key = -1;
  if (opcode == OPC_ECDH) {
    operand_t q = parse_operand(h0, 2);
    st = check_point(c, &q);

    // Without the order record, a peer with n Q not at infinity is SUBGROUP, whatever the slot holds
    if (st == ST_OK && !c->order_certain) {
      EC_POINT *pq = point_of(c, q.value[0], q.value[1]), *nq = point_mul(c, pq, c->n);
      if (!EC_POINT_is_at_infinity(c->group, nq)) st = fault(st, ST_SUBGROUP);
      EC_POINT_free(pq);
      EC_POINT_free(nq);
    }
    free_operand(&q);
  }
  if (opcode == OPC_KEYGEN) {
    if (st == ST_OK) {
      predicted_key = key_record_new();
      key_records[predicted_key].keygen = 1;
      key_slot[predict_slot & 31] = predicted_key;
    }
    return st;
  }
  int id = key_slot[predict_slot & 31];
  if (id < 0) return fault(st, ST_KEY_EMPTY);
  predicted_key = id;
  const BIGNUM *d = key_records[id].d;
  if (d && (BN_is_zero(d) || BN_cmp(d, c->n) >= 0)) return fault(st, ST_KEY_INVALID);
  if (st == ST_OK && opcode == OPC_ECDH && d) {
    operand_t q = parse_operand(h0, 2);
    EC_POINT *pq = point_of(c, q.value[0], q.value[1]), *s = point_mul(c, pq, d);
    if (EC_POINT_is_at_infinity(c->group, s)) st = ST_INFINITY;
    EC_POINT_free(pq);
    EC_POINT_free(s);
    free_operand(&q);
  }
  return st;
}

// Operands of keyed jobs: a digest, or a peer key Q = u G with u kept for the check
static void gen_keyed(const curve_t *c, int opcode, int kind, int digest_len) {
  if (opcode == OPC_SIGN) {
    unsigned char *digest = (unsigned char *)malloc(digest_len + 1);
    rng_bytes(digest, digest_len);
    set_operand(0, bytes_to_hex(digest, digest_len));
    free(digest);
  }
  if (opcode != OPC_ECDH) return;
  BIGNUM *u = rand_nonzero_below(c->n), *x = BN_new(), *y = BN_new();
  EC_POINT *g = generator(c), *q = point_mul(c, g, u);
  EC_POINT_get_affine_coordinates(c->group, q, x, y, ctx());
  int width = bytes_of(c->p);
  if (kind == GEN_OFF_CURVE) BN_mod_add(y, y, BN_value_one(), c->p, ctx());
  if (kind == GEN_Q_RANGE) {
    BN_add(x, x, c->p);
    width = 8 * words_of(c->p);
    if (BN_num_bits(x) > 8 * width) BN_copy(x, c->p);
  }
  if (kind == GEN_WIDE) {
    BN_set_bit(x, 64 * words_of(c->p));
    width = 8 * words_of(c->p) + 1;
  }
  if (kind == GEN_PADDED) width = bytes_of(c->p) + isk_model_urandom(8 * words_of(c->p) - bytes_of(c->p) + 1);
  set_operand(0, pair_hex(x, y, width));
  peer_add(gen_operand[0], u);
  BN_free(u);
  BN_free(x);
  BN_free(y);
  EC_POINT_free(g);
  EC_POINT_free(q);
}

// Search arrival offsets lo..hi for the draw whose multiple of G has x equal to want mod n (r) or
// equal to want itself (KEYGEN's Qx); a zero draw on the way is a redraw
static BIGNUM *find_draw(const curve_t *c, long lo, long hi, const BIGNUM *want, int reduce_x) {
  EC_POINT *g = generator(c);
  BIGNUM *x = BN_new();
  BIGNUM *found = NULL;
  redraw_seen = 0;
  match_offset = -1;
  for (long o = lo < 0 ? 0 : lo; o <= hi && !found; o++) {
    BIGNUM *k = draw_at(c->n, o);
    if (!k) break;
    if (BN_is_zero(k)) {
      redraw_seen = 1;
      BN_free(k);
      continue;
    }
    EC_POINT *kg = point_mul(c, g, k);
    EC_POINT_get_affine_coordinates(c->group, kg, x, NULL, ctx());
    if (reduce_x) BN_nnmod(x, x, c->n, ctx());
    if (!BN_cmp(x, want)) {
      found = k;
      match_offset = o;
    } else
      BN_free(k);
    EC_POINT_free(kg);
  }
  BN_free(x);
  EC_POINT_free(g);
  return found;
}

// SIGN result r || s: verified by ECDSA_do_verify, and recomputed from the entropy when lo >= 0. When n is
// not prime, r || s is no signature, so it must be recomputed: r = x(k G) mod n and s = k^(n - 2) (e + r d).
int isk_model_check_sign(int handle, int key, const char *digest, const char *result, long long lo,
                         long long hi) {
  const curve_t *c = &curves[handle];
  const key_record_t *k = &key_records[key];
  operand_t rs = parse_operand(result, 2);
  int composite = BN_check_prime(c->n, ctx(), NULL) != 1;
  int bad = 0;
  match_offset = -1;
  redraw_seen = 0;
  set_string(&message, strdup(""));
  const BIGNUM *r = rs.value[0], *s = rs.value[1];
  EC_POINT *pub = public_key(c, k);
  if (BN_is_zero(r) || BN_is_zero(s) || BN_cmp(r, c->n) >= 0 || BN_cmp(s, c->n) >= 0) {
    say("r or s out of 1 to n - 1: %s", result);
    bad = 1;
  } else if (!pub) {
    say("%s", "no public key known for the slot");
    bad = 1;
  } else if (composite && (lo < 0 || !k->d)) {
    say("%s", "n is not prime, and the entropy offsets or the key to recompute r || s are not known");
    bad = 1;
  } else if (!composite) {
    EC_GROUP *g = ordered_group(c);
    EC_KEY *ek = EC_KEY_new();
    EC_KEY_set_group(ek, g);
    BIGNUM *x = BN_new(), *y = BN_new();
    EC_POINT_get_affine_coordinates(c->group, pub, x, y, ctx());
    EC_POINT *pg = EC_POINT_new(g);
    EC_POINT_set_affine_coordinates(g, pg, x, y, ctx());
    EC_KEY_set_public_key(ek, pg);
    ECDSA_SIG *es = ECDSA_SIG_new();
    ECDSA_SIG_set0(es, BN_dup(r), BN_dup(s));
    int len;
    unsigned char *dg = hex_to_bytes(digest, &len);
    if (ECDSA_do_verify(dg, len, es, ek) != 1) {
      say("ECDSA_do_verify rejects r || s %s", result);
      bad = 1;
    }
    free(dg);
    ECDSA_SIG_free(es);
    EC_POINT_free(pg);
    EC_KEY_free(ek);
    EC_GROUP_free(g);
    BN_free(x);
    BN_free(y);
  }
  if (!bad && lo >= 0) {
    BIGNUM *nonce = find_draw(c, (long)lo, (long)hi, r, 1);
    if (!nonce) {
      char range[64];
      snprintf(range, sizeof range, "%lld to %lld", lo, hi);
      say("no nonce drawn at entropy offsets %s gives r", range);
      bad = 1;
    } else if (k->d) {
      BIGNUM *e = digest_value(c, digest), *t = BN_new(), *w = BN_new();
      BN_mod_mul(t, r, k->d, c->n, ctx());
      BN_mod_add(t, t, e, c->n, ctx());
      fermat_inverse(w, nonce, c->n);
      BN_mod_mul(t, t, w, c->n, ctx());
      if (BN_cmp(t, s)) {
        say("s differs from k^(n - 2) (e + r d) for the drawn nonce: %s", result);
        bad = 1;
      }
      BN_free(e);
      BN_free(t);
      BN_free(w);
    }
    BN_free(nonce);
  }
  EC_POINT_free(pub);
  free_operand(&rs);
  return bad;
}

// ECDH result: x of u D, from the peer's scalar u and the slot's public key D
int isk_model_check_ecdh(int handle, int key, const char *peer, const char *result) {
  const curve_t *c = &curves[handle];
  const key_record_t *k = &key_records[key];
  const BIGNUM *u = peer_find(peer);
  EC_POINT *pub = public_key(c, k), *shared = NULL;
  int bad = 0;
  set_string(&message, strdup(""));
  if (u && pub)
    shared = point_mul(c, pub, u);
  else if (k->d) {
    operand_t q = parse_operand(peer, 2);
    EC_POINT *pq = point_of(c, q.value[0], q.value[1]);
    shared = point_mul(c, pq, k->d);
    EC_POINT_free(pq);
    free_operand(&q);
  }
  if (!shared) {
    say("%s", "neither the peer scalar nor the slot key is known");
    bad = 1;
  } else if (EC_POINT_is_at_infinity(c->group, shared)) {
    say("%s", "shared point at infinity, expected INFINITY");
    bad = 1;
  } else {
    BIGNUM *x = BN_new();
    EC_POINT_get_affine_coordinates(c->group, shared, x, NULL, ctx());
    char *want = bn_to_hex(x, bytes_of(c->p));
    if (strcmp(want, result)) {
      char buf[400];
      snprintf(buf, sizeof buf, "shared x %.140s, expected %.140s", result, want);
      set_string(&message, strdup(buf));
      bad = 1;
    }
    free(want);
    BN_free(x);
  }
  EC_POINT_free(pub);
  EC_POINT_free(shared);
  return bad;
}

// KEYGEN result Qx || Qy: on the curve, and Q = d G for d drawn from the entropy when lo >= 0
int isk_model_check_keygen(int handle, int key, const char *result, long long lo, long long hi) {
  const curve_t *c = &curves[handle];
  key_record_t *k = &key_records[key];
  operand_t q = parse_operand(result, 2);
  int bad = 0;
  match_offset = -1;
  redraw_seen = 0;
  set_string(&message, strdup(""));
  if (BN_cmp(q.value[0], c->p) >= 0 || BN_cmp(q.value[1], c->p) >= 0 || !on_curve(c, q.value[0], q.value[1])) {
    say("Q %s is not a point of the curve", result);
    bad = 1;
  }
  if (!bad) {
    BN_free(k->qx);
    BN_free(k->qy);
    k->qx = BN_dup(q.value[0]);
    k->qy = BN_dup(q.value[1]);
    k->q_handle = handle;
  }
  if (!bad && lo >= 0) {
    BIGNUM *d = find_draw(c, (long)lo, (long)hi, q.value[0], 0);
    EC_POINT *g = generator(c), *dg = d ? point_mul(c, g, d) : NULL;
    BIGNUM *y = BN_new();
    if (dg) EC_POINT_get_affine_coordinates(c->group, dg, NULL, y, ctx());
    if (!d || BN_cmp(y, q.value[1])) {
      char range[64];
      snprintf(range, sizeof range, "%lld to %lld", lo, hi);
      say("no key drawn at entropy offsets %s gives Q", range);
      bad = 1;
      BN_free(d);
    } else {
      BN_free(k->d);
      k->d = d;
    }
    BN_free(y);
    EC_POINT_free(g);
    EC_POINT_free(dg);
  }
  free_operand(&q);
  return bad;
}

// Directed build F cases: curves with a chosen generator or a point of order two at the origin, draws of
// chosen values, and digests that make s zero
static BIGNUM *bn_of_hex(const char *hex) {
  int len;
  unsigned char *b = hex_to_bytes(hex, &len);
  BIGNUM *v = BN_bin2bn(b, len, NULL);
  free(b);
  return v;
}

// Copy of curve handle with G moved to the point of x-coordinate gx and even y, or -1 when x^3 + a x + b has
// no square root mod p
int isk_model_curve_moved(int handle, const char *gx_hex) {
  const curve_t *c = &curves[handle];
  BIGNUM *gx = bn_of_hex(gx_hex), *gy = BN_new(), *t = BN_new();
  BN_nnmod(gx, gx, c->p, ctx());
  BN_mod_sqr(t, gx, c->p, ctx());
  BN_mod_add(t, t, c->a, c->p, ctx());
  BN_mod_mul(t, t, gx, c->p, ctx());
  BN_mod_add(t, t, c->b, c->p, ctx());
  int ok = BN_mod_sqrt(gy, t, c->p, ctx()) != NULL;
  ERR_clear_error();
  BN_free(t);
  if (ok && BN_is_odd(gy)) BN_sub(gy, c->p, gy);
  if (!ok || !on_curve(c, gx, gy)) {
    BN_free(gx);
    BN_free(gy);
    return -1;
  }
  return curve_add(BN_dup(c->p), BN_dup(c->a), BN_dup(c->b), gx, gy, BN_dup(c->n), 0);
}

// Curve y^2 = x^3 + a x over the prime of named curve idx with a random and nonzero, so that T = (0, 0) has
// order two; G is random and n an odd number of p's length
int isk_model_curve_b_zero(int idx) {
  int base = isk_model_curve_named(idx);
  if (base < 0) return -1;
  BIGNUM *p = BN_dup(curves[base].p), *a = rand_nonzero_below(p), *b = BN_new(), *gx = NULL, *gy = BN_new();
  BIGNUM *t = BN_new();
  BN_zero(b);

  // Draw G until x^3 + a x has a root
  do {
    BN_free(gx);
    gx = rand_nonzero_below(p);
    BN_mod_sqr(t, gx, p, ctx());
    BN_mod_add(t, t, a, p, ctx());
    BN_mod_mul(t, t, gx, p, ctx());
  } while (BN_is_zero(t) || !BN_mod_sqrt(gy, t, p, ctx()));
  ERR_clear_error();
  BN_free(t);

  BIGNUM *n = rand_below(p);
  BN_set_bit(n, BN_num_bits(p) - 1);
  BN_set_bit(n, 0);
  int handle = curve_add(p, a, b, gx, gy, n, 0);
  curves[handle].tx = BN_new();
  BN_zero(curves[handle].tx);
  return handle;
}

// Random scalar in 2 to n - 2 of the given parity, as n's words, most significant first
const char *isk_model_scalar_parity(int handle, int odd) {
  const curve_t *c = &curves[handle];
  BIGNUM *top = BN_dup(c->n), *v = NULL;
  BN_sub_word(top, 1);
  do {
    BN_free(v);
    v = rand_nonzero_below(c->n);
  } while (BN_is_odd(v) != (odd != 0) || BN_is_one(v) || BN_cmp(v, top) >= 0);
  set_string(&secret_hex, bn_to_hex(v, 8 * words_of(c->n)));
  BN_free(top);
  BN_free(v);
  return secret_hex;
}

// Words of a draw that reduces to value mod m, most significant first
const char *isk_model_value_draw(int handle, int of_n, const char *value_hex) {
  const BIGNUM *m = of_n ? curves[handle].n : curves[handle].p;
  BIGNUM *v = bn_of_hex(value_hex);
  BN_nnmod(v, v, m, ctx());
  set_string(&secret_hex, bn_to_hex(v, 8 * draw_words(m)));
  BN_free(v);
  return secret_hex;
}

// Digest of n's byte length whose value is e = -r d mod n for r = x(k G) mod n, so that k^-1 (e + r d) is zero
static char *zero_s_hex;

const char *isk_model_zero_s_digest(int handle, const char *key_hex, const char *nonce_hex) {
  const curve_t *c = &curves[handle];
  BIGNUM *d = bn_of_hex(key_hex), *k = bn_of_hex(nonce_hex), *r = BN_new(), *e = BN_new(), *zero = BN_new();
  EC_POINT *g = generator(c), *kg = point_mul(c, g, k);
  EC_POINT_get_affine_coordinates(c->group, kg, r, NULL, ctx());
  BN_nnmod(r, r, c->n, ctx());
  BN_mod_mul(e, r, d, c->n, ctx());
  BN_zero(zero);
  BN_mod_sub(e, zero, e, c->n, ctx());

  // Place e in the leftmost bitlen(n) bits
  BN_lshift(e, e, 8 * bytes_of(c->n) - BN_num_bits(c->n));
  set_string(&zero_s_hex, bn_to_hex(e, bytes_of(c->n)));
  BN_free(d);
  BN_free(k);
  BN_free(r);
  BN_free(e);
  BN_free(zero);
  EC_POINT_free(g);
  EC_POINT_free(kg);
  return zero_s_hex;
}

// x(k G) mod n, the r that a nonce k gives, as n's bytes
const char *isk_model_nonce_r(int handle, const char *nonce_hex) {
  const curve_t *c = &curves[handle];
  BIGNUM *k = bn_of_hex(nonce_hex), *r = BN_new();
  EC_POINT *g = generator(c), *kg = point_mul(c, g, k);
  if (EC_POINT_is_at_infinity(c->group, kg))
    BN_zero(r);
  else
    EC_POINT_get_affine_coordinates(c->group, kg, r, NULL, ctx());
  BN_nnmod(r, r, c->n, ctx());
  set_string(&zero_s_hex, bn_to_hex(r, bytes_of(c->n)));
  BN_free(k);
  BN_free(r);
  EC_POINT_free(g);
  EC_POINT_free(kg);
  return zero_s_hex;
}

// Curve whose n is not prime
static BIGNUM *isqrt(const BIGNUM *m) {
  BIGNUM *x = BN_new(), *y = BN_new(), *q = BN_new();
  BN_zero(x);
  BN_set_bit(x, (BN_num_bits(m) + 1) / 2);

  // Newton steps from above until they stop falling
  for (;;) {
    BN_div(q, NULL, m, x, ctx());
    BN_add(y, x, q);
    BN_rshift1(y, y);
    if (BN_cmp(y, x) >= 0) break;
    BN_copy(x, y);
  }
  BN_free(y);
  BN_free(q);
  return x;
}

// Primes below 2^23 that divide n, at most max of them, with the rest left in rest; -1 when a square of one
// divides n
#define SMALL_FACTOR_LIMIT (1ul << 23)

static int small_factors(const BIGNUM *n, BN_ULONG *found, int max, BIGNUM *rest) {
  int count = 0;
  BN_copy(rest, n);
  for (BN_ULONG q = 3; q < SMALL_FACTOR_LIMIT && count < max; q += 2) {
    if (BN_mod_word(rest, q)) continue;
    BN_div_word(rest, q);
    if (!BN_mod_word(rest, q)) return -1;
    found[count++] = q;
  }
  return count;
}

// Check that order P is at infinity and that (order / q) P is not, for every prime factor q
static int order_exactly(const curve_t *c, const EC_POINT *pt, const BIGNUM *order, const BN_ULONG *found, int count,
                         const BIGNUM *rest) {
  EC_POINT *t = point_mul(c, pt, order);
  int ok = point_is_zero(c, t);
  EC_POINT_free(t);
  BIGNUM *m = BN_new();
  for (int i = 0; i <= count && ok; i++) {
    BN_copy(m, order);
    if (i < count)
      BN_div_word(m, found[i]);
    else
      BN_div(m, NULL, m, rest, ctx());
    t = point_mul(c, pt, m);
    ok = !point_is_zero(c, t);
    EC_POINT_free(t);
  }
  BN_free(m);
  return ok;
}

// y^2 = x^3 + b over the prime of secp160k1. Its six twists have p + 1 - t' points for t' = +-t and
// +-(t +- 3v) / 2, where t = p + 1 - n0 and 4p = t^2 + 3v^2. The first odd count of 160 or more bits that
// is a product of two or more distinct primes, all but the largest below 2^23, becomes n. b is drawn until n
// takes random points to infinity, and G until no n / q does for a prime factor q, so G has order exactly
// n. An order above 4 sqrt(p) has one multiple in Hasse's interval, so n is the number of points. Returns
// -1 when no twist qualifies.
int isk_model_curve_composite(void) {
  int base = isk_model_curve_named(isk_model_curve_index("secp160k1"));
  if (base < 0) return -1;
  const BIGNUM *p = curves[base].p;
  BIGNUM *t = BN_new(), *v = NULL, *m = BN_new(), *three_v = BN_new(), *rest = BN_new(), *n = NULL;
  BN_ULONG found[16];
  int count = 0;

  // Trace of secp160k1 and v from 4p = t^2 + 3v^2
  BN_add_word(t, 1);
  BN_add(t, t, p);
  BN_sub(t, t, curves[base].n);
  BN_lshift(m, p, 2);
  BN_sqr(three_v, t, ctx());
  BN_sub(m, m, three_v);
  BN_div_word(m, 3);
  v = isqrt(m);
  BN_sqr(three_v, v, ctx());
  if (BN_cmp(three_v, m)) BN_zero(v);
  BN_mul_word(v, 3);
  BN_copy(three_v, v);

  // Counts of the other five twists
  for (int which = 0; which < 5 && !n && !BN_is_zero(v); which++) {
    BIGNUM *trace = BN_dup(t), *points = BN_dup(p);
    if (which > 0) {
      which & 1 ? BN_add(trace, t, three_v) : BN_sub(trace, t, three_v);
      BN_rshift1(trace, trace);
    }
    if (which == 0 || which > 2) BN_set_negative(trace, !BN_is_negative(trace));
    BN_add_word(points, 1);
    BN_sub(points, points, trace);
    BN_free(trace);
    if (!BN_is_odd(points) || BN_num_bits(points) < 160 || BN_num_bits(points) > BN_num_bits(p) + 1 ||
        BN_check_prime(points, ctx(), NULL) == 1) {
      BN_free(points);
      continue;
    }
    count = small_factors(points, found, 16, rest);
    if (count >= 1 && BN_check_prime(rest, ctx(), NULL) == 1)
      n = points;
    else
      BN_free(points);
  }
  BN_free(t);
  BN_free(v);
  BN_free(m);
  BN_free(three_v);
  if (!n) {
    BN_free(rest);
    return -1;
  }

  // Draw b until the curve has n points, then G of order n
  int handle = -1;
  BIGNUM *a = BN_new();
  BN_zero(a);
  for (int tries = 0; tries < 200 && handle < 0; tries++) {
    BIGNUM *b = rand_nonzero_below(p);
    curve_t probe = {NULL, (BIGNUM *)p, a, b, NULL, NULL, n, NULL, 0, 0, n};
    probe.group = EC_GROUP_new_curve_GFp(p, a, b, ctx());
    int ok = 1;
    for (int i = 0; i < 2 && ok; i++) {
      EC_POINT *r = random_point(&probe), *z = point_mul(&probe, r, n);
      ok = point_is_zero(&probe, z);
      EC_POINT_free(z);
      EC_POINT_free(r);
    }
    for (int i = 0; i < 64 && ok && handle < 0; i++) {
      EC_POINT *g = random_point(&probe);
      if (order_exactly(&probe, g, n, found, count, rest)) {
        BIGNUM *gx = BN_new(), *gy = BN_new();
        EC_POINT_get_affine_coordinates(probe.group, g, gx, gy, ctx());
        handle = curve_add(BN_dup(p), BN_dup(a), BN_dup(b), gx, gy, BN_dup(n), 0);
        curves[handle].order = BN_dup(n);
      }
      EC_POINT_free(g);
    }
    EC_GROUP_free(probe.group);
    BN_free(b);
  }
  BN_free(a);
  BN_free(n);
  BN_free(rest);
  return handle;
}

// Smallest prime factor of n below 2^23, or 0
static BN_ULONG smallest_factor(const BIGNUM *n) {
  for (BN_ULONG q = 3; q < SMALL_FACTOR_LIMIT; q += 2)
    if (!BN_mod_word(n, q)) return q;
  return 0;
}

int isk_model_smallest_factor(int handle) { return (int)smallest_factor(curves[handle].n); }

// Scalars of n's words built on n's smallest prime factor q: 0 gives n / q, 1 a random multiple of q below n
const char *isk_model_factor_scalar(int handle, int kind) {
  const curve_t *c = &curves[handle];
  BN_ULONG q = smallest_factor(c->n);
  if (!q) return "";
  BIGNUM *v = BN_dup(c->n);
  BN_div_word(v, q);
  if (kind == 1) {
    BIGNUM *u = rand_nonzero_below(v);
    BN_copy(v, u);
    BN_mul_word(v, q);
    BN_free(u);
  }
  set_string(&secret_hex, bn_to_hex(v, 8 * words_of(c->n)));
  BN_free(v);
  return secret_hex;
}

// u G as a point operand of p's bytes for x then y, or "" at infinity
static char *multiple_hex;

const char *isk_model_multiple_of_g(int handle, const char *u_hex) {
  const curve_t *c = &curves[handle];
  BIGNUM *u = bn_of_hex(u_hex);
  EC_POINT *g = generator(c), *ug = point_mul(c, g, u);
  set_string(&multiple_hex, point_is_zero(c, ug) ? strdup("") : point_hex(c, ug));
  BN_free(u);
  EC_POINT_free(g);
  EC_POINT_free(ug);
  return multiple_hex;
}

// Public key of a key record as a point operand, or "" when the model knows none
const char *isk_model_public_hex(int handle, int key) {
  const curve_t *c = &curves[handle];
  EC_POINT *pub = key >= 0 && key < key_record_total ? public_key(c, &key_records[key]) : NULL;
  set_string(&multiple_hex, pub && !point_is_zero(c, pub) ? point_hex(c, pub) : strdup(""));
  EC_POINT_free(pub);
  return multiple_hex;
}

// ECDSA_do_verify on the curve with G of order n, for any public point
static int openssl_verify_on(const curve_t *c, const char *key, const char *sig, const char *digest) {
  EC_GROUP *g = ordered_group(c);
  EC_KEY *ek = EC_KEY_new();
  EC_KEY_set_group(ek, g);
  operand_t q = parse_operand(key, 2), rs = parse_operand(sig, 2);
  EC_POINT *pt = EC_POINT_new(g);
  int ok = -1;
  if (EC_POINT_set_affine_coordinates(g, pt, q.value[0], q.value[1], ctx()) && EC_KEY_set_public_key(ek, pt)) {
    ECDSA_SIG *es = ECDSA_SIG_new();
    ECDSA_SIG_set0(es, BN_dup(rs.value[0]), BN_dup(rs.value[1]));
    int len;
    unsigned char *d = hex_to_bytes(digest, &len);
    ok = ECDSA_do_verify(d, len, es, ek);
    free(d);
    ECDSA_SIG_free(es);
  }
  EC_POINT_free(pt);
  EC_KEY_free(ek);
  EC_GROUP_free(g);
  free_operand(&q);
  free_operand(&rs);
  return ok;
}

// ECDSA_do_verify's answer for a VERIFY job's operands on curve handle: 1 valid, 0 invalid, -1 not run
int isk_model_ecdsa_verify(int handle, const char *key, const char *sig, const char *digest) {
  return openssl_verify_on(&curves[handle], key, sig, digest);
}

// Edwards and Montgomery forms
//
// The model computes every E and M result on an isomorphic short Weierstrass curve with EC_POINT, so that it
// shares no formula with the engine. E maps to M by u = (1 + y) / (1 - y), v = u / x, and M (B v^2 = u^3 +
// A u^2 + u) maps to W by X = u / B + A / (3 B), Y = v / B. The neutral element (0, 1) of E is the point at
// infinity and (0, -1) is M's point (0, 0); no other point is exceptional while d is not a square.
static BIGNUM *bn_word(unsigned long w) {
  BIGNUM *r = BN_new();
  BN_set_word(r, w);
  return r;
}

static BIGNUM *mod_inv(const BIGNUM *a, const BIGNUM *p) {
  BIGNUM *r = BN_mod_inverse(NULL, a, p, ctx());
  if (!r) {
    fprintf(stderr, "isk_model: no inverse in the form mapping\n");
    abort();
  }
  return r;
}

static int is_square(const BIGNUM *a, const BIGNUM *p) {
  BIGNUM *e = BN_dup(p), *r = BN_new();
  BN_sub_word(e, 1);
  BN_rshift1(e, e);
  BN_mod_exp(r, a, e, p, ctx());
  int sq = BN_is_zero(r) || BN_is_one(r);
  BN_free(e);
  BN_free(r);
  return sq;
}

// Montgomery constants A and B of a form E or M curve
static void mont_of(int form, const BIGNUM *p, const BIGNUM *coef, BIGNUM *ma, BIGNUM *mb) {
  if (form == FORM_M) {
    BN_copy(ma, coef);
    BN_one(mb);
    return;
  }
  BIGNUM *one = bn_word(1), *t = BN_new(), *s = BN_new(), *inv;
  BN_mod_add(t, one, coef, p, ctx());
  inv = mod_inv(t, p);
  BN_mod_sub(s, one, coef, p, ctx());
  BN_mod_lshift1(s, s, p, ctx());
  BN_mod_mul(ma, s, inv, p, ctx());
  BN_set_word(s, 4);
  BN_mod_mul(mb, s, inv, p, ctx());
  BN_mod_sub(mb, p, mb, p, ctx());
  BN_free(one);
  BN_free(t);
  BN_free(s);
  BN_free(inv);
}

// Weierstrass a and b of B v^2 = u^3 + A u^2 + u: (3 - A^2) / (3 B^2) and (2 A^3 - 9 A) / (27 B^3)
static void weier_of(const BIGNUM *p, const BIGNUM *ma, const BIGNUM *mb, BIGNUM *a, BIGNUM *b) {
  BIGNUM *t = BN_new(), *u = BN_new(), *k = BN_new(), *inv;
  BN_mod_sqr(t, ma, p, ctx());
  BN_set_word(k, 3);
  BN_mod_sub(t, k, t, p, ctx());
  BN_mod_sqr(u, mb, p, ctx());
  BN_mod_mul(u, u, k, p, ctx());
  inv = mod_inv(u, p);
  BN_mod_mul(a, t, inv, p, ctx());
  BN_free(inv);
  BN_mod_sqr(t, ma, p, ctx());
  BN_mod_mul(t, t, ma, p, ctx());
  BN_mod_lshift1(t, t, p, ctx());
  BN_set_word(k, 9);
  BN_mod_mul(u, k, ma, p, ctx());
  BN_mod_sub(t, t, u, p, ctx());
  BN_mod_sqr(u, mb, p, ctx());
  BN_mod_mul(u, u, mb, p, ctx());
  BN_set_word(k, 27);
  BN_mod_mul(u, u, k, p, ctx());
  inv = mod_inv(u, p);
  BN_mod_mul(b, t, inv, p, ctx());
  BN_free(inv);
  BN_free(t);
  BN_free(u);
  BN_free(k);
}

// Curve equation of form E (-x^2 + y^2 = 1 + d x^2 y^2) or M (v^2 = u^3 + A u^2 + u)
static int em_on_curve(int form, const BIGNUM *p, const BIGNUM *coef, const BIGNUM *x, const BIGNUM *y) {
  BIGNUM *l = BN_new(), *r = BN_new(), *xx = BN_new(), *yy = BN_new();
  BN_mod_sqr(xx, x, p, ctx());
  BN_mod_sqr(yy, y, p, ctx());
  if (form == FORM_E) {
    BN_mod_sub(l, yy, xx, p, ctx());
    BN_mod_mul(r, xx, yy, p, ctx());
    BN_mod_mul(r, r, coef, p, ctx());
    BN_add_word(r, 1);
    BN_nnmod(r, r, p, ctx());
  } else {
    BN_copy(l, yy);
    BN_mod_add(r, x, coef, p, ctx());
    BN_mod_mul(r, r, xx, p, ctx());
    BN_mod_add(r, r, x, p, ctx());
  }
  int ok = !BN_cmp(l, r);
  BN_free(l);
  BN_free(r);
  BN_free(xx);
  BN_free(yy);
  return ok;
}

// The smallest non-square mod p, the twist factor of M curves
static BIGNUM *non_square(const BIGNUM *p) {
  BIGNUM *g = bn_word(2);
  while (is_square(g, p)) BN_add_word(g, 1);
  return g;
}

// Add an E or M curve to the table; its group is the Weierstrass model
static int em_add(int form, const BIGNUM *p, const BIGNUM *coef, const BIGNUM *gx, const BIGNUM *gy, const BIGNUM *n,
                  int h, const char *label) {
  BIGNUM *ma = BN_new(), *mb = BN_new(), *a = BN_new(), *b = BN_new();
  mont_of(form, p, coef, ma, mb);
  weier_of(p, ma, mb, a, b);
  int handle = curve_add(BN_dup(p), a, b, BN_dup(gx), BN_dup(gy), BN_dup(n), 0);
  curve_t *c = &curves[handle];
  c->form = form;
  c->cofactor = h;
  c->coef = BN_dup(coef);
  c->mont_a = ma;
  c->mont_b = mb;
  snprintf(c->label, sizeof c->label, "%s", label ? label : "");
  if (form == FORM_M) {
    // Twist g v^2 = u^3 + A u^2 + u, g not a square
    BIGNUM *ta = BN_new(), *tb = BN_new();
    c->twist_g = non_square(p);
    weier_of(p, ma, c->twist_g, ta, tb);
    c->twist = EC_GROUP_new_curve_GFp(p, ta, tb, ctx());
    BN_free(ta);
    BN_free(tb);
  }
  return handle;
}

// Montgomery point (u, v) on the curve of B (group) to the Weierstrass model
static EC_POINT *mont_to_w(const curve_t *c, const EC_GROUP *group, const BIGNUM *mb, const BIGNUM *u,
                           const BIGNUM *v) {
  BIGNUM *inv = mod_inv(mb, c->p), *three = bn_word(3), *t = BN_new(), *x = BN_new(), *y = BN_new();
  BN_mod_mul(t, three, mb, c->p, ctx());
  BIGNUM *inv3 = mod_inv(t, c->p);
  BN_mod_mul(x, u, inv, c->p, ctx());
  BN_mod_mul(t, c->mont_a, inv3, c->p, ctx());
  BN_mod_add(x, x, t, c->p, ctx());
  BN_mod_mul(y, v, inv, c->p, ctx());
  EC_POINT *pt = EC_POINT_new(group);
  if (!EC_POINT_set_affine_coordinates(group, pt, x, y, ctx())) {
    fprintf(stderr, "isk_model: a mapped point is off the Weierstrass model of %s\n", c->label);
    abort();
  }
  BN_free(inv);
  BN_free(inv3);
  BN_free(three);
  BN_free(t);
  BN_free(x);
  BN_free(y);
  return pt;
}

// Weierstrass point back to Montgomery (u, v); returns 0 at infinity
static int w_to_mont(const curve_t *c, const EC_GROUP *group, const BIGNUM *mb, const EC_POINT *pt, BIGNUM *u,
                     BIGNUM *v) {
  if (EC_POINT_is_at_infinity(group, pt)) return 0;
  BIGNUM *x = BN_new(), *y = BN_new(), *t = BN_new(), *three = bn_word(3);
  EC_POINT_get_affine_coordinates(group, pt, x, y, ctx());
  BIGNUM *inv3 = mod_inv(three, c->p);
  BN_mod_mul(u, mb, x, c->p, ctx());
  BN_mod_mul(t, c->mont_a, inv3, c->p, ctx());
  BN_mod_sub(u, u, t, c->p, ctx());
  BN_mod_mul(v, mb, y, c->p, ctx());
  BN_free(x);
  BN_free(y);
  BN_free(t);
  BN_free(three);
  BN_free(inv3);
  return 1;
}

// Point of an E curve (or M curve) to its Weierstrass model
static EC_POINT *em_to_w(const curve_t *c, const BIGNUM *x, const BIGNUM *y) {
  if (c->form == FORM_M) return mont_to_w(c, c->group, c->mont_b, x, y);
  EC_POINT *pt;
  if (BN_is_zero(x)) {
    BIGNUM *zero = BN_new();
    BN_zero(zero);
    if (BN_is_one(y)) {
      pt = EC_POINT_new(c->group);
      EC_POINT_set_to_infinity(c->group, pt);
    } else {
      pt = mont_to_w(c, c->group, c->mont_b, zero, zero);
    }
    BN_free(zero);
    return pt;
  }
  BIGNUM *one = bn_word(1), *num = BN_new(), *den = BN_new(), *u = BN_new(), *v = BN_new(), *inv;
  BN_mod_add(num, one, y, c->p, ctx());
  BN_mod_sub(den, one, y, c->p, ctx());
  inv = mod_inv(den, c->p);
  BN_mod_mul(u, num, inv, c->p, ctx());
  BN_free(inv);
  inv = mod_inv(x, c->p);
  BN_mod_mul(v, u, inv, c->p, ctx());
  BN_free(inv);
  pt = mont_to_w(c, c->group, c->mont_b, u, v);
  BN_free(one);
  BN_free(num);
  BN_free(den);
  BN_free(u);
  BN_free(v);
  return pt;
}

// Weierstrass point back to the E curve's (x, y)
static void w_to_em(const curve_t *c, const EC_POINT *pt, BIGNUM *x, BIGNUM *y) {
  BIGNUM *u = BN_new(), *v = BN_new();
  if (!w_to_mont(c, c->group, c->mont_b, pt, u, v)) {
    BN_zero(x);
    BN_one(y);
  } else if (BN_is_zero(u)) {
    BN_zero(x);
    BN_sub(y, c->p, BN_value_one());
  } else {
    BIGNUM *one = bn_word(1), *t = BN_new(), *inv = mod_inv(v, c->p);
    BN_mod_mul(x, u, inv, c->p, ctx());
    BN_free(inv);
    BN_mod_add(t, u, one, c->p, ctx());
    inv = mod_inv(t, c->p);
    BN_mod_sub(t, u, one, c->p, ctx());
    BN_mod_mul(y, t, inv, c->p, ctx());
    BN_free(inv);
    BN_free(one);
    BN_free(t);
  }
  BN_free(u);
  BN_free(v);
}

static char *em_point_hex(const curve_t *c, const EC_POINT *pt) {
  BIGNUM *x = BN_new(), *y = BN_new();
  w_to_em(c, pt, x, y);
  char *h = pair_hex(x, y, bytes_of(c->p));
  BN_free(x);
  BN_free(y);
  return h;
}

// u-coordinate of k (u, v) for u on an M curve or its twist, 0 at infinity
static BIGNUM *mont_ladder_u(const curve_t *c, const BIGNUM *u, const BIGNUM *k) {
  BIGNUM *rhs = BN_new(), *v = BN_new(), *r = BN_new(), *s = BN_new();
  BN_mod_add(rhs, u, c->mont_a, c->p, ctx());
  BN_mod_mul(rhs, rhs, u, c->p, ctx());
  BN_add_word(rhs, 1);
  BN_mod_mul(rhs, rhs, u, c->p, ctx());
  int twist = !is_square(rhs, c->p);
  const EC_GROUP *group = twist ? c->twist : c->group;
  const BIGNUM *mb = twist ? c->twist_g : c->mont_b;
  if (twist) {
    BIGNUM *inv = mod_inv(c->twist_g, c->p);
    BN_mod_mul(rhs, rhs, inv, c->p, ctx());
    BN_free(inv);
  }
  if (!BN_mod_sqrt(v, rhs, c->p, ctx())) {
    fprintf(stderr, "isk_model: no square root for u on %s\n", c->label);
    abort();
  }
  EC_POINT *pt = mont_to_w(c, group, mb, u, v), *acc = EC_POINT_new(group);
  EC_POINT_set_to_infinity(group, acc);
  for (int i = BN_num_bits(k) - 1; i >= 0; i--) {
    EC_POINT_dbl(group, acc, acc, ctx());
    if (BN_is_bit_set(k, i)) EC_POINT_add(group, acc, acc, pt, ctx());
  }
  if (!w_to_mont(c, group, mb, acc, r, s)) BN_zero(r);
  EC_POINT_free(pt);
  EC_POINT_free(acc);
  BN_free(rhs);
  BN_free(v);
  BN_free(s);
  return r;
}

// Parameter checks of a CTX_LOAD of form E or M; the cofactor comes from isk_model_set_cofactor
static int load_cofactor = 0;

void isk_model_set_cofactor(int h) { load_cofactor = h; }

static int predict_load_em(int form, const char *hp, const char *hc, const char *hg, const char *hn) {
  operand_t p = parse_operand(hp, 1), cf = parse_operand(hc, 1), g = parse_operand(hg, 2), n = parse_operand(hn, 1);
  BIGNUM *P = p.value[0], *N = n.value[0], *C = cf.value[0], *gx = g.value[0], *gy = g.value[1];
  int pbits = BN_num_bits(P), nbits = BN_num_bits(N), h = load_cofactor & 255;
  int st = g.ok ? ST_OK : ST_RANGE;
  if (st == ST_OK && (!BN_is_odd(P) || !BN_is_odd(N) || pbits < 160 || pbits > 521 || nbits < 160 ||
                      nbits > pbits + 1))
    st = ST_CTX_PARAM;
  if (st == ST_OK && (BN_cmp(C, P) >= 0 || BN_cmp(gx, P) >= 0 || BN_cmp(gy, P) >= 0 || h == 0)) st = ST_CTX_PARAM;
  BIGNUM *t = BN_new(), *u = BN_new();
  if (st == ST_OK && form == FORM_E) {
    BN_sub(t, P, BN_value_one());
    if (BN_mod_word(P, 4) != 1 || BN_is_zero(C) || !BN_cmp(C, t) || is_square(C, P)) st = ST_CTX_PARAM;
  }
  if (st == ST_OK && form == FORM_M) {
    BN_mod_sqr(t, C, P, ctx());
    if (BN_is_word(t, 4)) st = ST_CTX_PARAM;

    // (p + 1 - h n)^2 <= 4 p and n^2 > 16 p
    BN_copy(t, N);
    BN_mul_word(t, h);
    BN_sub(t, P, t);
    BN_add_word(t, 1);
    BN_sqr(t, t, ctx());
    BN_lshift(u, P, 2);
    if (BN_cmp(t, u) > 0) st = ST_CTX_PARAM;
    BN_sqr(t, N, ctx());
    BN_lshift(u, P, 4);
    if (BN_cmp(t, u) <= 0) st = ST_CTX_PARAM;
  }
  if (st == ST_OK && !em_on_curve(form, P, C, gx, gy)) st = ST_CTX_PARAM;
  load_handle = -1;
  if (st == ST_OK) {
    int handle = em_add(form, P, C, gx, gy, N, h, "loaded");
    curve_t *c = &curves[handle];
    EC_POINT *pg = em_to_w(c, gx, gy), *r = point_mul(c, pg, N);
    if (!EC_POINT_is_at_infinity(c->group, r))
      st = ST_CTX_PARAM;
    else
      load_handle = handle;
    EC_POINT_free(pg);
    EC_POINT_free(r);
  }
  BN_free(t);
  BN_free(u);
  free_operand(&p);
  free_operand(&cf);
  free_operand(&g);
  free_operand(&n);
  return st;
}

// Point operand of an E curve: length, range, curve equation on the reduced coordinates
static int em_check_point(const curve_t *c, operand_t *o) {
  if (!o->ok) return fault(ST_OK, ST_RANGE);
  int st = ST_OK;
  if (BN_cmp(o->value[0], c->p) >= 0 || BN_cmp(o->value[1], c->p) >= 0) st = fault(st, ST_RANGE);
  BIGNUM *x = BN_new(), *y = BN_new();
  BN_nnmod(x, o->value[0], c->p, ctx());
  BN_nnmod(y, o->value[1], c->p, ctx());
  if (!em_on_curve(FORM_E, c->p, c->coef, x, y)) st = fault(st, ST_NOT_ON_CURVE);
  BN_free(x);
  BN_free(y);
  return st;
}

static int predict_e_point(const curve_t *c, int opcode, const char *h0, const char *h1, const char *h2,
                           const char *h3) {
  operand_t p = parse_operand(h0, 2), k = parse_operand(h1, opcode == OPC_PADD ? 2 : 1);
  operand_t q = parse_operand(h2, 2), t = parse_operand(h3, 1);
  int st = em_check_point(c, &p);
  int second_st = opcode == OPC_PADD ? em_check_point(c, &k) : opcode == OPC_PMUL2 ? em_check_point(c, &q) : ST_OK;
  if (st == ST_OK) st = second_st;
  if ((opcode == OPC_PMUL || opcode == OPC_PMUL2) && BN_cmp(k.value[0], c->n) >= 0) st = fault(st, ST_RANGE);
  if (opcode == OPC_PMUL2 && BN_cmp(t.value[0], c->n) >= 0) st = fault(st, ST_RANGE);
  if (st == ST_OK && opcode != OPC_PCHECK) {
    EC_POINT *pp = em_to_w(c, p.value[0], p.value[1]), *r = EC_POINT_new(c->group);
    if (opcode == OPC_PADD) {
      EC_POINT *pk = em_to_w(c, k.value[0], k.value[1]);
      EC_POINT_add(c->group, r, pp, pk, ctx());
      EC_POINT_free(pk);
    } else if (opcode == OPC_PDBL) {
      EC_POINT_dbl(c->group, r, pp, ctx());
    } else if (opcode == OPC_PMUL) {
      EC_POINT_free(r);
      r = point_mul(c, pp, k.value[0]);
    } else {
      EC_POINT *pq = em_to_w(c, q.value[0], q.value[1]);
      EC_POINT_free(r);
      r = point_mul2(c, pp, k.value[0], pq, t.value[0]);
      EC_POINT_free(pq);
    }
    set_string(&result_hex, em_point_hex(c, r));
    EC_POINT_free(pp);
    EC_POINT_free(r);
  }
  free_operand(&p);
  free_operand(&k);
  free_operand(&q);
  free_operand(&t);
  return st;
}

static int predict_m_pmul(const curve_t *c, const char *h0, const char *h1) {
  operand_t u = parse_operand(h0, 1), k = parse_operand(h1, 1);
  int st = ST_OK;
  if (BN_cmp(u.value[0], c->p) >= 0) st = fault(st, ST_RANGE);
  if (BN_num_bits(k.value[0]) > BN_num_bits(c->p)) st = fault(st, ST_RANGE);
  if (st == ST_OK) {
    BIGNUM *r = mont_ladder_u(c, u.value[0], k.value[0]);
    set_string(&result_hex, bn_to_hex(r, bytes_of(c->p)));
    BN_free(r);
  }
  free_operand(&u);
  free_operand(&k);
  return st;
}

// EdDSA on E contexts whose p has 255 bits and p = 5 mod 8; points encode as 32 little-endian bytes of y with
// the parity of x in bit 255
static int eddsa_context(const curve_t *c) {
  return c->form == FORM_E && BN_num_bits(c->p) == 255 && BN_mod_word(c->p, 8) == 5;
}

static BIGNUM *le_value(const unsigned char *b, int len) { return BN_lebin2bn(b, len, NULL); }

static void encode_point(const curve_t *c, const EC_POINT *pt, unsigned char out[32]) {
  BIGNUM *x = BN_new(), *y = BN_new();
  w_to_em(c, pt, x, y);
  BN_bn2lebinpad(y, out, 32);
  if (BN_is_odd(x)) out[31] |= 0x80;
  BN_free(x);
  BN_free(y);
}

// Decode A as OpenSSL does: y not below p is reduced, and x = 0 with the sign bit set stays 0. Returns NULL
// when x does not exist.
static EC_POINT *decode_point(const curve_t *c, const unsigned char in[32]) {
  unsigned char b[32];
  memcpy(b, in, 32);
  int sign = b[31] >> 7;
  b[31] &= 0x7f;
  BIGNUM *y = le_value(b, 32), *u = BN_new(), *v = BN_new(), *w = BN_new(), *x = BN_new(), *e = BN_new();
  BIGNUM *chk = BN_new(), *inv;
  EC_POINT *pt = NULL;
  BN_nnmod(y, y, c->p, ctx());
  BN_mod_sqr(u, y, c->p, ctx());
  BN_mod_mul(v, u, c->coef, c->p, ctx());
  BN_sub_word(u, 1);
  BN_nnmod(u, u, c->p, ctx());
  BN_add_word(v, 1);
  BN_nnmod(v, v, c->p, ctx());
  inv = mod_inv(v, c->p);
  BN_mod_mul(w, u, inv, c->p, ctx());
  BN_free(inv);

  // Take x = w^((p + 3) / 8), times sqrt(-1) = 2^((p - 1) / 4) when x^2 = -w
  BN_copy(e, c->p);
  BN_add_word(e, 3);
  BN_rshift(e, e, 3);
  BN_mod_exp(x, w, e, c->p, ctx());
  BN_mod_sqr(chk, x, c->p, ctx());
  int ok = !BN_cmp(chk, w);
  if (!ok) {
    BN_mod_sub(chk, c->p, chk, c->p, ctx());
    if (!BN_cmp(chk, w)) {
      BIGNUM *two = bn_word(2), *root = BN_new();
      BN_copy(e, c->p);
      BN_sub_word(e, 1);
      BN_rshift(e, e, 2);
      BN_mod_exp(root, two, e, c->p, ctx());
      BN_mod_mul(x, x, root, c->p, ctx());
      BN_free(two);
      BN_free(root);
      ok = 1;
    }
  }
  if (ok) {
    if (!BN_is_zero(x) && BN_is_odd(x) != sign) BN_sub(x, c->p, x);
    if (!em_on_curve(FORM_E, c->p, c->coef, x, y)) {
      fprintf(stderr, "isk_model: a decoded point is off %s\n", c->label);
      abort();
    }
    pt = em_to_w(c, x, y);
  }
  BN_free(y);
  BN_free(u);
  BN_free(v);
  BN_free(w);
  BN_free(x);
  BN_free(e);
  BN_free(chk);
  return pt;
}

// Messages of generated ED_VERIFYs by digest, so that edwards25519 verdicts can come from EVP
#define ED_MESSAGES 1024
static char *ed_digest[ED_MESSAGES];
static unsigned char *ed_message[ED_MESSAGES];
static int ed_message_len[ED_MESSAGES];
static int ed_message_next;
static char *ed_message_hex;
static long long ed_evp_verdicts;

static void ed_remember(const char *digest_hex, const unsigned char *m, int len) {
  int i = ed_message_next++ % ED_MESSAGES;
  free(ed_digest[i]);
  free(ed_message[i]);
  ed_digest[i] = strdup(digest_hex);
  ed_message[i] = (unsigned char *)malloc(len + 1);
  memcpy(ed_message[i], m, len);
  ed_message_len[i] = len;
}

static int ed_lookup(const char *digest_hex) {
  for (int i = 0; i < ED_MESSAGES; i++)
    if (ed_digest[i] && !strcmp(ed_digest[i], digest_hex)) return i;
  return -1;
}

static void sha512_of(const unsigned char *a, int alen, const unsigned char *b, int blen, const unsigned char *m,
                      int mlen, unsigned char out[64]) {
  EVP_MD_CTX *md = EVP_MD_CTX_new();
  unsigned int len = 64;
  EVP_DigestInit_ex(md, EVP_sha512(), NULL);
  EVP_DigestUpdate(md, a, alen);
  EVP_DigestUpdate(md, b, blen);
  EVP_DigestUpdate(md, m, mlen);
  EVP_DigestFinal_ex(md, out, &len);
  EVP_MD_CTX_free(md);
}

static int is_edwards25519(const curve_t *c) {
  static const char *p_hex = "7fffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffed";
  static const char *d_hex = "52036cee2b6ffe738cc740797779e89800700a4d4141d8ab75eb4dca135978a3";
  static const char *gy_hex = "6666666666666666666666666666666666666666666666666666666666666658";
  static const char *n_hex = "1000000000000000000000000000000014def9dea2f79cd65812631a5cf5d3ed";
  if (c->form != FORM_E) return 0;
  char *p = bn_to_hex(c->p, 32), *d = bn_to_hex(c->coef, 32), *gy = bn_to_hex(c->gy, 32), *n = bn_to_hex(c->n, 32);
  int same = !strcmp(p, p_hex) && !strcmp(d, d_hex) && !strcmp(gy, gy_hex) && !strcmp(n, n_hex) && !BN_is_odd(c->gx);
  free(p);
  free(d);
  free(gy);
  free(n);
  return same;
}

// OpenSSL's Ed25519 verdict through EVP: 1 valid, 0 invalid
static int evp_ed25519_verify(const unsigned char a[32], const unsigned char sig[64], const unsigned char *m,
                              int mlen) {
  EVP_PKEY *key = EVP_PKEY_new_raw_public_key(EVP_PKEY_ED25519, NULL, a, 32);
  if (!key) return 0;
  EVP_MD_CTX *md = EVP_MD_CTX_new();
  int ok = EVP_DigestVerifyInit(md, NULL, NULL, NULL, key) == 1 && EVP_DigestVerify(md, sig, 64, m, mlen) == 1;
  ERR_clear_error();
  EVP_MD_CTX_free(md);
  EVP_PKEY_free(key);
  return ok;
}

// ED_VERIFY by the mapping: status OK, SIG_INVALID or NOT_ON_CURVE
static int ed_verify_mapped(const curve_t *c, const unsigned char a[32], const unsigned char sig[64],
                            const unsigned char digest[64]) {
  int st = ST_OK;
  BIGNUM *s = le_value(sig + 32, 32);
  if (BN_cmp(s, c->n) >= 0) st = fault(st, ST_SIG_INVALID);
  EC_POINT *pa = decode_point(c, a);
  if (!pa) st = fault(st, ST_NOT_ON_CURVE);
  if (st == ST_OK) {
    BIGNUM *k = le_value(digest, 64);
    BN_nnmod(k, k, c->n, ctx());
    EC_POINT *g = em_to_w(c, c->gx, c->gy), *sum;
    EC_POINT_invert(c->group, pa, ctx());
    sum = point_mul2(c, g, s, pa, k);
    unsigned char check[32];
    encode_point(c, sum, check);
    st = memcmp(check, sig, 32) ? ST_SIG_INVALID : ST_OK;
    EC_POINT_free(g);
    EC_POINT_free(sum);
    BN_free(k);
  }
  EC_POINT_free(pa);
  BN_free(s);
  return st;
}

static int predict_ed_verify(const curve_t *c, const char *h0, const char *h1, const char *h2) {
  int alen, slen, dlen;
  unsigned char *a = hex_to_bytes(h0, &alen), *sig = hex_to_bytes(h1, &slen), *digest = hex_to_bytes(h2, &dlen);
  int st;
  if (alen != 32 || slen != 64 || dlen != 64) {
    st = ST_RANGE;
  } else {
    st = ed_verify_mapped(c, a, sig, digest);

    // Take edwards25519's verdict from EVP when the digest is SHA-512(R, A, M) of a known M
    int i = is_edwards25519(c) ? ed_lookup(h2) : -1;
    if (i >= 0) {
      unsigned char check[64];
      sha512_of(sig, 32, a, 32, ed_message[i], ed_message_len[i], check);
      if (!memcmp(check, digest, 64)) {
        int valid = evp_ed25519_verify(a, sig, ed_message[i], ed_message_len[i]);
        if (valid != (st == ST_OK)) {
          fprintf(stderr, "isk_model: EVP gives %s and the mapping status %d for A %s signature %s\n",
                  valid ? "valid" : "invalid", st, h0, h1);
          abort();
        }
        ed_evp_verdicts++;
      }
    }
  }
  free(a);
  free(sig);
  free(digest);
  return st;
}

// Dispatch a job on an E or M context, an EdDSA or XDH opcode, or a CTX_LOAD of form E or M. Returns 0 when the
// job is a W job for the code above.
static int predict_em(int handle, int opcode, int flags, const char *h0, const char *h1, const char *h2,
                      const char *h3, int *st) {
  int form = (flags >> 2) & 3;
  int edx = opcode == OPC_ED_VERIFY || opcode == OPC_ED_SIGN || opcode == OPC_ED_KEYGEN || opcode == OPC_XDH ||
            opcode == OPC_XDH_KEYGEN;
  if (opcode == OPC_CTX_LOAD) {
    if (form == FORM_W) return 0;
    *st = form == 3 ? ST_CTX_PARAM : predict_load_em(form, h0, h1, h2, h3);
    return 1;
  }
  if (edx && opcode != OPC_ED_VERIFY && !full_build) {
    *st = ST_BAD_OPCODE;
    return 1;
  }
  if (!edx && (opcode == OPC_MODEXP || handle < 0 || handle >= curve_total || curves[handle].form == FORM_W))
    return 0;
  if (handle < 0 || handle >= curve_total) {
    *st = ST_CTX_INVALID;
    return 1;
  }
  const curve_t *c = &curves[handle];
  switch (opcode) {
    case OPC_ED_VERIFY: *st = eddsa_context(c) ? predict_ed_verify(c, h0, h1, h2) : ST_FORM; break;
    case OPC_ED_SIGN:
    case OPC_ED_KEYGEN: *st = eddsa_context(c) ? ST_NOT_MODELED : ST_FORM; break;
    case OPC_XDH:
    case OPC_XDH_KEYGEN: *st = c->form == FORM_M ? ST_NOT_MODELED : ST_FORM; break;
    case OPC_FADD:
    case OPC_FSUB:
    case OPC_FMUL:
    case OPC_FSQR:
    case OPC_FINV:
    case OPC_FEXP: return 0;
    case OPC_SIGN:
    case OPC_ECDH:
    case OPC_KEYGEN: *st = full_build ? ST_FORM : ST_BAD_OPCODE; break;
    case OPC_VERIFY:
    case OPC_KEY_CHECK:
    case OPC_DECOMPRESS: *st = ST_FORM; break;
    case OPC_PMUL:
      *st = c->form == FORM_M ? predict_m_pmul(c, h0, h1) : predict_e_point(c, opcode, h0, h1, h2, h3);
      break;
    case OPC_PADD:
    case OPC_PDBL:
    case OPC_PCHECK:
    case OPC_PMUL2: *st = c->form == FORM_M ? ST_FORM : predict_e_point(c, opcode, h0, h1, h2, h3); break;
    default: *st = ST_BAD_OPCODE; break;
  }
  return 1;
}

int isk_model_curve_form(int handle) { return handle >= 0 && handle < curve_total ? curves[handle].form : -1; }

int isk_model_curve_cofactor(int handle) { return handle >= 0 && handle < curve_total ? curves[handle].cofactor : 0; }

int isk_model_eddsa_context(int handle) {
  return handle >= 0 && handle < curve_total && eddsa_context(&curves[handle]);
}

long long isk_model_ed_evp_verdicts(void) { return ed_evp_verdicts; }

// Curves of the E and M case file, loaded once
#define EM_FILE_CURVES 64
static int em_file_total = -1;
static char em_file_name[EM_FILE_CURVES][32];
static char em_file_line[EM_FILE_CURVES][1024];
static int em_file_handle[EM_FILE_CURVES];

int isk_model_em_load(const char *path) {
  if (em_file_total >= 0) return em_file_total;
  FILE *f = fopen(path, "r");
  if (!f) {
    fprintf(stderr, "isk_model: cannot open %s\n", path);
    return -1;
  }
  char line[1024];
  em_file_total = 0;
  while (fgets(line, sizeof line, f) && em_file_total < EM_FILE_CURVES) {
    if (line[0] == '#' || line[0] == '\n') continue;
    char name[32], form[4];
    if (sscanf(line, "%31s %3s", name, form) != 2 || (strcmp(form, "E") && strcmp(form, "M"))) {
      fprintf(stderr, "isk_model: unparsed line in %s: %s", path, line);
      fclose(f);
      em_file_total = -1;
      return -1;
    }
    strcpy(em_file_name[em_file_total], name);
    snprintf(em_file_line[em_file_total], sizeof em_file_line[0], "%s", line);
    em_file_handle[em_file_total] = -1;
    em_file_total++;
  }
  fclose(f);
  return em_file_total;
}

const char *isk_model_em_name(int idx) { return idx >= 0 && idx < em_file_total ? em_file_name[idx] : ""; }

int isk_model_em_index(const char *name) {
  for (int i = 0; i < em_file_total; i++)
    if (!strcmp(em_file_name[i], name)) return i;
  return -1;
}

// Handle of curve idx of the case file
int isk_model_em_curve(int idx) {
  if (idx < 0 || idx >= em_file_total) return -1;
  if (em_file_handle[idx] >= 0) return em_file_handle[idx];
  char name[32], form[4], hp[160], hc[160], hx[160], hy[160], hn[160], twist[160];
  int h;
  if (sscanf(em_file_line[idx], "%31s %3s %159s %159s %159s %159s %159s %d %159s", name, form, hp, hc, hx, hy, hn,
             &h, twist) != 9) {
    fprintf(stderr, "isk_model: unparsed curve %s\n", em_file_name[idx]);
    return -1;
  }
  BIGNUM *p = NULL, *c = NULL, *x = NULL, *y = NULL, *n = NULL;
  BN_hex2bn(&p, hp);
  BN_hex2bn(&c, hc);
  BN_hex2bn(&x, hx);
  BN_hex2bn(&y, hy);
  BN_hex2bn(&n, hn);
  em_file_handle[idx] = em_add(form[0] == 'E' ? FORM_E : FORM_M, p, c, x, y, n, h, name);
  BN_free(p);
  BN_free(c);
  BN_free(x);
  BN_free(y);
  BN_free(n);
  return em_file_handle[idx];
}

// Curve tag: the first 16 bytes of SHA-512 over F, p, c1, c2, Gx, Gy and n as 72-byte little-endian integers,
// as hex in digest byte order
static char *tag_hex;

const char *isk_model_curve_tag(int handle) {
  const curve_t *c = &curves[handle];
  BIGNUM *f = bn_word(c->form == FORM_W ? 0 : (unsigned long)(c->form + 256 * c->cofactor)), *zero = bn_word(0);
  const BIGNUM *fields[7] = {f, c->p, c->form == FORM_W ? c->a : c->coef, c->form == FORM_W ? c->b : zero,
                             c->gx, c->gy, c->n};
  unsigned char block[7 * 72], digest[64];
  for (int i = 0; i < 7; i++) BN_bn2lebinpad(fields[i], block + 72 * i, 72);
  sha512_of(block, sizeof block, NULL, 0, NULL, 0, digest);
  set_string(&tag_hex, bytes_to_hex(digest, 16));
  BN_free(f);
  BN_free(zero);
  return tag_hex;
}

// XDH on an M context: RFC 7748's function X with the engine's clamping, through EVP on curve25519 and curve448.
// Strings are little-endian; the result is "" for a shared u of zero.
static char *xdh_hex;

static int evp_xdh(int nid, const unsigned char *k, const unsigned char *u, int len, unsigned char *out) {
  EVP_PKEY *own = EVP_PKEY_new_raw_private_key(nid, NULL, k, len), *peer = EVP_PKEY_new_raw_public_key(nid, NULL, u, len);
  EVP_PKEY_CTX *dc = EVP_PKEY_CTX_new(own, NULL);
  size_t out_len = len;
  int ok = dc && EVP_PKEY_derive_init(dc) == 1 && EVP_PKEY_derive_set_peer(dc, peer) == 1 &&
           EVP_PKEY_derive(dc, out, &out_len) == 1;
  ERR_clear_error();
  EVP_PKEY_CTX_free(dc);
  EVP_PKEY_free(own);
  EVP_PKEY_free(peer);
  return ok;
}

static int xdh_nid(const curve_t *c) {
  if (c->form != FORM_M) return 0;
  if (BN_num_bits(c->p) == 255 && BN_is_word(c->coef, 486662) && BN_mod_word(c->p, 1u << 20) == (1u << 20) - 19)
    return EVP_PKEY_X25519;
  if (BN_num_bits(c->p) == 448 && BN_is_word(c->coef, 156326)) return EVP_PKEY_X448;
  return 0;
}

static char *xdh_mapped(const curve_t *c, const char *scalar_hex, const char *u_hex) {
  int klen, ulen, bits = BN_num_bits(c->p), width = bytes_of(c->p);
  unsigned char *kb = hex_to_bytes(scalar_hex, &klen), *ub = hex_to_bytes(u_hex, &ulen);
  BIGNUM *k = le_value(kb, klen), *u = le_value(ub, ulen);
  for (int i = bits; i < 8 * klen; i++) BN_clear_bit(k, i);
  for (int i = 0; !((c->cofactor >> i) & 1) && i < 8; i++) BN_clear_bit(k, i);
  BN_set_bit(k, bits - 1);
  for (int i = bits; i < 8 * ulen; i++) BN_clear_bit(u, i);
  BN_nnmod(u, u, c->p, ctx());
  BIGNUM *r = mont_ladder_u(c, u, k);
  char *out = strdup("");
  if (!BN_is_zero(r)) {
    unsigned char *b = (unsigned char *)malloc(width);
    BN_bn2lebinpad(r, b, width);
    free(out);
    out = bytes_to_hex(b, width);
    free(b);
  }
  BN_free(k);
  BN_free(u);
  BN_free(r);
  free(kb);
  free(ub);
  return out;
}

static char *xdh_evp(const curve_t *c, const char *scalar_hex, const char *u_hex) {
  int klen, ulen, nid = xdh_nid(c);
  unsigned char *kb = hex_to_bytes(scalar_hex, &klen), *ub = hex_to_bytes(u_hex, &ulen), out[64];
  char *r = evp_xdh(nid, kb, ub, klen, out) ? bytes_to_hex(out, klen) : strdup("");
  free(kb);
  free(ub);
  return r;
}

const char *isk_model_xdh(int handle, const char *scalar_hex, const char *u_hex) {
  const curve_t *c = &curves[handle];
  set_string(&xdh_hex, xdh_nid(c) ? xdh_evp(c, scalar_hex, u_hex) : xdh_mapped(c, scalar_hex, u_hex));
  return xdh_hex;
}

// Generator of E and M operands and of ED_VERIFY cases
enum {
  EM_VALID = 0,
  EM_NEUTRAL = 1,
  EM_NEGATE = 2,
  EM_ORDER2 = 3,
  EM_ORDER4 = 4,
  EM_OFF_CURVE = 5,
  EM_RANGE = 6,
  EM_SCALAR_RANGE = 7,
  EM_TWIST = 8,
  EM_TORSION = 9,
  EM_ODD_LENGTH = 10,
  EM_ZERO_SCALAR = 11,
  EM_SAME = 12,
  EM_KINDS = 13
};
enum {
  ED_VALID = 32,
  ED_BAD_MESSAGE = 33,
  ED_BAD_R = 34,
  ED_BAD_S = 35,
  ED_S_EQ_L = 36,
  ED_S_ABOVE_L = 37,
  ED_A_HIGH = 38,
  ED_R_HIGH = 39,
  ED_A_X0_SIGN = 40,
  ED_A_BAD = 41,
  ED_A_SMALL = 42,
  ED_R_SMALL = 43,
  ED_A_MIXED = 44,
  ED_LEN_A = 45,
  ED_LEN_SIG = 46,
  ED_LEN_DIGEST = 47,
  ED_R_IDENTITY = 48,
  ED_KINDS_END = 49
};

// Random point of the whole group: [r] G, plus a random point of small order with torsion
static EC_POINT *em_random_point(const curve_t *c, int torsion) {
  BIGNUM *r = rand_nonzero_below(c->n);
  EC_POINT *g = em_to_w(c, c->gx, c->gy), *pt = point_mul(c, g, r);
  if (torsion) {
    EC_POINT *q = random_point(c), *t = point_mul(c, q, c->n);
    EC_POINT_add(c->group, pt, pt, t, ctx());
    EC_POINT_free(q);
    EC_POINT_free(t);
  }
  EC_POINT_free(g);
  BN_free(r);
  return pt;
}

// Point of small order, never the neutral element when nonzero is set
static EC_POINT *em_small_point(const curve_t *c, int nonzero) {
  EC_POINT *t = EC_POINT_new(c->group);
  for (int tries = 0; tries < 64; tries++) {
    EC_POINT *q = random_point(c);
    EC_POINT_free(t);
    t = point_mul(c, q, c->n);
    EC_POINT_free(q);
    if (!nonzero || !EC_POINT_is_at_infinity(c->group, t)) break;
  }
  return t;
}

static BIGNUM *sqrt_minus_one(const BIGNUM *p) {
  BIGNUM *m = BN_dup(p), *r = BN_new();
  BN_sub_word(m, 1);
  BN_mod_sqrt(r, m, p, ctx());
  BN_free(m);
  return r;
}

// Hex of an E point given by its coordinates, a coordinate moved up by p or set to p for EM_RANGE
static char *e_pair(const curve_t *c, const BIGNUM *x, const BIGNUM *y, int kind) {
  BIGNUM *mx = BN_dup(x), *my = BN_dup(y);
  int width = bytes_of(c->p);
  if (kind == EM_RANGE) {
    BIGNUM *target = isk_model_urandom(2) ? mx : my;
    BN_add(target, target, c->p);
    if (BN_num_bits(target) > 8 * width) BN_copy(target, c->p);
  }
  if (kind == EM_OFF_CURVE) {
    BN_add_word(my, 1);
    BN_nnmod(my, my, c->p, ctx());
  }
  char *h = pair_hex(mx, my, width);
  if (kind == EM_ODD_LENGTH) h = concat_hex(strdup("00"), h);
  BN_free(mx);
  BN_free(my);
  return h;
}

static char *e_point_operand(const curve_t *c, const EC_POINT *pt, int kind) {
  BIGNUM *x = BN_new(), *y = BN_new();
  w_to_em(c, pt, x, y);
  char *h = e_pair(c, x, y, kind);
  BN_free(x);
  BN_free(y);
  return h;
}

// The E point a kind asks for as operand P
static EC_POINT *e_kind_point(const curve_t *c, int kind) {
  BIGNUM *x = BN_new(), *y = BN_new();
  EC_POINT *pt;
  if (kind == EM_NEUTRAL) {
    BN_zero(x);
    BN_one(y);
    pt = em_to_w(c, x, y);
  } else if (kind == EM_ORDER2) {
    BN_zero(x);
    BN_sub(y, c->p, BN_value_one());
    pt = em_to_w(c, x, y);
  } else if (kind == EM_ORDER4) {
    BIGNUM *root = sqrt_minus_one(c->p);
    if (isk_model_urandom(2)) BN_sub(root, c->p, root);
    BN_zero(y);
    pt = em_to_w(c, root, y);
    BN_free(root);
  } else {
    // Keep P in the group of G for EM_NEGATE, so that s P + (n - s) P is the neutral element
    pt = em_random_point(c, kind == EM_TORSION || (kind != EM_NEGATE && isk_model_urandom(4) == 0));
  }
  BN_free(x);
  BN_free(y);
  return pt;
}

static char *scalar_below_n(const curve_t *c, int kind) {
  BIGNUM *k = kind == EM_ZERO_SCALAR ? bn_word(0) : rand_below(c->n);
  if (kind == EM_SCALAR_RANGE) BN_add(k, k, c->n);
  if (BN_num_bits(k) > 8 * bytes_of(c->n)) BN_copy(k, c->n);
  char *h = bn_to_hex(k, bytes_of(c->n));
  BN_free(k);
  return h;
}

static void gen_e(const curve_t *c, int opcode, int kind) {
  EC_POINT *p = e_kind_point(c, kind);
  int operand_kind = kind == EM_RANGE || kind == EM_OFF_CURVE || kind == EM_ODD_LENGTH ? kind : EM_VALID;
  set_operand(0, e_point_operand(c, p, operand_kind));
  if (opcode == OPC_PADD) {
    EC_POINT *q;
    if (kind == EM_NEGATE) {
      q = EC_POINT_dup(p, c->group);
      EC_POINT_invert(c->group, q, ctx());
    } else if (kind == EM_SAME || kind == EM_ORDER2 || kind == EM_ORDER4) {
      q = EC_POINT_dup(p, c->group);
    } else {
      q = em_random_point(c, kind == EM_TORSION);
    }
    set_operand(1, e_point_operand(c, q, EM_VALID));
    EC_POINT_free(q);
  } else if (opcode == OPC_PMUL) {
    set_operand(1, scalar_below_n(c, kind));
  } else if (opcode == OPC_PMUL2) {
    // s P + t Q with Q = P and t = n - s gives the neutral element for EM_NEGATE
    BIGNUM *s = rand_below(c->n), *t = rand_below(c->n);
    EC_POINT *q = kind == EM_NEGATE ? EC_POINT_dup(p, c->group) : em_random_point(c, kind == EM_TORSION);
    if (kind == EM_NEGATE) BN_mod_sub(t, c->n, s, c->n, ctx());
    set_operand(1, kind == EM_SCALAR_RANGE || kind == EM_ZERO_SCALAR ? scalar_below_n(c, kind)
                                                                       : bn_to_hex(s, bytes_of(c->n)));
    set_operand(2, e_point_operand(c, q, EM_VALID));
    set_operand(3, kind == EM_ZERO_SCALAR ? scalar_below_n(c, kind) : bn_to_hex(t, bytes_of(c->n)));
    EC_POINT_free(q);
    BN_free(s);
    BN_free(t);
  }
  EC_POINT_free(p);
}

// u of M PMUL by kind: a point of the curve, of its twist, 0, or +-1 (order 4 on the curve or the twist)
static void gen_m(const curve_t *c, int kind) {
  BIGNUM *u = BN_new(), *k = BN_new(), *v = BN_new();
  int bits = BN_num_bits(c->p);
  if (kind == EM_ORDER2 || kind == EM_NEUTRAL) {
    BN_zero(u);
  } else if (kind == EM_ORDER4) {
    BN_one(u);
    if (isk_model_urandom(2)) BN_sub(u, c->p, u);
  } else if (kind == EM_TWIST) {
    BIGNUM *rhs = BN_new();
    do {
      BN_free(u);
      u = rand_below(c->p);
      BN_mod_add(rhs, u, c->mont_a, c->p, ctx());
      BN_mod_mul(rhs, rhs, u, c->p, ctx());
      BN_add_word(rhs, 1);
      BN_mod_mul(rhs, rhs, u, c->p, ctx());
    } while (is_square(rhs, c->p));
    BN_free(rhs);
  } else {
    EC_POINT *pt = em_random_point(c, kind == EM_TORSION || isk_model_urandom(4) == 0);
    if (!w_to_mont(c, c->group, c->mont_b, pt, u, v)) BN_zero(u);
    EC_POINT_free(pt);
  }
  if (kind == EM_RANGE) {
    BN_add(u, u, c->p);
    if (BN_num_bits(u) > 8 * bytes_of(c->p)) BN_copy(u, c->p);
  }

  // k of up to bitlen(p) bits, n for EM_NEGATE (u of [n] G is infinity), bitlen(p) + 1 bits out of range
  BN_zero(k);
  for (int i = 0; i < bits; i++)
    if (isk_model_urandom(2)) BN_set_bit(k, i);
  if (kind == EM_NEGATE) {
    BN_copy(k, c->n);
    BN_mul_word(k, 1 + isk_model_urandom(3));
    BN_copy(u, c->gx);
  }
  if (kind == EM_ZERO_SCALAR) BN_zero(k);
  if (kind == EM_SAME) BN_one(k);
  if (kind == EM_SCALAR_RANGE) BN_set_bit(k, bits);
  set_operand(0, bn_to_hex(u, bytes_of(c->p)));
  set_operand(1, bn_to_hex(k, (BN_num_bits(k) + 7) / 8 > bytes_of(c->p) ? bytes_of(c->p) + 1 : bytes_of(c->p)));
  BN_free(u);
  BN_free(k);
  BN_free(v);
}

// Encode an E point given on the Weierstrass model with y moved up by p, when it fits in 255 bits
static int encode_high(const curve_t *c, const EC_POINT *pt, unsigned char out[32]) {
  BIGNUM *x = BN_new(), *y = BN_new();
  w_to_em(c, pt, x, y);
  BN_add(y, y, c->p);
  int fits = BN_num_bits(y) <= 255;
  if (fits) {
    BN_bn2lebinpad(y, out, 32);
    if (BN_is_odd(x)) out[31] |= 0x80;
  }
  BN_free(x);
  BN_free(y);
  return fits;
}

// S = r + k a mod n with k = SHA-512(R, A, M) mod n
static BIGNUM *ed_response(const curve_t *c, const unsigned char r_enc[32], const unsigned char a_enc[32],
                           const unsigned char *m, int mlen, const BIGNUM *r, const BIGNUM *a) {
  unsigned char h[64];
  sha512_of(r_enc, 32, a_enc, 32, m, mlen, h);
  BIGNUM *k = le_value(h, 64), *s = BN_new();
  BN_nnmod(k, k, c->n, ctx());
  BN_mod_mul(s, k, a, c->n, ctx());
  BN_mod_add(s, s, r, c->n, ctx());
  BN_free(k);
  return s;
}

static void gen_ed_verify(const curve_t *c, int kind) {
  int mlen = isk_model_urandom(4) ? isk_model_urandom(80) : isk_model_urandom(300);
  unsigned char *m = (unsigned char *)malloc(mlen + 1), a_enc[32], r_enc[32], sig[65], digest[65];
  rng_bytes(m, mlen);
  BIGNUM *a = rand_nonzero_below(c->n), *r = rand_nonzero_below(c->n), *s;
  EC_POINT *g = em_to_w(c, c->gx, c->gy), *pa = point_mul(c, g, a), *pr = point_mul(c, g, r);

  // Public key A
  if (kind == ED_A_SMALL || kind == ED_A_HIGH || kind == ED_A_X0_SIGN) {
    BN_zero(a);
    EC_POINT_free(pa);
    pa = kind == ED_A_SMALL ? em_small_point(c, 0) : EC_POINT_new(c->group);
    if (kind != ED_A_SMALL) EC_POINT_set_to_infinity(c->group, pa);
  }
  if (kind == ED_A_MIXED) {
    EC_POINT *t = em_small_point(c, 1);
    EC_POINT_add(c->group, pa, pa, t, ctx());
    EC_POINT_free(t);
  }
  encode_point(c, pa, a_enc);
  if (kind == ED_A_HIGH) {
    // The neutral element as y = p + 1, or the point (sqrt(-1), 0) of order 4 as y = p
    if (isk_model_urandom(2)) {
      BIGNUM *root = sqrt_minus_one(c->p), *zero = bn_word(0);
      EC_POINT_free(pa);
      pa = em_to_w(c, root, zero);
      BN_free(root);
      BN_free(zero);
    }
    if (!encode_high(c, pa, a_enc)) encode_point(c, pa, a_enc);
  }
  if (kind == ED_A_X0_SIGN) a_enc[31] |= 0x80;
  if (kind == ED_A_BAD) {
    // Draw y until (y^2 - 1) / (d y^2 + 1) is not a square
    do {
      rng_bytes(a_enc, 32);
      a_enc[31] &= 0x7f;
      EC_POINT *probe = decode_point(c, a_enc);
      if (!probe) break;
      EC_POINT_free(probe);
    } while (1);
    if (isk_model_urandom(2)) a_enc[31] |= 0x80;
  }

  // Nonce point R
  if (kind == ED_R_SMALL) {
    EC_POINT *t = em_small_point(c, 1);
    EC_POINT_add(c->group, pr, pr, t, ctx());
    EC_POINT_free(t);
  }
  encode_point(c, pr, r_enc);
  if (kind == ED_R_IDENTITY || kind == ED_R_HIGH) {
    EC_POINT_set_to_infinity(c->group, pr);
    BN_zero(r);
    encode_point(c, pr, r_enc);
    if (kind == ED_R_HIGH) encode_high(c, pr, r_enc);
  }
  if (kind == ED_BAD_R) r_enc[isk_model_urandom(31)] ^= (unsigned char)(1 << isk_model_urandom(8));

  // S; a key of unknown logarithm signs with R = [S] B and S random
  if (kind == ED_A_SMALL || kind == ED_A_HIGH || kind == ED_A_X0_SIGN || kind == ED_A_BAD) {
    s = rand_below(c->n);
    EC_POINT_free(pr);
    pr = point_mul(c, g, s);
    encode_point(c, pr, r_enc);
  } else {
    s = ed_response(c, r_enc, a_enc, m, mlen, r, a);
  }
  if (kind == ED_BAD_S) BN_mod_add(s, s, BN_value_one(), c->n, ctx());
  if (kind == ED_S_EQ_L) BN_copy(s, c->n);
  if (kind == ED_S_ABOVE_L) {
    BN_add(s, s, c->n);
    if (BN_num_bits(s) > 256 || isk_model_urandom(4) == 0) {
      BN_zero(s);
      BN_set_bit(s, 256);
      BN_sub_word(s, 1 + isk_model_urandom(1000));
    }
  }
  memcpy(sig, r_enc, 32);
  BN_bn2lebinpad(s, sig + 32, 32);

  // Digest over the operands as sent; the message changes after signing for ED_BAD_MESSAGE
  if (kind == ED_BAD_MESSAGE) {
    if (mlen == 0) {
      free(m);
      m = (unsigned char *)malloc(2);
      mlen = 1;
      m[0] = 0;
    }
    m[isk_model_urandom(mlen)] ^= (unsigned char)(1 << isk_model_urandom(8));
  }
  sha512_of(sig, 32, a_enc, 32, m, mlen, digest);
  char *digest_hex = bytes_to_hex(digest, 64);
  ed_remember(digest_hex, m, mlen);
  int alen = 32, slen = 64, dlen = 64;
  if (kind == ED_LEN_A) alen = isk_model_urandom(2) ? 31 : 33;
  if (kind == ED_LEN_SIG) slen = isk_model_urandom(2) ? 63 : 65;
  if (kind == ED_LEN_DIGEST) dlen = isk_model_urandom(2) ? 32 : 65;
  unsigned char wide_a[33], wide_sig[65], wide_digest[65];
  memcpy(wide_a, a_enc, 32);
  wide_a[32] = 0;
  memcpy(wide_sig, sig, 64);
  wide_sig[64] = 0;
  memcpy(wide_digest, digest, 64);
  wide_digest[64] = 0;
  set_operand(0, bytes_to_hex(wide_a, alen));
  set_operand(1, bytes_to_hex(wide_sig, slen));
  set_operand(2, dlen == 64 ? digest_hex : bytes_to_hex(wide_digest, dlen));
  if (dlen != 64) free(digest_hex);
  set_string(&ed_message_hex, bytes_to_hex(m, mlen));
  EC_POINT_free(g);
  EC_POINT_free(pa);
  EC_POINT_free(pr);
  BN_free(a);
  BN_free(r);
  BN_free(s);
  free(m);
}

// Message of the last generated ED_VERIFY, for the log
const char *isk_model_ed_message(void) { return ed_message_hex ? ed_message_hex : ""; }

static void gen_em(const curve_t *c, int opcode, int kind) {
  gen_hit = 1;
  for (int i = 0; i < MAX_OPERANDS; i++) set_operand(i, strdup(""));
  switch (opcode) {
    case OPC_CTX_LOAD:
      set_operand(0, bn_to_hex(c->p, bytes_of(c->p)));
      set_operand(1, bn_to_hex(c->coef, bytes_of(c->p)));
      set_operand(2, pair_hex(c->gx, c->gy, bytes_of(c->p)));
      set_operand(3, bn_to_hex(c->n, bytes_of(c->n)));
      break;
    case OPC_ED_VERIFY: gen_ed_verify(c, kind); break;
    case OPC_PMUL:
      if (c->form == FORM_M) {
        gen_m(c, kind);
        break;
      }
      gen_e(c, opcode, kind);
      break;
    case OPC_PADD:
    case OPC_PDBL:
    case OPC_PCHECK:
    case OPC_PMUL2: gen_e(c, opcode, kind); break;
    default: {
      const BIGNUM *m = c->p;
      set_operand(0, field_value(m, GEN_VALID));
      set_operand(1, field_value(m, GEN_VALID));
      break;
    }
  }
}

// CTX_LOAD operands of an E or M curve with one fault; returns the cofactor to send, and
// isk_model_em_load_form the FORM value
enum {
  LOAD_GOOD = 0,
  LOAD_FORM3 = 1,
  LOAD_P_EVEN = 2,
  LOAD_P_3MOD4 = 3,
  LOAD_COEF_ZERO = 4,
  LOAD_D_MINUS1 = 5,
  LOAD_D_SQUARE = 6,
  LOAD_COEF_HIGH = 7,
  LOAD_GX_HIGH = 8,
  LOAD_OFF_CURVE = 9,
  LOAD_N_PLUS2 = 10,
  LOAD_H_ZERO = 11,
  LOAD_H_OTHER = 12,
  LOAD_A_TWO = 13,
  LOAD_N_SHORT = 14,
  LOAD_N_WIDE = 15,
  LOAD_G_ODD = 16,
  LOAD_OTHER_FORM = 17,
  LOAD_FAULTS = 18
};
static int fault_form;

int isk_model_em_load_form(void) { return fault_form; }

int isk_model_em_load_fault(int handle, int which) {
  const curve_t *c = &curves[handle];
  int h = c->cofactor, width = bytes_of(c->p);
  BIGNUM *v = BN_new();
  gen_em(c, OPC_CTX_LOAD, 0);
  fault_form = which == LOAD_FORM3 ? 3 : which == LOAD_OTHER_FORM ? (c->form == FORM_E ? FORM_M : FORM_E) : c->form;
  switch (which) {
    case LOAD_P_EVEN:
      BN_copy(v, c->p);
      BN_add_word(v, 1);
      set_operand(0, bn_to_hex(v, width));
      break;
    case LOAD_P_3MOD4:
      BN_copy(v, c->p);
      BN_add_word(v, 2);
      set_operand(0, bn_to_hex(v, width));
      break;
    case LOAD_COEF_ZERO: BN_zero(v); set_operand(1, bn_to_hex(v, width)); break;
    case LOAD_D_MINUS1:
      BN_sub(v, c->p, BN_value_one());
      set_operand(1, bn_to_hex(v, width));
      break;
    case LOAD_D_SQUARE: BN_set_word(v, 4); set_operand(1, bn_to_hex(v, width)); break;
    case LOAD_A_TWO:
      BN_set_word(v, 2);
      if (isk_model_urandom(2)) BN_sub(v, c->p, v);
      set_operand(1, bn_to_hex(v, width));
      break;
    case LOAD_COEF_HIGH:
    case LOAD_GX_HIGH:
      BN_add(v, which == LOAD_COEF_HIGH ? c->coef : c->gx, c->p);
      if (BN_num_bits(v) > 8 * width) BN_copy(v, c->p);
      if (which == LOAD_COEF_HIGH)
        set_operand(1, bn_to_hex(v, width));
      else
        set_operand(2, concat_hex(bn_to_hex(v, width), bn_to_hex(c->gy, width)));
      break;
    case LOAD_OFF_CURVE:
      BN_copy(v, c->gy);
      BN_add_word(v, 1);
      BN_nnmod(v, v, c->p, ctx());
      set_operand(2, concat_hex(bn_to_hex(c->gx, width), bn_to_hex(v, width)));
      break;
    case LOAD_N_PLUS2:
      BN_copy(v, c->n);
      BN_add_word(v, 2);
      set_operand(3, bn_to_hex(v, bytes_of(v)));
      break;
    case LOAD_N_SHORT:
      BN_rshift(v, c->n, BN_num_bits(c->n) - 159);
      BN_set_bit(v, 0);
      set_operand(3, bn_to_hex(v, bytes_of(v)));
      break;
    case LOAD_N_WIDE:
      BN_zero(v);
      BN_set_bit(v, BN_num_bits(c->p) + 1);
      BN_add_word(v, 1);
      set_operand(3, bn_to_hex(v, bytes_of(v)));
      break;
    case LOAD_G_ODD: set_operand(2, concat_hex(strdup("00"), strdup(gen_operand[2]))); break;
    case LOAD_H_ZERO: h = 0; break;
    case LOAD_H_OTHER: h = c->form == FORM_M ? (h == 4 ? 8 : 4) : 7; break;
    default: break;
  }
  BN_free(v);
  return h;
}

// SHA-512(R, A, M) of an ED_VERIFY, remembering M for EVP; strings are hex, R the first 32 bytes of sig_hex
const char *isk_model_ed_digest(const char *sig_hex, const char *a_hex, const char *m_hex) {
  int slen, alen, mlen;
  unsigned char *s = hex_to_bytes(sig_hex, &slen), *a = hex_to_bytes(a_hex, &alen), *m = hex_to_bytes(m_hex, &mlen);
  unsigned char digest[64];
  sha512_of(s, slen < 32 ? slen : 32, a, alen, m, mlen, digest);
  set_string(&ed_message_hex, bytes_to_hex(digest, 64));
  ed_remember(ed_message_hex, m, mlen);
  free(s);
  free(a);
  free(m);
  return ed_message_hex;
}

// Self-check against OpenSSL's own ECDSA and point functions
#ifdef ISK_MODEL_SELFTEST
static int failures, checks;

static void expect(int cond, const char *what, const char *curve, int detail) {
  checks++;
  if (!cond) {
    failures++;
    printf("FAIL %s on %s (%d)\n", what, curve, detail);
  }
}

static int openssl_verify(int nid, const char *key, const char *sig, const char *digest) {
  EC_KEY *ek = EC_KEY_new_by_curve_name(nid);
  const EC_GROUP *g = EC_KEY_get0_group(ek);
  operand_t q = parse_operand(key, 2), rs = parse_operand(sig, 2);
  EC_POINT *pt = EC_POINT_new(g);
  int ok = -1;
  if (EC_POINT_set_affine_coordinates(g, pt, q.value[0], q.value[1], ctx()) && EC_KEY_set_public_key(ek, pt)) {
    ECDSA_SIG *es = ECDSA_SIG_new();
    ECDSA_SIG_set0(es, BN_dup(rs.value[0]), BN_dup(rs.value[1]));
    int len;
    unsigned char *d = hex_to_bytes(digest, &len);
    ok = ECDSA_do_verify(d, len, es, ek);
    free(d);
    ECDSA_SIG_free(es);
  }
  EC_POINT_free(pt);
  EC_KEY_free(ek);
  free_operand(&q);
  free_operand(&rs);
  return ok;
}

static void check_curve(int idx) {
  int h = isk_model_curve_named(idx);
  const char *name = isk_model_curve_name(idx);
  curve_t *c = &curves[h];
  static const int kinds[] = {GEN_VALID,     GEN_R_ZERO,    GEN_S_ZERO, GEN_R_EQ_N,   GEN_S_GE_N,
                              GEN_FLIP_SIG,  GEN_FLIP_DIGEST, GEN_FORGED_R, GEN_FORGED_PN, GEN_INFINITY,
                              GEN_P_EQ_Q,    GEN_Q_EQ_G,    GEN_Q_NEG_G, GEN_PADDED,   GEN_X_GE_N,
                              GEN_WIDE};
  static const int digest_lengths[] = {20, 28, 32, 48, 64, 66, 80};
  expect(c->order_certain, "group order certainly n", name, 0);

  // Load the parameters through CTX_LOAD
  isk_model_gen(h, OPC_CTX_LOAD, 0, 0, 0);
  expect(isk_model_predict(-1, OPC_CTX_LOAD, 0, gen_operand[0], gen_operand[1], gen_operand[2], gen_operand[3]) ==
             ST_OK,
         "ctx_load", name, 0);
  expect(isk_model_curve_same(load_handle, h), "ctx_load handle", name, 0);

  // Verify against ECDSA_do_verify
  for (unsigned i = 0; i < sizeof kinds / sizeof kinds[0]; i++) {
    for (unsigned j = 0; j < sizeof digest_lengths / sizeof digest_lengths[0]; j++) {
      int kind = kinds[i];
      if (kind == GEN_X_GE_N && j > 0) continue;
      isk_model_gen(h, OPC_VERIFY, 0, kind, digest_lengths[j]);
      int st = isk_model_predict(h, OPC_VERIFY, 0, gen_operand[0], gen_operand[1], gen_operand[2], "");
      int want_ok = kind == GEN_VALID || kind == GEN_P_EQ_Q || kind == GEN_Q_EQ_G || kind == GEN_Q_NEG_G ||
                    kind == GEN_PADDED || kind == GEN_X_GE_N;
      expect(st == (want_ok ? ST_OK : ST_SIG_INVALID), "verify status", name, kind);
      if (kind == GEN_PADDED) continue;
      int os = openssl_verify(c->nid, gen_operand[0], gen_operand[1], gen_operand[2]);
      expect((os == 1) == (st == ST_OK), "ECDSA_do_verify agreement", name, kind);
    }
  }

  // Key checks
  isk_model_gen(h, OPC_VERIFY, 0, GEN_OFF_CURVE, 32);
  expect(isk_model_predict(h, OPC_VERIFY, 0, gen_operand[0], gen_operand[1], gen_operand[2], "") == ST_NOT_ON_CURVE,
         "off-curve key", name, 0);
  isk_model_gen(h, OPC_VERIFY, 0, GEN_Q_RANGE, 32);
  expect(isk_model_predict(h, OPC_VERIFY, 0, gen_operand[0], gen_operand[1], gen_operand[2], "") == ST_RANGE,
         "key range", name, 0);

  // Point multiplication against EC_POINT_mul
  for (int i = 0; i < 4; i++) {
    isk_model_gen(h, OPC_PMUL2, 0, GEN_VALID, 0);
    int st = isk_model_predict(h, OPC_PMUL2, 0, gen_operand[0], gen_operand[1], gen_operand[2], gen_operand[3]);
    EC_GROUP *ng = EC_GROUP_new_by_curve_name(c->nid);
    operand_t p = parse_operand(gen_operand[0], 2), s = parse_operand(gen_operand[1], 1);
    operand_t q = parse_operand(gen_operand[2], 2), t = parse_operand(gen_operand[3], 1);
    EC_POINT *pts[2] = {EC_POINT_new(ng), EC_POINT_new(ng)}, *r = EC_POINT_new(ng);
    EC_POINT_set_affine_coordinates(ng, pts[0], p.value[0], p.value[1], ctx());
    EC_POINT_set_affine_coordinates(ng, pts[1], q.value[0], q.value[1], ctx());
    EC_POINT_mul(ng, r, NULL, pts[0], s.value[0], ctx());
    EC_POINT *r2 = EC_POINT_new(ng);
    EC_POINT_mul(ng, r2, NULL, pts[1], t.value[0], ctx());
    EC_POINT_add(ng, r, r, r2, ctx());
    BIGNUM *x = BN_new(), *y = BN_new();
    EC_POINT_get_affine_coordinates(ng, r, x, y, ctx());
    char *want = pair_hex(x, y, bytes_of(c->p));
    expect(st == ST_OK && !strcmp(want, result_hex), "pmul2 against EC_POINT_mul", name, i);
    free(want);
    BN_free(x);
    BN_free(y);
    EC_POINT_free(pts[0]);
    EC_POINT_free(pts[1]);
    EC_POINT_free(r);
    EC_POINT_free(r2);
    EC_GROUP_free(ng);
    free_operand(&p);
    free_operand(&s);
    free_operand(&q);
    free_operand(&t);
  }
  isk_model_gen(h, OPC_PADD, 0, GEN_NEGATED, 0);
  expect(isk_model_predict(h, OPC_PADD, 0, gen_operand[0], gen_operand[1], "", "") == ST_INFINITY, "P + -P", name, 0);
  isk_model_gen(h, OPC_PMUL2, 0, GEN_INFINITY, 0);
  expect(isk_model_predict(h, OPC_PMUL2, 0, gen_operand[0], gen_operand[1], gen_operand[2], gen_operand[3]) ==
             ST_INFINITY,
         "s P + (n - s) P", name, 0);

  // Point operand and scalar faults, one at a time
  static const int point_ops[] = {OPC_PADD, OPC_PDBL, OPC_PCHECK, OPC_KEY_CHECK, OPC_PMUL, OPC_PMUL2};
  for (unsigned i = 0; i < sizeof point_ops / sizeof point_ops[0]; i++) {
    int op = point_ops[i];
    int scalar = op == OPC_PMUL || op == OPC_PMUL2;
    for (int round = 0; round < 2; round++) {
      isk_model_gen(h, op, 0, GEN_OFF_CURVE, 0);
      expect(isk_model_predict(h, op, 0, gen_operand[0], gen_operand[1], gen_operand[2], gen_operand[3]) ==
                 ST_NOT_ON_CURVE,
             "point off curve", name, op);
      isk_model_gen(h, op, 0, GEN_Q_RANGE, 0);
      expect(isk_model_predict(h, op, 0, gen_operand[0], gen_operand[1], gen_operand[2], gen_operand[3]) == ST_RANGE,
             "point coordinate range", name, op);
      isk_model_gen(h, op, 0, GEN_WIDE, 0);
      expect(isk_model_predict(h, op, 0, gen_operand[0], gen_operand[1], gen_operand[2], gen_operand[3]) == ST_RANGE,
             "wide operand", name, op);
      isk_model_gen(h, op, 0, GEN_MAX, 0);
      expect(isk_model_predict(h, op, 0, gen_operand[0], gen_operand[1], gen_operand[2], gen_operand[3]) ==
                 (scalar ? ST_RANGE : ST_OK),
             "scalar equal to n", name, op);
    }
  }

  // k P against EC_POINT_mul on the named group
  for (int i = 0; i < 2; i++) {
    isk_model_gen(h, OPC_PMUL, 0, GEN_VALID, 0);
    int st = isk_model_predict(h, OPC_PMUL, 0, gen_operand[0], gen_operand[1], "", "");
    EC_GROUP *ng = EC_GROUP_new_by_curve_name(c->nid);
    operand_t p = parse_operand(gen_operand[0], 2), k = parse_operand(gen_operand[1], 1);
    EC_POINT *pt = EC_POINT_new(ng), *r = EC_POINT_new(ng);
    EC_POINT_set_affine_coordinates(ng, pt, p.value[0], p.value[1], ctx());
    EC_POINT_mul(ng, r, NULL, pt, k.value[0], ctx());
    BIGNUM *x = BN_new(), *y = BN_new();
    EC_POINT_get_affine_coordinates(ng, r, x, y, ctx());
    char *want = pair_hex(x, y, bytes_of(c->p));
    expect(st == ST_OK && !strcmp(want, result_hex), "pmul against EC_POINT_mul", name, i);
    free(want);
    BN_free(x);
    BN_free(y);
    EC_POINT_free(pt);
    EC_POINT_free(r);
    EC_GROUP_free(ng);
    free_operand(&p);
    free_operand(&k);
  }

  // Field operand range, zero inverse and wide exponents
  for (int f = 0; f < 2; f++) {
    const BIGNUM *m = f ? c->n : c->p;
    static const int field_ops[] = {OPC_FADD, OPC_FSUB, OPC_FMUL, OPC_FSQR, OPC_FINV, OPC_FEXP};
    for (unsigned i = 0; i < sizeof field_ops / sizeof field_ops[0]; i++) {
      isk_model_gen(h, field_ops[i], f, GEN_WIDE, 0);
      expect(isk_model_predict(h, field_ops[i], f, gen_operand[0], gen_operand[1], "", "") == ST_RANGE,
             "wide field operand", name, field_ops[i]);
      isk_model_gen(h, field_ops[i], f, GEN_Q_RANGE, 0);
      expect(isk_model_predict(h, field_ops[i], f, gen_operand[0], gen_operand[1], "", "") == ST_RANGE,
             "field operand equal to m", name, field_ops[i]);
    }
    isk_model_gen(h, OPC_FINV, f, GEN_ZERO, 0);
    expect(isk_model_predict(h, OPC_FINV, f, gen_operand[0], "", "", "") == ST_RANGE, "inverse of zero", name, f);
    isk_model_gen(h, OPC_FEXP, f, GEN_MAX, 0);
    int st = isk_model_predict(h, OPC_FEXP, f, gen_operand[0], gen_operand[1], "", "");
    operand_t a = parse_operand(gen_operand[0], 1), e = parse_operand(gen_operand[1], 1);
    BIGNUM *want = BN_new();
    BN_mod_exp(want, a.value[0], e.value[0], m, ctx());
    char *want_hex = bn_to_hex(want, bytes_of(m));
    expect(BN_cmp(e.value[0], m) > 0 && st == ST_OK && !strcmp(want_hex, result_hex), "exponent above m", name, f);
    free(want_hex);
    BN_free(want);
    free_operand(&a);
    free_operand(&e);
  }
  if (BN_mod_word(c->p, 4) == 3) {
    isk_model_gen(h, OPC_DECOMPRESS, 0, GEN_WIDE, 0);
    expect(isk_model_predict(h, OPC_DECOMPRESS, 0, gen_operand[0], "", "", "") == ST_RANGE, "wide x", name, 0);
  }

  // Field inverse and square root
  for (int f = 0; f < 2; f++) {
    const BIGNUM *m = f ? c->n : c->p;
    isk_model_gen(h, OPC_FINV, f, GEN_VALID, 0);
    int st = isk_model_predict(h, OPC_FINV, f, gen_operand[0], "", "", "");
    operand_t a = parse_operand(gen_operand[0], 1), r = parse_operand(result_hex, 1);
    BN_mod_mul(r.value[0], r.value[0], a.value[0], m, ctx());
    expect(st == ST_OK && BN_is_one(r.value[0]), "finv", name, f);
    free_operand(&a);
    free_operand(&r);
  }
  if (BN_mod_word(c->p, 4) == 3) {
    EC_POINT *g = generator(c);
    char *gh = point_hex(c, g);
    gh[2 * bytes_of(c->p)] = 0;
    int st = isk_model_predict(h, OPC_DECOMPRESS, BN_is_odd(c->gy) ? FLAG_Y_ODD : 0, gh, "", "", "");
    char *full = point_hex(c, g);
    expect(st == ST_OK && !strcmp(result_hex, full), "decompress G", name, 0);
    free(gh);
    free(full);
    EC_POINT_free(g);
  }
  printf("model self-check %-24s p %3d bits, n %3d bits\n", name, BN_num_bits(c->p), BN_num_bits(c->n));
}

// Build F checks against ECDSA_do_sign_ex, ECDH_compute_key and EC_POINT_mul on the named group
static BIGNUM *stream_value(long offset, const BIGNUM *m) {
  int words = (BN_num_bits(m) + 127) / 64;
  BIGNUM *v = BN_new(), *w = BN_new();
  for (int i = words - 1; i >= 0; i--) {
    BN_lshift(v, v, 64);
    BN_set_word(w, (BN_ULONG)arrived[offset + i]);
    BN_add(v, v, w);
  }
  for (int b = BN_num_bits(m) + 64; b < 64 * words; b++) BN_clear_bit(v, b);
  BN_mod(v, v, m, ctx());
  BN_free(w);
  return v;
}

static void feed_words(int count) {
  for (int i = 0; i < count; i++) isk_model_rng_arrive(isk_model_rng_draw());
}

static void feed_hex(const char *hex) {
  int len;
  unsigned char *b = hex_to_bytes(hex, &len);
  for (int i = len / 8 - 1; i >= 0; i--) {
    uint64_t w = 0;
    for (int j = 0; j < 8; j++) w = w << 8 | b[8 * i + j];
    isk_model_rng_arrive((long long)w);
  }
  free(b);
}

static char *openssl_sign(int nid, const BIGNUM *d, const BIGNUM *k, const char *digest) {
  EC_KEY *ek = EC_KEY_new_by_curve_name(nid);
  const EC_GROUP *g = EC_KEY_get0_group(ek);
  EC_KEY_set_private_key(ek, d);
  EC_POINT *pub = EC_POINT_new(g), *kg = EC_POINT_new(g);
  EC_POINT_mul(g, pub, d, NULL, NULL, ctx());
  EC_KEY_set_public_key(ek, pub);
  EC_POINT_mul(g, kg, k, NULL, NULL, ctx());
  BIGNUM *r = BN_new(), *kinv = BN_new();
  EC_POINT_get_affine_coordinates(g, kg, r, NULL, ctx());
  BN_nnmod(r, r, EC_GROUP_get0_order(g), ctx());
  BN_mod_inverse(kinv, k, EC_GROUP_get0_order(g), ctx());
  int len;
  unsigned char *dg = hex_to_bytes(digest, &len);
  ECDSA_SIG *sig = ECDSA_do_sign_ex(dg, len, kinv, r, ek);
  const BIGNUM *sr, *ss;
  ECDSA_SIG_get0(sig, &sr, &ss);
  int nb = bytes_of(EC_GROUP_get0_order(g));
  char *hex = concat_hex(bn_to_hex(sr, nb), bn_to_hex(ss, nb));
  free(dg);
  ECDSA_SIG_free(sig);
  EC_POINT_free(pub);
  EC_POINT_free(kg);
  BN_free(r);
  BN_free(kinv);
  EC_KEY_free(ek);
  return hex;
}

static void check_keyed(int idx) {
  int h = isk_model_curve_named(idx);
  const char *name = isk_model_curve_name(idx);
  curve_t *c = &curves[h];
  int nid = c->nid;
  int words = draw_words(c->n);
  isk_model_set_full(1);
  isk_model_key_clear();

  // Status of empty, invalid and valid slots
  static const int key_status[] = {ST_OK, ST_OK, ST_OK, ST_KEY_INVALID, ST_KEY_INVALID, ST_KEY_INVALID, ST_OK};
  isk_model_gen(h, OPC_SIGN, 0, GEN_VALID, 32);
  isk_model_set_slot(5);
  expect(isk_model_predict(h, OPC_SIGN, 0, gen_operand[0], "", "", "") == ST_KEY_EMPTY, "empty slot", name, 0);
  for (int kind = 0; kind < 7; kind++) {
    isk_model_key_set(5, isk_model_gen_key(h, kind));
    expect(isk_model_predict(h, OPC_SIGN, 0, gen_operand[0], "", "", "") == key_status[kind], "key status", name,
           kind);
  }
  isk_model_gen(h, OPC_ECDH, 0, GEN_OFF_CURVE, 0);
  isk_model_key_set(5, isk_model_gen_key(h, 0));
  expect(isk_model_predict(h, OPC_ECDH, 0, gen_operand[0], "", "", "") == ST_NOT_ON_CURVE, "peer off curve", name, 0);
  isk_model_gen(h, OPC_ECDH, 0, GEN_Q_RANGE, 0);
  expect(isk_model_predict(h, OPC_ECDH, 0, gen_operand[0], "", "", "") == ST_RANGE, "peer range", name, 0);
  isk_model_key_clear();
  expect(isk_model_predict(h, OPC_ECDH, 0, gen_operand[0], "", "", "") == ST_RANGE, "peer range, empty slot", name,
         0);
  expect((isk_model_allowed(ST_RANGE) & (1 << ST_RANGE | 1 << ST_KEY_EMPTY)) == (1 << ST_RANGE | 1 << ST_KEY_EMPTY),
         "both faults allowed", name, 0);

  // SIGN with keys 1, n - 1 and random, a zero draw forcing a redraw in the last round
  for (int round = 0; round < 4; round++) {
    isk_model_set_slot(round);
    int id = isk_model_key_set(round, isk_model_gen_key(h, round < 3 ? round : 0));
    BIGNUM *d = BN_dup(key_records[id].d);
    isk_model_gen(h, OPC_SIGN, 0, GEN_VALID, round == 0 ? 20 : 66);
    char *digest = strdup(gen_operand[0]);
    expect(isk_model_predict(h, OPC_SIGN, 0, digest, "", "", "") == ST_OK, "sign status", name, round);
    feed_words(1 + round);
    long lo = arrived_total;
    if (round == 3) feed_hex(isk_model_zero_draw(h, 1));
    long at = arrived_total;
    feed_words(words + 8);
    BIGNUM *k = stream_value(at, c->n);
    char *sig = openssl_sign(nid, d, k, digest);
    expect(!isk_model_check_sign(h, id, digest, sig, lo > 3 ? lo - 3 : 0, arrived_total), "sign check", name, round);
    expect(isk_model_match_offset() == at && isk_model_redraw() == (round == 3), "nonce offset", name, round);
    expect(isk_model_check_sign(h, id, digest, sig, at + 1, arrived_total) != 0, "wrong window", name, round);
    sig[strlen(sig) - 1] ^= 1;
    expect(isk_model_check_sign(h, id, digest, sig, -1, 0) != 0, "s flipped", name, round);
    free(sig);
    free(digest);
    BN_free(d);
    BN_free(k);
  }

  // ECDH against ECDH_compute_key
  for (int round = 0; round < 2; round++) {
    isk_model_set_slot(7);
    int id = isk_model_key_set(7, isk_model_gen_key(h, round ? 2 : 0));
    isk_model_gen(h, OPC_ECDH, 0, GEN_VALID, 0);
    expect(isk_model_predict(h, OPC_ECDH, 0, gen_operand[0], "", "", "") == ST_OK, "ecdh status", name, round);
    EC_KEY *ek = EC_KEY_new_by_curve_name(nid);
    const EC_GROUP *g = EC_KEY_get0_group(ek);
    EC_KEY_set_private_key(ek, key_records[id].d);
    operand_t q = parse_operand(gen_operand[0], 2);
    EC_POINT *pq = EC_POINT_new(g);
    EC_POINT_set_affine_coordinates(g, pq, q.value[0], q.value[1], ctx());
    unsigned char secret[80];
    int len = ECDH_compute_key(secret, sizeof secret, pq, ek, NULL);
    char *want = bytes_to_hex(secret, len > 0 ? len : 0);
    expect(len == bytes_of(c->p) && !isk_model_check_ecdh(h, id, gen_operand[0], want), "ecdh check", name, round);
    want[0] = want[0] == '0' ? '1' : '0';
    expect(isk_model_check_ecdh(h, id, gen_operand[0], want) != 0, "ecdh flipped", name, round);
    free(want);
    free_operand(&q);
    EC_POINT_free(pq);
    EC_KEY_free(ek);
  }

  // KEYGEN, then SIGN with the generated key
  isk_model_set_slot(9);
  expect(isk_model_predict(h, OPC_KEYGEN, 0, "", "", "", "") == ST_OK, "keygen status", name, 0);
  int id = isk_model_predicted_key();
  expect(isk_model_key_id(9) == id && id >= 0, "keygen slot", name, 0);
  long lo = arrived_total;
  feed_words(2);
  long at = arrived_total;
  feed_words(words + 6);
  BIGNUM *d = stream_value(at, c->n), *qx = BN_new(), *qy = BN_new();
  EC_GROUP *ng = EC_GROUP_new_by_curve_name(nid);
  EC_POINT *q = EC_POINT_new(ng);
  EC_POINT_mul(ng, q, d, NULL, NULL, ctx());
  EC_POINT_get_affine_coordinates(ng, q, qx, qy, ctx());
  char *qhex = pair_hex(qx, qy, bytes_of(c->p));
  expect(!isk_model_check_keygen(h, id, qhex, lo, arrived_total), "keygen check", name, 0);
  expect(isk_model_match_offset() == at && key_records[id].d && !BN_cmp(key_records[id].d, d), "keygen key", name, 0);
  isk_model_gen(h, OPC_SIGN, 0, GEN_VALID, 48);
  expect(isk_model_predict(h, OPC_SIGN, 0, gen_operand[0], "", "", "") == ST_OK, "sign after keygen", name, 0);
  BIGNUM *k = rand_nonzero_below(c->n);
  char *sig = openssl_sign(nid, d, k, gen_operand[0]);
  expect(!isk_model_check_sign(h, id, gen_operand[0], sig, -1, 0), "sign with generated key", name, 0);
  qhex[strlen(qhex) - 1] ^= 1;
  expect(isk_model_check_keygen(h, id, qhex, -1, 0) != 0, "keygen Q off curve", name, 0);
  free(sig);
  free(qhex);
  BN_free(k);
  BN_free(d);
  BN_free(qx);
  BN_free(qy);
  EC_POINT_free(q);
  EC_GROUP_free(ng);

  // Build V refuses the keyed opcodes
  isk_model_set_full(0);
  expect(isk_model_predict(h, OPC_KEYGEN, 0, "", "", "", "") == ST_BAD_OPCODE, "keygen in build V", name, 0);
  printf("model self-check %-24s sign, ecdh and keygen\n", name);
}

// Directed build F cases: an r of zero from a generator at x = 0, a digest that makes s zero, and a point of
// order two at the origin
static void check_directed(void) {
  const char *name = "prime256v1";
  int named = isk_model_curve_named(isk_model_curve_index(name));
  expect(isk_model_curve_moved(isk_model_curve_named(isk_model_curve_index("secp256k1")), "00") < 0,
         "no point at x = 0", "secp256k1", 0);
  int h = isk_model_curve_moved(named, "00");
  expect(h >= 0 && BN_is_zero(curves[h].gx), "G at x = 0", name, 0);
  if (h < 0) return;
  const curve_t *c = &curves[h];
  int words_n = draw_words(c->n), words_p = draw_words(c->p);
  isk_model_set_full(1);
  isk_model_key_clear();
  int id = isk_model_key_set(0, isk_model_gen_key(h, 0));
  char *digest = strdup("00112233445566778899aabbccddeeff00112233445566778899aabbccddeeff");
  char *zero_r = strdup(isk_model_nonce_r(h, "01"));
  expect(BN_is_zero(bn_of_hex(zero_r)), "r of k = 1", name, 0);

  // k = 1 and k = n - 1 both give r = 0; the third draw signs
  long at = arrived_total;
  feed_hex(isk_model_value_draw(h, 1, "01"));
  feed_words(1 + words_p);
  BIGNUM *last = BN_dup(c->n);
  BN_sub_word(last, 1);
  char *last_hex = bn_to_hex(last, bytes_of(c->n));
  feed_hex(isk_model_value_draw(h, 1, last_hex));
  feed_words(1 + words_p);
  long third = arrived_total;
  feed_words(words_n + 1 + words_p + 4);
  BIGNUM *k = stream_value(third, c->n), *r = bn_of_hex(isk_model_nonce_r(h, bn_to_hex(k, bytes_of(c->n))));
  BIGNUM *e = digest_value(c, digest), *s = BN_new(), *w = BN_new();
  BN_mod_mul(s, r, key_records[id].d, c->n, ctx());
  BN_mod_add(s, s, e, c->n, ctx());
  BN_mod_inverse(w, k, c->n, ctx());
  BN_mod_mul(s, s, w, c->n, ctx());
  char *sig = pair_hex(r, s, bytes_of(c->n));
  expect(!isk_model_check_sign(h, id, digest, sig, at, arrived_total), "sign after two r = 0 draws", name, 0);
  expect(isk_model_match_offset() == third, "nonce offset after two r = 0 draws", name, 0);

  // A digest of -r d makes s zero on the named curve
  int kid = isk_model_key_set(1, isk_model_gen_key(named, 0));
  char *nonce = strdup(isk_model_scalar_parity(named, 1));
  char *zero_s = strdup(isk_model_zero_s_digest(named, isk_model_key_hex(kid), nonce));
  BIGNUM *kn = bn_of_hex(nonce), *rn = bn_of_hex(isk_model_nonce_r(named, nonce));
  BIGNUM *en = digest_value(&curves[named], zero_s);
  BN_mod_mul(s, rn, key_records[kid].d, curves[named].n, ctx());
  BN_mod_add(s, s, en, curves[named].n, ctx());
  expect(BN_is_odd(kn) && BN_is_zero(s), "s zero for the digest -r d", name, 0);

  // The origin has order two on y^2 = x^3 + a x, so d (0, 0) is at infinity for even d
  int z = isk_model_curve_b_zero(isk_model_curve_index(name));
  char *origin = pair_hex(curves[z].tx, curves[z].tx, bytes_of(curves[z].p));
  for (int odd = 0; odd < 2; odd++) {
    isk_model_key_set(2, isk_model_scalar_parity(z, odd));
    isk_model_set_slot(2);
    int st = isk_model_predict(z, OPC_ECDH, 0, origin, "", "", "");
    expect(odd ? st == ST_OK && !strcmp(result_hex, "") : st == ST_INFINITY, "d (0, 0)", name, odd);
  }
  printf("model self-check %-24s r and s redraws, order two at the origin\n", name);
  free(digest);
  free(zero_r);
  free(last_hex);
  free(sig);
  free(nonce);
  free(zero_s);
  free(origin);
  BN_free(last);
  BN_free(k);
  BN_free(r);
  BN_free(e);
  BN_free(s);
  BN_free(w);
  BN_free(kn);
  BN_free(rn);
  BN_free(en);
}

// Curves of known even order: G, the order record, points of every order, VERIFY against ECDSA_do_verify,
// KEY_CHECK, DECOMPRESS and ECDH with its subgroup check
static void check_order_curves(void) {
  static const char *orders[] = {"2", "4", "n", "2n", "4n"};
  isk_model_set_full(1);
  for (int which = 0; which < isk_model_order_curve_count(); which++) {
    const char *name = isk_model_order_curve_name(which);
    int h = isk_model_order_curve(which);
    expect(h >= 0, "a twist with the given number of points", name, which);
    if (h < 0) continue;
    const curve_t *c = &curves[h];
    EC_POINT *g = generator(c), *ng = point_mul(c, g, c->n);
    expect(BN_check_prime(c->n, ctx(), NULL) == 1, "n prime", name, BN_num_bits(c->n));
    expect(BN_num_bits(c->n) >= 160, "n of at least 160 bits", name, BN_num_bits(c->n));
    expect(!point_is_zero(c, g) && point_is_zero(c, ng), "G of order n", name, 0);
    expect(!c->order_certain, "no order record", name, 0);
    EC_POINT_free(g);
    EC_POINT_free(ng);
    isk_model_key_clear();
    int key = isk_model_key_set(0, isk_model_gen_key(h, 0));
    for (int code = 0; code < 5; code++) {
      expect(isk_model_gen_order(h, OPC_KEY_CHECK, code, GEN_VALID), "point of the order", name, code);
      char *q = strdup(gen_operand[0]);
      expect(isk_model_predict(h, OPC_KEY_CHECK, 0, q, "", "", "") == ST_OK, "KEY_CHECK", orders[code], code);

      // ECDH: n Q at infinity only for order n
      isk_model_set_slot(0);
      int st = isk_model_predict(h, OPC_ECDH, 0, q, "", "", "");
      expect(code == 2 ? st == ST_OK : st == ST_SUBGROUP, "ECDH subgroup check", orders[code], code);
      if (code == 2) {
        operand_t qo = parse_operand(q, 2);
        EC_POINT *pq = point_of(c, qo.value[0], qo.value[1]), *dq = EC_POINT_new(c->group);
        EC_POINT_mul(c->group, dq, NULL, pq, key_records[key].d, ctx());
        BIGNUM *x = BN_new();
        EC_POINT_get_affine_coordinates(c->group, dq, x, NULL, ctx());
        char *shared = bn_to_hex(x, bytes_of(c->p));
        expect(!isk_model_check_ecdh(h, key, q, shared), "ECDH x(d Q)", name, code);
        free(shared);
        BN_free(x);
        EC_POINT_free(pq);
        EC_POINT_free(dq);
        free_operand(&qo);
      }
      isk_model_set_slot(7);
      st = isk_model_predict(h, OPC_ECDH, 0, q, "", "", "");
      int allowed = isk_model_allowed(st);
      expect(code == 2 ? st == ST_KEY_EMPTY : (allowed >> ST_SUBGROUP & 1) && (allowed >> ST_KEY_EMPTY & 1),
             "ECDH with an empty slot", orders[code], code);

      // VERIFY: valid, flipped and at infinity, each against OpenSSL
      static const int kinds[] = {GEN_VALID, GEN_X_BELOW_N, GEN_FLIP_SIG, GEN_INFINITY};
      for (int k = 0; k < 4; k++) {
        // An x below n is found in reasonable time only when n is close to p
        if (kinds[k] == GEN_X_BELOW_N && BN_num_bits(c->p) - BN_num_bits(c->n) > 10) continue;
        isk_model_gen_order(h, OPC_VERIFY, code, kinds[k]);
        st = isk_model_predict(h, OPC_VERIFY, 0, gen_operand[0], gen_operand[1], gen_operand[2], "");
        expect(st == (k < 2 ? ST_OK : ST_SIG_INVALID), "VERIFY", orders[code], k);
        int ok = openssl_verify_on(c, gen_operand[0], gen_operand[1], gen_operand[2]);
        expect((ok == 1) == (st == ST_OK), "VERIFY agrees with ECDSA_do_verify", orders[code], k);
      }

      // DECOMPRESS gives back Q or -Q
      isk_model_gen_order(h, OPC_DECOMPRESS, code, GEN_VALID);
      for (int odd = 0; odd < 2; odd++) {
        st = isk_model_predict(h, OPC_DECOMPRESS, odd ? FLAG_Y_ODD : 0, gen_operand[0], "", "", "");
        if (BN_mod_word(c->p, 4) != 3) {
          expect(st == ST_CTX_PARAM, "DECOMPRESS with p = 1 mod 4", orders[code], odd);
          continue;
        }
        operand_t a = parse_operand(gen_operand[0], 1), b = parse_operand(result_hex, 2);
        expect(st == ST_OK && !BN_cmp(a.value[0], b.value[0]) && on_curve(c, b.value[0], b.value[1]) &&
                   (BN_is_zero(b.value[1]) || BN_is_odd(b.value[1]) == odd),
               "DECOMPRESS", orders[code], odd);
        free_operand(&a);
        free_operand(&b);
      }
      free(q);
    }
    printf("model self-check %-24s order %d bits, n %d bits, Q of order 2, 4, n, 2n and 4n\n", name,
           BN_num_bits(c->order), BN_num_bits(c->n));
  }
}

// Curve whose n is not prime: G of order n, CTX_LOAD accepted, SIGN recomputed with k^(n - 2), VERIFY of the
// result against ECDSA_do_verify, and ECDH at infinity for a key and a peer that share n's factors
static void check_composite(void) {
  const char *name = "secp160k1 twist";
  int h = isk_model_curve_composite();
  expect(h >= 0, "a twist of odd composite order", name, 0);
  if (h < 0) return;
  const curve_t *c = &curves[h];
  EC_POINT *g = generator(c), *ng = point_mul(c, g, c->n);
  int q = isk_model_smallest_factor(h);
  expect(BN_check_prime(c->n, ctx(), NULL) == 0 && BN_is_odd(c->n) && q > 1, "n odd and composite", name, q);
  expect(BN_num_bits(c->n) >= 160 && c->order_certain, "n of 160 bits, order record", name, BN_num_bits(c->n));
  expect(!point_is_zero(c, g) && point_is_zero(c, ng), "n G at infinity", name, 0);
  EC_POINT_free(g);
  EC_POINT_free(ng);
  isk_model_gen(h, OPC_CTX_LOAD, 0, 0, 0);
  expect(isk_model_predict(-1, OPC_CTX_LOAD, 0, gen_operand[0], gen_operand[1], gen_operand[2], gen_operand[3]) ==
             ST_OK,
         "CTX_LOAD accepted", name, 0);
  isk_model_set_full(1);
  isk_model_key_clear();

  // SIGN with a random key, n / q, and a nonce that shares q with n
  int words = draw_words(c->n), inverse_differs = 0;
  for (int round = 0; round < 3; round++) {
    isk_model_set_slot(0);
    int id = isk_model_key_set(0, round == 1 ? isk_model_factor_scalar(h, 0) : isk_model_gen_key(h, 0));
    isk_model_gen(h, OPC_SIGN, 0, GEN_VALID, 32);
    char *digest = strdup(gen_operand[0]);
    expect(isk_model_predict(h, OPC_SIGN, 0, digest, "", "", "") == ST_OK, "sign status", name, round);
    long at = arrived_total;
    if (round == 2)
      feed_hex(isk_model_value_draw(h, 1, isk_model_factor_scalar(h, 1)));
    else
      feed_words(words);
    feed_words(8);
    BIGNUM *k = stream_value(at, c->n), *r = bn_of_hex(isk_model_nonce_r(h, bn_to_hex(k, bytes_of(c->n))));
    BIGNUM *e = digest_value(c, digest), *s = BN_new(), *t = BN_new(), *w = BN_new();
    BN_mod_mul(t, r, key_records[id].d, c->n, ctx());
    BN_mod_add(t, t, e, c->n, ctx());
    fermat_inverse(w, k, c->n);
    BN_mod_mul(s, t, w, c->n, ctx());
    char *sig = pair_hex(r, s, bytes_of(c->n));
    expect(!isk_model_check_sign(h, id, digest, sig, at, arrived_total), "sign with k^(n - 2)", name, round);
    expect(isk_model_match_offset() == at, "nonce offset", name, round);
    expect(isk_model_check_sign(h, id, digest, sig, -1, 0) != 0, "no recomputation without offsets", name, round);

    // An inverse that exists differs from k^(n - 2), and such an s fails
    if (BN_mod_inverse(w, k, c->n, ctx())) {
      BN_mod_mul(w, t, w, c->n, ctx());
      if (BN_cmp(w, s)) {
        char *other = pair_hex(r, w, bytes_of(c->n));
        expect(isk_model_check_sign(h, id, digest, other, at, arrived_total) != 0, "s by the inverse", name, round);
        inverse_differs++;
        free(other);
      }
    }
    ERR_clear_error();

    // VERIFY of the result gives ECDSA_do_verify's answer
    char *pub = strdup(isk_model_public_hex(h, id));
    int st = isk_model_predict(h, OPC_VERIFY, 0, pub, sig, digest, "");
    int ok = openssl_verify_on(c, pub, sig, digest);
    expect(ok >= 0 && (ok == 1) == (st == ST_OK), "VERIFY agrees with ECDSA_do_verify", name, round);

    // A signature made with the inverse of k is valid only to a verifier that inverts s by the inverse too,
    // so VERIFY and ECDSA_do_verify must both reject it
    if (BN_mod_inverse(w, k, c->n, ctx()) && BN_mod_mul(w, t, w, c->n, ctx()) && !BN_is_zero(w)) {
      char *inverse_sig = pair_hex(r, w, bytes_of(c->n));
      st = isk_model_predict(h, OPC_VERIFY, 0, pub, inverse_sig, digest, "");
      ok = openssl_verify_on(c, pub, inverse_sig, digest);
      expect(ok == 0 && st == ST_SIG_INVALID, "ECDSA_do_verify inverts by Fermat", name, round);
      free(inverse_sig);
    }
    ERR_clear_error();
    free(pub);
    free(sig);
    free(digest);
    BN_free(k);
    BN_free(r);
    BN_free(e);
    BN_free(s);
    BN_free(t);
    BN_free(w);
  }
  expect(inverse_differs > 0, "k^(n - 2) is no inverse", name, inverse_differs);

  // ECDH: key n / q and a peer that is a multiple of q G meet at infinity
  isk_model_set_slot(1);
  isk_model_key_set(1, isk_model_factor_scalar(h, 0));
  char *peer = strdup(isk_model_multiple_of_g(h, isk_model_factor_scalar(h, 1)));
  expect(isk_model_predict(h, OPC_ECDH, 0, peer, "", "", "") == ST_INFINITY, "ECDH at infinity", name, q);
  isk_model_gen(h, OPC_ECDH, 0, GEN_VALID, 0);
  expect(isk_model_predict(h, OPC_ECDH, 0, gen_operand[0], "", "", "") == ST_OK, "ECDH of a random peer", name, 0);
  free(peer);
  printf("model self-check %-24s n %d bits with factor %d, sign, verify and ecdh\n", name, BN_num_bits(c->n), q);
}

// MODEXP checks in order, a known value, and the agreement of the two OpenSSL paths
static void check_modexp(void) {
  char *zeros = (char *)calloc(2 * 600 + 1, 1);
  memset(zeros, '0', 2 * 600);
  expect(isk_model_predict(-1, OPC_MODEXP, 0, "01f1", "04", "0d", "") == ST_OK && !strcmp(result_hex, "01bd"),
         "4^13 mod 497", "modexp", 0);
  expect(isk_model_predict(-1, OPC_MODEXP, 0, "01f1", "04", "", "") == ST_OK && !strcmp(result_hex, "0001"),
         "empty e", "modexp", 0);
  expect(isk_model_predict(-1, OPC_MODEXP, 0, "01f0", "04", "0d", "") == ST_MODULUS, "even m", "modexp", 0);
  expect(isk_model_predict(-1, OPC_MODEXP, 0, "01", "00", "0d", "") == ST_MODULUS, "m = 1", "modexp", 0);
  expect(isk_model_predict(-1, OPC_MODEXP, 0, "", "00", "0d", "") == ST_MODULUS, "empty m", "modexp", 0);
  expect(isk_model_predict(-1, OPC_MODEXP, 0, "01f1", "01f1", "0d", "") == ST_RANGE, "b = m", "modexp", 0);
  expect(isk_model_predict(-1, OPC_MODEXP, 0, "01f0", "ffff", "0d", "") == ST_MODULUS, "even m before b >= m",
         "modexp", 0);

  // A byte above the low 512 checks first, and zero bytes there are ignored
  char *wide = (char *)malloc(2 * 600 + 8);
  snprintf(wide, 2 * 600 + 8, "01%s", zeros + 2 * (600 - 512));
  expect(strlen(wide) == 2 * 513 && isk_model_predict(-1, OPC_MODEXP, 0, "01f0", "04", wide, "") == ST_RANGE,
         "nonzero byte 513 of e", "modexp", 0);
  snprintf(wide, 2 * 600 + 8, "%s01f1", zeros);
  expect(isk_model_predict(-1, OPC_MODEXP, 0, wide, "04", "0d", "") == ST_OK && !strcmp(result_hex, "01bd"),
         "602-byte m with leading zeros", "modexp", 0);
  free(wide);
  free(zeros);

  // Generated operands at every word count, in both builds
  for (int full = 0; full < 2; full++) {
    isk_model_set_full(full);
    for (int words = 1; words <= 64; words++) {
      int bits = 64 * words - (words & 1) * (1 + isk_model_urandom(63));
      isk_model_gen_modexp(bits, MODEXP_M_ODD, MODEXP_B_RANDOM, 2 * words + 17, MODEXP_E_RANDOM);
      int st = isk_model_predict(-1, OPC_MODEXP, 0, gen_operand[0], gen_operand[1], gen_operand[2], "");
      expect(st == ST_OK && (int)strlen(result_hex) == (int)strlen(gen_operand[0]), "random modexp", "modexp",
             bits);
    }
  }
  isk_model_set_full(0);
  printf("model self-check modexp\n");
}

// Edwards addition in affine coordinates, complete while d is not a square
static void edwards_add(const curve_t *c, const BIGNUM *x1, const BIGNUM *y1, const BIGNUM *x2, const BIGNUM *y2,
                        BIGNUM *x3, BIGNUM *y3) {
  BIGNUM *t = BN_new(), *num = BN_new(), *u = BN_new(), *den = BN_new(), *one = bn_word(1), *inv, *rx = BN_new();
  BN_mod_mul(t, x1, x2, c->p, ctx());
  BN_mod_mul(t, t, y1, c->p, ctx());
  BN_mod_mul(t, t, y2, c->p, ctx());
  BN_mod_mul(t, t, c->coef, c->p, ctx());
  BN_mod_mul(num, x1, y2, c->p, ctx());
  BN_mod_mul(u, y1, x2, c->p, ctx());
  BN_mod_add(num, num, u, c->p, ctx());
  BN_mod_add(den, one, t, c->p, ctx());
  inv = mod_inv(den, c->p);
  BN_mod_mul(rx, num, inv, c->p, ctx());
  BN_free(inv);
  BN_mod_mul(num, y1, y2, c->p, ctx());
  BN_mod_mul(u, x1, x2, c->p, ctx());
  BN_mod_add(num, num, u, c->p, ctx());
  BN_mod_sub(den, one, t, c->p, ctx());
  inv = mod_inv(den, c->p);
  BN_mod_mul(y3, num, inv, c->p, ctx());
  BN_copy(x3, rx);
  BN_free(inv);
  BN_free(t);
  BN_free(num);
  BN_free(u);
  BN_free(den);
  BN_free(one);
  BN_free(rx);
}

static char *edwards_mul_hex(const curve_t *c, const BIGNUM *x, const BIGNUM *y, const BIGNUM *k) {
  BIGNUM *rx = bn_word(0), *ry = bn_word(1);
  for (int i = BN_num_bits(k) - 1; i >= 0; i--) {
    edwards_add(c, rx, ry, rx, ry, rx, ry);
    if (BN_is_bit_set(k, i)) edwards_add(c, rx, ry, x, y, rx, ry);
  }
  char *h = pair_hex(rx, ry, bytes_of(c->p));
  BN_free(rx);
  BN_free(ry);
  return h;
}

// RFC 7748's x-only ladder, written apart from the mapping
static BIGNUM *ladder_u(const curve_t *c, const BIGNUM *u, const BIGNUM *k) {
  const BIGNUM *p = c->p;
  BIGNUM *x2 = bn_word(1), *z2 = bn_word(0), *x3 = BN_dup(u), *z3 = bn_word(1), *a24 = BN_new(), *four = bn_word(4);
  BIGNUM *a = BN_new(), *aa = BN_new(), *b = BN_new(), *bb = BN_new(), *e = BN_new(), *cc = BN_new(), *d = BN_new();
  BIGNUM *da = BN_new(), *cb = BN_new(), *t = BN_new(), *inv = mod_inv(four, p);
  BN_mod_sub(a24, c->mont_a, BN_value_one(), p, ctx());
  BN_mod_sub(a24, a24, BN_value_one(), p, ctx());
  BN_mod_mul(a24, a24, inv, p, ctx());
  for (int i = BN_num_bits(k) - 1; i >= 0; i--) {
    if (BN_is_bit_set(k, i)) {
      BN_swap(x2, x3);
      BN_swap(z2, z3);
    }
    BN_mod_add(a, x2, z2, p, ctx());
    BN_mod_sqr(aa, a, p, ctx());
    BN_mod_sub(b, x2, z2, p, ctx());
    BN_mod_sqr(bb, b, p, ctx());
    BN_mod_sub(e, aa, bb, p, ctx());
    BN_mod_add(cc, x3, z3, p, ctx());
    BN_mod_sub(d, x3, z3, p, ctx());
    BN_mod_mul(da, d, a, p, ctx());
    BN_mod_mul(cb, cc, b, p, ctx());
    BN_mod_add(t, da, cb, p, ctx());
    BN_mod_sqr(x3, t, p, ctx());
    BN_mod_sub(t, da, cb, p, ctx());
    BN_mod_sqr(t, t, p, ctx());
    BN_mod_mul(z3, u, t, p, ctx());
    BN_mod_mul(x2, aa, bb, p, ctx());
    BN_mod_mul(t, a24, e, p, ctx());
    BN_mod_add(t, t, aa, p, ctx());
    BN_mod_mul(z2, e, t, p, ctx());
    if (BN_is_bit_set(k, i)) {
      BN_swap(x2, x3);
      BN_swap(z2, z3);
    }
  }
  BIGNUM *r = BN_new();
  if (BN_is_zero(z2)) {
    BN_zero(r);
  } else {
    BIGNUM *zi = mod_inv(z2, p);
    BN_mod_mul(r, x2, zi, p, ctx());
    BN_free(zi);
  }
  BIGNUM *all[] = {x2, z2, x3, z3, a24, four, a, aa, b, bb, e, cc, d, da, cb, t, inv};
  for (unsigned i = 0; i < sizeof all / sizeof all[0]; i++) BN_free(all[i]);
  return r;
}

static int em_predict(int handle, int opcode, int flags) {
  return isk_model_predict(handle, opcode, flags, gen_operand[0], gen_operand[1], gen_operand[2], gen_operand[3]);
}

// CTX_LOAD of an E or M curve with operand k replaced, the form given and cofactor h
static int em_load_with(int handle, int form, int h, int k, const BIGNUM *value) {
  const curve_t *c = &curves[handle];
  gen_em(c, OPC_CTX_LOAD, 0);
  if (k >= 0) set_operand(k, bn_to_hex(value, k == 3 ? bytes_of(value) : bytes_of(c->p)));
  isk_model_set_cofactor(h);
  return isk_model_predict(-1, OPC_CTX_LOAD, form << 2, gen_operand[0], gen_operand[1], gen_operand[2],
                           gen_operand[3]);
}

static void check_em_load(int handle) {
  const curve_t *c = &curves[handle];
  const char *name = c->label;
  BIGNUM *v = BN_new();
  for (int which = 0; which < LOAD_FAULTS; which++) {
    int h = isk_model_em_load_fault(handle, which), want = ST_CTX_PARAM;
    if (which == LOAD_GOOD || (which == LOAD_H_OTHER && c->form == FORM_E)) want = ST_OK;
    if (which == LOAD_G_ODD) want = ST_RANGE;
    isk_model_set_cofactor(h);
    expect(em_predict(-1, OPC_CTX_LOAD, fault_form << 2) == want, "load fault", name, which);
  }
  expect(em_load_with(handle, c->form, c->cofactor, -1, NULL) == ST_OK && load_handle >= 0, "CTX_LOAD", name, 0);
  expect(isk_model_curve_same(load_handle, handle), "loaded curve", name, 0);
  expect(em_load_with(handle, c->form, 0, -1, NULL) == ST_CTX_PARAM, "h = 0", name, 0);
  expect(em_load_with(handle, 3, c->cofactor, -1, NULL) == ST_CTX_PARAM, "FORM 3", name, 0);
  expect(em_load_with(handle, c->form == FORM_E ? FORM_M : FORM_E, c->cofactor, -1, NULL) == ST_CTX_PARAM,
         "other form", name, 0);
  BN_add_word(BN_copy(v, c->n), 2);
  expect(em_load_with(handle, c->form, c->cofactor, 3, v) == ST_CTX_PARAM, "n G not neutral", name, 0);
  BN_copy(v, c->p);
  expect(em_load_with(handle, c->form, c->cofactor, 1, v) == ST_CTX_PARAM, "coefficient = p", name, 0);
  if (c->form == FORM_E) {
    BN_zero(v);
    expect(em_load_with(handle, FORM_E, c->cofactor, 1, v) == ST_CTX_PARAM, "d = 0", name, 0);
    BN_sub(v, c->p, BN_value_one());
    expect(em_load_with(handle, FORM_E, c->cofactor, 1, v) == ST_CTX_PARAM, "d = -1", name, 0);
    BN_set_word(v, 4);
    expect(em_load_with(handle, FORM_E, c->cofactor, 1, v) == ST_CTX_PARAM, "d square", name, 0);
    expect(em_load_with(handle, FORM_E, 255 - c->cofactor, -1, NULL) == ST_OK, "E cofactor unchecked", name, 0);
  } else {
    BN_set_word(v, 2);
    expect(em_load_with(handle, FORM_M, c->cofactor, 1, v) == ST_CTX_PARAM, "A = 2", name, 0);
    BN_sub(v, c->p, v);
    expect(em_load_with(handle, FORM_M, c->cofactor, 1, v) == ST_CTX_PARAM, "A = -2", name, 0);
    expect(em_load_with(handle, FORM_M, c->cofactor == 4 ? 8 : 4, -1, NULL) == ST_CTX_PARAM, "M cofactor", name, 0);
  }
  BN_free(v);
}

// Every operation's FORM, CTX_INVALID and BAD_OPCODE outcome on handle
static void check_em_forms(int handle) {
  const curve_t *c = &curves[handle];
  static const int ops[] = {OPC_VERIFY, OPC_KEY_CHECK, OPC_DECOMPRESS, OPC_PADD, OPC_PDBL, OPC_PCHECK, OPC_PMUL2,
                            OPC_SIGN, OPC_ECDH, OPC_KEYGEN, OPC_ED_VERIFY, OPC_ED_SIGN, OPC_ED_KEYGEN, OPC_XDH,
                            OPC_XDH_KEYGEN};
  for (int full = 0; full < 2; full++) {
    isk_model_set_full(full);
    for (unsigned i = 0; i < sizeof ops / sizeof ops[0]; i++) {
      int op = ops[i], st = isk_model_predict(handle, op, 0, "", "", "", ""), want;
      int ed = op == OPC_ED_VERIFY || op == OPC_ED_SIGN || op == OPC_ED_KEYGEN;
      int keyed_w = op == OPC_SIGN || op == OPC_ECDH || op == OPC_KEYGEN;
      if (!full && (keyed_w || op == OPC_ED_SIGN || op == OPC_ED_KEYGEN || op == OPC_XDH || op == OPC_XDH_KEYGEN))
        want = ST_BAD_OPCODE;
      else if (c->form == FORM_W)
        want = ed || op == OPC_XDH || op == OPC_XDH_KEYGEN ? ST_FORM : -1;
      else if (ed)
        want = eddsa_context(c) ? (op == OPC_ED_VERIFY ? ST_RANGE : ST_NOT_MODELED) : ST_FORM;
      else if (op == OPC_XDH || op == OPC_XDH_KEYGEN)
        want = c->form == FORM_M ? ST_NOT_MODELED : ST_FORM;
      else if (op == OPC_PADD || op == OPC_PDBL || op == OPC_PCHECK || op == OPC_PMUL2)
        want = c->form == FORM_M ? ST_FORM : -1;
      else
        want = ST_FORM;
      if (want >= 0) expect(st == want, "form outcome", c->label[0] ? c->label : "W", op * 10 + full);
      if (ed || op == OPC_XDH || op == OPC_XDH_KEYGEN || op == OPC_ED_VERIFY)
        expect(isk_model_predict(-1, op, 0, "", "", "", "") ==
                   (!full && op != OPC_ED_VERIFY ? ST_BAD_OPCODE : ST_CTX_INVALID),
               "no context", c->label[0] ? c->label : "W", op * 10 + full);
    }
  }
  isk_model_set_full(0);
}

// Random raw commands against the Edwards formulas and the x-only ladder
static void check_em_raw(int handle, int rounds) {
  const curve_t *c = &curves[handle];
  const char *name = c->label;
  for (int i = 0; i < rounds; i++) {
    int kind = i % EM_KINDS;
    if (c->form == FORM_E) {
      static const int ops[] = {OPC_PADD, OPC_PDBL, OPC_PCHECK, OPC_PMUL, OPC_PMUL2};
      int op = ops[i % 5];
      gen_em(c, op, kind);
      int st = em_predict(handle, op, 0);
      if (kind == EM_OFF_CURVE) {
        expect(st == ST_NOT_ON_CURVE, "off curve", name, op);
        continue;
      }
      if (kind == EM_RANGE || kind == EM_ODD_LENGTH) {
        expect(st == ST_RANGE, "range", name, op);
        continue;
      }
      if (kind == EM_SCALAR_RANGE && (op == OPC_PMUL || op == OPC_PMUL2)) {
        expect(st == ST_RANGE, "scalar range", name, op);
        continue;
      }
      expect(st == ST_OK, "E command", name, op * 100 + kind);
      if (st != ST_OK || op == OPC_PCHECK) continue;
      operand_t p = parse_operand(gen_operand[0], 2), q = parse_operand(gen_operand[op == OPC_PMUL2 ? 2 : 1], 2);
      operand_t k = parse_operand(gen_operand[1], 1), t = parse_operand(gen_operand[3], 1);
      BIGNUM *x = BN_new(), *y = BN_new();
      char *want;
      if (op == OPC_PADD) {
        edwards_add(c, p.value[0], p.value[1], q.value[0], q.value[1], x, y);
        want = pair_hex(x, y, bytes_of(c->p));
      } else if (op == OPC_PDBL) {
        edwards_add(c, p.value[0], p.value[1], p.value[0], p.value[1], x, y);
        want = pair_hex(x, y, bytes_of(c->p));
      } else if (op == OPC_PMUL) {
        want = edwards_mul_hex(c, p.value[0], p.value[1], k.value[0]);
      } else {
        char *sp = edwards_mul_hex(c, p.value[0], p.value[1], k.value[0]);
        char *tq = edwards_mul_hex(c, q.value[0], q.value[1], t.value[0]);
        operand_t a = parse_operand(sp, 2), b = parse_operand(tq, 2);
        edwards_add(c, a.value[0], a.value[1], b.value[0], b.value[1], x, y);
        want = pair_hex(x, y, bytes_of(c->p));
        free(sp);
        free(tq);
        free_operand(&a);
        free_operand(&b);
      }
      expect(!strcmp(want, result_hex), "E result", name, op * 100 + kind);
      int two = op == OPC_PADD || op == OPC_PMUL2, scaled = op == OPC_PMUL || op == OPC_PMUL2;
      if ((kind == EM_NEGATE && two) || (kind == EM_ZERO_SCALAR && scaled) || (kind == EM_NEUTRAL && op == OPC_PDBL) ||
          (kind == EM_ORDER2 && (op == OPC_PDBL || op == OPC_PADD))) {
        BIGNUM *one = bn_word(1), *zero = bn_word(0);
        char *neutral = pair_hex(zero, one, bytes_of(c->p));
        expect(!strcmp(neutral, result_hex), "neutral result", name, op * 100 + kind);
        free(neutral);
        BN_free(one);
        BN_free(zero);
      }
      free(want);
      BN_free(x);
      BN_free(y);
      free_operand(&p);
      free_operand(&q);
      free_operand(&k);
      free_operand(&t);
    } else {
      gen_em(c, OPC_PMUL, kind);
      int st = em_predict(handle, OPC_PMUL, 0);
      if (kind == EM_RANGE || kind == EM_SCALAR_RANGE) {
        expect(st == ST_RANGE, "M range", name, kind);
        continue;
      }
      expect(st == ST_OK, "M PMUL", name, kind);
      operand_t u = parse_operand(gen_operand[0], 1), k = parse_operand(gen_operand[1], 1);
      BIGNUM *r = ladder_u(c, u.value[0], k.value[0]);
      char *want = bn_to_hex(r, bytes_of(c->p));
      expect(st == ST_OK && !strcmp(want, result_hex), "M ladder", name, kind);
      if (kind == EM_NEGATE || kind == EM_ZERO_SCALAR || kind == EM_ORDER2)
        expect(BN_is_zero(r), "M infinity as u = 0", name, kind);
      free(want);
      BN_free(r);
      free_operand(&u);
      free_operand(&k);
    }
  }
}

// ED_VERIFY kinds on an EdDSA context; on edwards25519 every verdict also comes from EVP
static void check_ed_kinds(int handle, int rounds) {
  const curve_t *c = &curves[handle];
  for (int i = 0; i < rounds; i++) {
    int kind = ED_VALID + i % (ED_KINDS_END - ED_VALID);
    gen_em(c, OPC_ED_VERIFY, kind);
    int st = em_predict(handle, OPC_ED_VERIFY, 0), ok;
    switch (kind) {
      case ED_VALID:
      case ED_A_X0_SIGN:
      case ED_R_IDENTITY: ok = st == ST_OK; break;
      case ED_A_BAD: ok = st == ST_NOT_ON_CURVE; break;
      case ED_LEN_A:
      case ED_LEN_SIG:
      case ED_LEN_DIGEST: ok = st == ST_RANGE; break;
      case ED_A_HIGH:
      case ED_A_SMALL:
      case ED_A_MIXED: ok = st == ST_OK || st == ST_SIG_INVALID; break;
      default: ok = st == ST_SIG_INVALID; break;
    }
    expect(ok, "ED_VERIFY kind", c->label, kind * 100 + st);
  }
}

// RFC 8032 section 7.1 through EVP and through the mapping
static void check_rfc8032(int handle) {
  FILE *f = fopen("dv/tests/cases/ed25519_rfc8032.txt", "r");
  expect(f != NULL, "RFC 8032 vector file", "edwards25519", 0);
  if (!f) return;
  char line[4096], name[64], secret[80], pub[80], msg[2048], sig[160];
  int count = 0;
  while (fgets(line, sizeof line, f)) {
    if (line[0] == '#' || line[0] == '\n') continue;
    int fields = sscanf(line, "%63s %79s %79s %2047s %159s", name, secret, pub, msg, sig);
    expect(fields == 5, "RFC 8032 line", name, count);
    if (fields != 5) continue;
    int len, plen, mlen = 0, slen;
    unsigned char *sk = hex_to_bytes(secret, &len), *pk = hex_to_bytes(pub, &plen), *s = hex_to_bytes(sig, &slen);
    unsigned char *m = strcmp(msg, "-") ? hex_to_bytes(msg, &mlen) : (unsigned char *)calloc(1, 1);
    unsigned char derived[32], signed_sig[64], digest[64];
    size_t dlen = 32, siglen = 64;
    EVP_PKEY *key = EVP_PKEY_new_raw_private_key(EVP_PKEY_ED25519, NULL, sk, 32);
    EVP_PKEY_get_raw_public_key(key, derived, &dlen);
    expect(!memcmp(derived, pk, 32), "RFC 8032 public key", name, 0);
    EVP_MD_CTX *md = EVP_MD_CTX_new();
    EVP_DigestSignInit(md, NULL, NULL, NULL, key);
    EVP_DigestSign(md, signed_sig, &siglen, m, mlen);
    expect(!memcmp(signed_sig, s, 64), "RFC 8032 signature", name, 0);
    EVP_MD_CTX_free(md);
    EVP_PKEY_free(key);
    sha512_of(s, 32, pk, 32, m, mlen, digest);
    char *dh = bytes_to_hex(digest, 64);
    ed_remember(dh, m, mlen);
    long before = ed_evp_verdicts;
    expect(isk_model_predict(handle, OPC_ED_VERIFY, 0, pub, sig, dh, "") == ST_OK, "RFC 8032 ED_VERIFY", name, 0);
    expect(ed_evp_verdicts == before + 1, "RFC 8032 verdict through EVP", name, 0);
    free(dh);
    s[40] ^= 1;
    char *bad = bytes_to_hex(s, 64);
    sha512_of(s, 32, pk, 32, m, mlen, digest);
    dh = bytes_to_hex(digest, 64);
    ed_remember(dh, m, mlen);
    expect(isk_model_predict(handle, OPC_ED_VERIFY, 0, pub, bad, dh, "") == ST_SIG_INVALID, "RFC 8032 flipped S",
           name, 0);
    free(dh);
    free(bad);
    free(sk);
    free(pk);
    free(s);
    free(m);
    count++;
  }
  fclose(f);
  expect(count == 4, "RFC 8032 vectors read", "edwards25519", count);
}

// RFC 7748 section 5.2 through EVP and through the mapping
static void check_rfc7748(int h25519, int h448) {
  FILE *f = fopen("dv/tests/cases/xdh_rfc7748.txt", "r");
  expect(f != NULL, "RFC 7748 vector file", "curve25519", 0);
  if (!f) return;
  char line[1024], fn[16], k[240], u[240], out[240];
  int count = 0;
  while (fgets(line, sizeof line, f)) {
    if (line[0] == '#' || line[0] == '\n') continue;
    if (sscanf(line, "%15s %239s %239s %239s", fn, k, u, out) != 4) {
      expect(0, "RFC 7748 line", line, count);
      continue;
    }
    int handle = !strcmp(fn, "x448") ? h448 : h25519;
    const curve_t *c = &curves[handle];
    if (!strcmp(k, "iterate")) {
      int width = bytes_of(c->p), rounds = atoi(u);
      unsigned char base[56] = {0};
      base[0] = c->cofactor == 8 ? 9 : 5;
      char *kk = bytes_to_hex(base, width), *uu = bytes_to_hex(base, width);
      for (int i = 0; i < rounds; i++) {
        char *next = xdh_evp(c, kk, uu);
        free(uu);
        uu = kk;
        kk = next;
      }
      expect(!strcmp(kk, out), "RFC 7748 iteration", fn, rounds);
      free(kk);
      free(uu);
    } else {
      char *viaevp = xdh_evp(c, k, u), *mapped = xdh_mapped(c, k, u);
      expect(!strcmp(viaevp, out), "RFC 7748 through EVP", fn, count);
      expect(!strcmp(mapped, out), "RFC 7748 through the mapping", fn, count);
      free(viaevp);
      free(mapped);
    }
    count++;
  }
  fclose(f);
  expect(count == 8, "RFC 7748 vectors read", "xdh", count);

  // Random scalars and peers, the twist's among them, through both
  for (int i = 0; i < 40; i++) {
    const curve_t *c = &curves[i & 1 ? h448 : h25519];
    int width = bytes_of(c->p);
    unsigned char kb[56], ub[56];
    rng_bytes(kb, width);
    rng_bytes(ub, width);
    char *kh = bytes_to_hex(kb, width), *uh = bytes_to_hex(ub, width);
    char *viaevp = xdh_evp(c, kh, uh), *mapped = xdh_mapped(c, kh, uh);
    expect(!strcmp(viaevp, mapped), "random XDH", c->label, i);
    free(kh);
    free(uh);
    free(viaevp);
    free(mapped);
  }
}

// Print what OpenSSL's Ed25519 verification does with the inputs that RFC 8032 leaves to the verifier; the
// mapping agrees or the model stops
static void probe_openssl(int handle) {
  static const struct {
    int kind;
    const char *what;
  } probes[] = {{ED_A_HIGH, "A with y not below p"},
                {ED_A_X0_SIGN, "A with x = 0 and the sign bit set"},
                {ED_S_EQ_L, "S = L"},
                {ED_S_ABOVE_L, "S above L"},
                {ED_A_SMALL, "A of small order"},
                {ED_A_MIXED, "A with a small-order component"},
                {ED_R_SMALL, "R with a small-order component"},
                {ED_R_IDENTITY, "R the neutral element, S = k a"},
                {ED_R_HIGH, "R the neutral element as y = p + 1"},
                {ED_A_BAD, "A that does not decode"}};
  const curve_t *c = &curves[handle];
  for (unsigned i = 0; i < sizeof probes / sizeof probes[0]; i++) {
    int valid = 0, total = 24;
    for (int j = 0; j < total; j++) {
      gen_em(c, OPC_ED_VERIFY, probes[i].kind);
      int len, slen, mlen;
      unsigned char *a = hex_to_bytes(gen_operand[0], &len), *s = hex_to_bytes(gen_operand[1], &slen);
      unsigned char *m = hex_to_bytes(ed_message_hex, &mlen);
      valid += evp_ed25519_verify(a, s, m, mlen);
      em_predict(handle, OPC_ED_VERIFY, 0);
      free(a);
      free(s);
      free(m);
    }
    printf("probe OpenSSL Ed25519, %s: %d of %d valid\n", probes[i].what, valid, total);
  }
}

static void check_em(void) {
  int total = isk_model_em_load("dv/tests/cases/curves_em.txt");
  expect(total >= 3, "curve file", "curves_em.txt", total);
  if (total < 3) return;
  int ed = isk_model_em_curve(isk_model_em_index("edwards25519"));
  int x25519 = isk_model_em_curve(isk_model_em_index("curve25519"));
  int x448 = isk_model_em_curve(isk_model_em_index("curve448"));
  expect(ed >= 0 && x25519 >= 0 && x448 >= 0, "named curves in the file", "curves_em.txt", 0);
  if (ed < 0 || x25519 < 0 || x448 < 0) return;
  expect(is_edwards25519(&curves[ed]) && eddsa_context(&curves[ed]), "edwards25519 recognized", "edwards25519", 0);
  check_rfc8032(ed);
  check_rfc7748(x25519, x448);
  probe_openssl(ed);
  for (int i = 0; i < total; i++) {
    int handle = isk_model_em_curve(i);
    const curve_t *c = &curves[handle];
    int rounds = BN_num_bits(c->p) > 400 ? 26 : 65;
    check_em_load(handle);
    check_em_forms(handle);
    check_em_raw(handle, rounds);
    if (eddsa_context(c)) check_ed_kinds(handle, 4 * (ED_KINDS_END - ED_VALID));
    printf("model self-check %s\n", c->label);
  }
  check_em_forms(isk_model_curve_named(isk_model_curve_index("prime256v1")));
  printf("model self-check forms: %lld ED_VERIFY verdicts also from EVP\n", ed_evp_verdicts);

  // Curve tag of edwards25519 over its own encoding
  expect(strlen(isk_model_curve_tag(ed)) == 32, "curve tag length", "edwards25519", 0);
}

int main(void) {
  isk_model_seed(1);
  int count = isk_model_curve_count();
  for (int i = 0; i < count; i++) check_curve(i);

  // Parameter checks of CTX_LOAD
  int h = isk_model_curve_named(isk_model_curve_index("prime256v1"));
  isk_model_gen(h, OPC_CTX_LOAD, 0, 0, 0);
  char *even_p = strdup(gen_operand[0]);
  even_p[strlen(even_p) - 1] = 'e';
  expect(isk_model_predict(-1, OPC_CTX_LOAD, 0, even_p, gen_operand[1], gen_operand[2], gen_operand[3]) ==
             ST_CTX_PARAM,
         "even p", "prime256v1", 0);
  free(even_p);
  char *bad_g = strdup(gen_operand[2]);
  bad_g[strlen(bad_g) - 1] ^= 1;
  expect(isk_model_predict(-1, OPC_CTX_LOAD, 0, gen_operand[0], gen_operand[1], bad_g, gen_operand[3]) ==
             ST_CTX_PARAM,
         "G off curve", "prime256v1", 0);
  free(bad_g);
  expect(isk_model_predict(h, 0x30, 0, "", "", "", "") == ST_BAD_OPCODE, "bad opcode", "prime256v1", 0);

  // Keyed opcodes on the curves of the build F tests
  static const char *keyed[] = {"secp160r1", "secp256k1", "prime256v1", "secp384r1", "secp521r1",
                                "brainpoolP256r1", "brainpoolP384r1", "brainpoolP512r1"};
  for (unsigned i = 0; i < sizeof keyed / sizeof keyed[0]; i++) check_keyed(isk_model_curve_index(keyed[i]));
  // Points of order two on curves of even order
  for (int a_class = 0; a_class < 3; a_class++) {
    int e = isk_model_curve_even(isk_model_curve_index("secp256k1"), a_class);
    isk_model_gen(e, OPC_PDBL, 0, GEN_TWO, 0);
    expect(isk_model_predict(e, OPC_PDBL, 0, gen_operand[0], "", "", "") == ST_INFINITY, "2 T", "even", a_class);
    isk_model_gen(e, OPC_PADD, 0, GEN_TWO, 0);
    expect(isk_model_predict(e, OPC_PADD, 0, gen_operand[0], gen_operand[1], "", "") == ST_INFINITY, "T + T",
           "even", a_class);
    isk_model_gen(e, OPC_PMUL, 0, GEN_TWO, 0);
    operand_t k = parse_operand(gen_operand[1], 1);
    int st = isk_model_predict(e, OPC_PMUL, 0, gen_operand[0], gen_operand[1], "", "");
    expect(BN_is_odd(k.value[0]) ? st == ST_OK && !strcmp(result_hex, gen_operand[0]) : st == ST_INFINITY, "k T",
           "even", a_class);
    free_operand(&k);
  }
  check_directed();
  check_order_curves();
  check_composite();
  check_modexp();
  check_em();
  printf("%d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}
#endif

#ifdef __cplusplus
}
#endif
