// SHA-512 and message hash references
#include <openssl/evp.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

static unsigned char *message;
static size_t message_len;
static size_t message_cap;
static size_t stream_start;

// Start a new message
void isk_sha_ref_clear(void) {
  message_len = 0;
  stream_start = 0;
}

// Append one byte
void isk_sha_ref_push(int value) {
  if (message_len == message_cap) {
    message_cap = message_cap ? 2 * message_cap : 4096;
    message = (unsigned char *)realloc(message, message_cap);
    if (message == NULL) abort();
  }
  message[message_len++] = (unsigned char)value;
}

// Mark where the stream starts, after the fields
void isk_sha_ref_mark_stream(void) { stream_start = message_len; }

// SHA-512 of the whole message as a little-endian 512-bit integer
int isk_sha_ref_digest(svBitVecVal *digest) {
  unsigned char out[64];
  unsigned int out_len = 0;
  EVP_MD_CTX *ctx = EVP_MD_CTX_new();
  int ok = ctx != NULL && EVP_DigestInit_ex(ctx, EVP_sha512(), NULL) == 1 &&
           EVP_DigestUpdate(ctx, message, message_len) == 1 &&
           EVP_DigestFinal_ex(ctx, out, &out_len) == 1 && out_len == 64;
  EVP_MD_CTX_free(ctx);
  for (int i = 0; i < 16; i++) {
    digest[i] = (svBitVecVal)out[4 * i] | (svBitVecVal)out[4 * i + 1] << 8 |
                (svBitVecVal)out[4 * i + 2] << 16 | (svBitVecVal)out[4 * i + 3] << 24;
  }
  return ok;
}

typedef struct {
  uint64_t lo;
  uint64_t hi;
} gf128_t;

// Multiply in GF(2^128) modulo x^128 + x^7 + x^2 + x + 1, one bit of b at a time from the top
static gf128_t gf_mul(gf128_t a, gf128_t b) {
  gf128_t r = {0, 0};
  for (int i = 127; i >= 0; i--) {
    uint64_t top = r.hi >> 63;
    r.hi = (r.hi << 1) | (r.lo >> 63);
    r.lo <<= 1;
    if (top) r.lo ^= 0x87;
    uint64_t bit = i >= 64 ? (b.hi >> (i - 64)) & 1 : (b.lo >> i) & 1;
    if (bit) {
      r.lo ^= a.lo;
      r.hi ^= a.hi;
    }
  }
  return r;
}

static uint64_t load_le(const unsigned char *p, size_t n) {
  uint64_t v = 0;
  for (size_t i = 0; i < n && i < 8; i++) v |= (uint64_t)p[i] << (8 * i);
  return v;
}

// Message hash of the stream: acc = (acc + B) K per zero-padded 16-byte block, then (acc + L) K
void isk_sha_ref_poly(const svBitVecVal *key, svBitVecVal *tag) {
  gf128_t k, acc = {0, 0}, len;
  const unsigned char *stream = message + stream_start;
  size_t stream_len = message_len - stream_start;
  k.lo = (uint64_t)key[0] | (uint64_t)key[1] << 32;
  k.hi = (uint64_t)key[2] | (uint64_t)key[3] << 32;
  for (size_t at = 0; at < stream_len; at += 16) {
    unsigned char block[16] = {0};
    size_t n = stream_len - at < 16 ? stream_len - at : 16;
    memcpy(block, stream + at, n);
    acc.lo ^= load_le(block, 8);
    acc.hi ^= load_le(block + 8, 8);
    acc = gf_mul(acc, k);
  }
  len.lo = stream_len;
  len.hi = 0;
  acc.lo ^= len.lo;
  acc = gf_mul(acc, k);
  tag[0] = (svBitVecVal)acc.lo;
  tag[1] = (svBitVecVal)(acc.lo >> 32);
  tag[2] = (svBitVecVal)acc.hi;
  tag[3] = (svBitVecVal)(acc.hi >> 32);
}

#ifdef __cplusplus
}
#endif
