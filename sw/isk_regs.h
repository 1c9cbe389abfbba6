/* Ishikawa-PKA register map */
#ifndef ISK_REGS_H
#define ISK_REGS_H

#include <stdint.h>

/* Global registers */
#define ISK_ID 0x000u
#define ISK_VERSION 0x004u
#define ISK_BUILD 0x008u
#define ISK_CTX_STATE 0x010u
#define ISK_CTX_BUSY 0x014u
#define ISK_CTX_INVAL 0x018u
#define ISK_CTX_REFUSED 0x01Cu
#define ISK_IRQ_STATUS 0x020u
#define ISK_ERR_STATUS 0x030u
#define ISK_ERR_INFO 0x034u
#define ISK_ERR_ADDR_LO 0x038u
#define ISK_ERR_ADDR_HI 0x03Cu
#define ISK_ERR_CTRL 0x040u
#define ISK_COAL_TICK 0x044u
#define ISK_LONG_LIMIT 0x048u
#define ISK_LONG_USED 0x04Cu
#define ISK_KEY_VALID 0x050u
#define ISK_KEY_CTRL 0x054u
#define ISK_KEY_STATUS 0x058u

#define ISK_ID_VALUE 0x49534B50u
#define ISK_VERSION_VALUE 0x00010001u

/* VERSION fields */
#define ISK_VERSION_MAJOR(v) (((v) >> 16) & 0xFFFFu)
#define ISK_VERSION_MINOR(v) ((v) & 0xFFFFu)

/* BUILD fields */
#define ISK_BUILD_FULL (1u << 0)
#define ISK_BUILD_RINGS(v) (((v) >> 8) & 0xFu)
#define ISK_BUILD_SLOTS(v) (((v) >> 16) & 0x1Fu)
#define ISK_BUILD_CTXS(v) (((v) >> 24) & 0x1Fu)

/* Context states in CTX_STATE, two bits per context */
#define ISK_CTX_STATE_OF(v, k) (((v) >> (2u * (k))) & 0x3u)
#define ISK_CTX_INVALID 0u
#define ISK_CTX_LOADING 1u
#define ISK_CTX_VALID 2u

/* ERR_STATUS fields */
#define ISK_ERR_STATUS_COUNT(v) ((v) & 0x1Fu)
#define ISK_ERR_STATUS_OVERFLOW (1u << 8)
#define ISK_ERR_STATUS_LOST(v) (((v) >> 16) & 0xFFFFu)
#define ISK_ERR_LOG_DEPTH 16u

/* ERR_INFO fields */
#define ISK_ERR_INFO_INDEX(v) ((v) & 0x1FFFu)
#define ISK_ERR_INFO_RING(v) (((v) >> 16) & 0x7u)
/* the whole status: bits 3:0 from STATUS, bit 4 from STATUS_HI */
#define ISK_ERR_INFO_STATUS(v) ((((v) >> 20) & 0xFu) | (((v) >> 25) & 0x10u))
#define ISK_ERR_INFO_RESP(v) (((v) >> 24) & 0x3u)
#define ISK_ERR_INFO_WRITE (1u << 26)
#define ISK_ERR_INFO_CPL (1u << 27)
#define ISK_ERR_INFO_ADDR (1u << 28)
#define ISK_ERR_INFO_STATUS_HI (1u << 29)
#define ISK_ERR_INFO_VALID (1u << 31)
#define ISK_RESP_SLVERR 2u
#define ISK_RESP_DECERR 3u

/* ERR_CTRL bits */
#define ISK_ERR_CTRL_POP (1u << 0)
#define ISK_ERR_CTRL_CLEAR (1u << 1)

/* COAL_TICK: clock cycles per coalescing tick, minus one */
#define ISK_COAL_TICK_RESET 449u
#define ISK_COAL_TICK_MASK 0xFFFFu

/* LONG_LIMIT: job slots that descriptors of long rings may hold; a write of 0 is stored as 1 */
#define ISK_LONG_LIMIT_RESET 4u
#define ISK_LONG_LIMIT_MIN 1u
#define ISK_LONG_LIMIT_MAX 15u
#define ISK_LONG_LIMIT_MASK 0xFu

/* LONG_USED field */
#define ISK_LONG_USED_COUNT(v) ((v) & 0x1Fu)

/* KEY_CTRL bits (build F) */
#define ISK_KEY_CTRL_ZEROIZE (1u << 0)
#define ISK_KEY_CTRL_CLEAR (1u << 1)

/* KEY_STATUS fields (build F) */
#define ISK_KEY_STATUS_BUSY (1u << 0)
#define ISK_KEY_STATUS_MSG_ERR (1u << 1)
#define ISK_KEY_STATUS_REASON(v) (((v) >> 4) & 0x7u)
#define ISK_KEY_STATUS_COUNT(v) (((v) >> 8) & 0xFFu)
#define ISK_KEY_STATUS_SLOT(v) (((v) >> 16) & 0xFFu)
#define ISK_KEY_SLOTS 32u

/* Dropped s_key message reasons in KEY_STATUS */
#define ISK_KEY_ERR_SLOT 1u
#define ISK_KEY_ERR_WORDS 2u
#define ISK_KEY_ERR_RESERVED 3u
#define ISK_KEY_ERR_LAST_EARLY 4u
#define ISK_KEY_ERR_LAST_MISSING 5u

/* s_key message header word (build F), followed by two curve tag words and the key words */
#define ISK_KEY_HDR(slot, words, type) \
  ((uint64_t)((slot) & 0xFFu) | ((uint64_t)((words) & 0xFu) << 8) | ((uint64_t)((type) & 0x3u) << 12))
#define ISK_KEY_TYPE_EC 0u
#define ISK_KEY_TYPE_EDDSA 1u
#define ISK_KEY_TYPE_XDH 2u
#define ISK_KEY_TAG_WORDS 2u
#define ISK_KEY_SEED_WORDS 4u

/* Ring registers */
#define ISK_RINGS 8u
#define ISK_RING_BASE(r) (0x100u + 0x40u * (r))
#define ISK_SQ_BASE_LO 0x00u
#define ISK_SQ_BASE_HI 0x04u
#define ISK_CQ_BASE_LO 0x08u
#define ISK_CQ_BASE_HI 0x0Cu
#define ISK_SIZE 0x10u
#define ISK_CTRL 0x14u
#define ISK_PROD 0x18u
#define ISK_FETCH 0x1Cu
#define ISK_COMP 0x20u
#define ISK_STATUS 0x24u
#define ISK_IRQ 0x28u
#define ISK_IRQ_EN 0x2Cu
#define ISK_COAL 0x30u
#define ISK_PENDING 0x34u

/* SIZE limits */
#define ISK_SIZE_MIN 2u
#define ISK_SIZE_MAX 4096u

/* CTRL fields */
#define ISK_CTRL_ENABLE (1u << 0)
#define ISK_CTRL_ABORT (1u << 1)
#define ISK_CTRL_LEVEL_HIGH (1u << 4)
#define ISK_CTRL_LONG (1u << 5)
#define ISK_CTRL_WEIGHT(w) ((((w) - 1u) & 0xFu) << 8)
#define ISK_CTRL_LIMIT(n) ((((n) - 1u) & 0xFu) << 12)

/* PROD, FETCH and COMP fields */
#define ISK_IDX_INDEX(v) ((v) & 0xFFFu)
#define ISK_IDX_WRAP (1u << 12)

/* STATUS fields */
#define ISK_STATUS_STATE(v) ((v) & 0x3u)
#define ISK_STATUS_INFLIGHT(v) (((v) >> 8) & 0x1Fu)
#define ISK_RING_STOPPED 0u
#define ISK_RING_RUNNING 1u
#define ISK_RING_ABORTING 2u

/* IRQ and IRQ_EN bits */
#define ISK_IRQ_CPL (1u << 0)
#define ISK_IRQ_CPL_ERR (1u << 1)
#define ISK_IRQ_ERR (1u << 2)

/* COAL fields */
#define ISK_COAL_COUNT(n) ((n) & 0x1FFFu)
#define ISK_COAL_TIMEOUT(t) (((t) & 0xFFFFu) << 16)
#define ISK_COAL_RESET 0x00000001u

/* PENDING field */
#define ISK_PENDING_COUNT(v) ((v) & 0x1FFFu)
#define ISK_PENDING_MAX 4096u

/* Opcodes */
#define ISK_OP_CTX_LOAD 0x01u
#define ISK_OP_VERIFY 0x02u
#define ISK_OP_KEY_CHECK 0x03u
#define ISK_OP_DECOMPRESS 0x04u
#define ISK_OP_ED_VERIFY 0x05u
#define ISK_OP_FADD 0x10u
#define ISK_OP_FSUB 0x11u
#define ISK_OP_FMUL 0x12u
#define ISK_OP_FSQR 0x13u
#define ISK_OP_FINV 0x14u
#define ISK_OP_FEXP 0x15u
#define ISK_OP_PADD 0x20u
#define ISK_OP_PDBL 0x21u
#define ISK_OP_PCHECK 0x22u
#define ISK_OP_PMUL 0x23u
#define ISK_OP_PMUL2 0x24u
#define ISK_OP_SIGN 0x30u
#define ISK_OP_ECDH 0x31u
#define ISK_OP_KEYGEN 0x32u
#define ISK_OP_ED_SIGN 0x33u
#define ISK_OP_ED_KEYGEN 0x34u
#define ISK_OP_XDH 0x35u
#define ISK_OP_XDH_KEYGEN 0x36u
#define ISK_OP_MODEXP 0x40u

/* Descriptor flags */
#define ISK_DFLAG_MOD_N (1u << 0)
#define ISK_DFLAG_Y_ODD (1u << 1)
#define ISK_DFLAG_FORM(f) (((f) & 0x3u) << 2)
#define ISK_DFLAG_DERIVE (1u << 4)

/* Curve forms (CTX_LOAD flags bits 3:2) */
#define ISK_FORM_WEIERSTRASS 0u
#define ISK_FORM_EDWARDS 1u
#define ISK_FORM_MONTGOMERY 2u

/* Status codes */
#define ISK_ST_OK 0u
#define ISK_ST_SIG_INVALID 1u
#define ISK_ST_RANGE 2u
#define ISK_ST_NOT_ON_CURVE 3u
#define ISK_ST_NOT_SQUARE 4u
#define ISK_ST_INFINITY 5u
#define ISK_ST_CTX_INVALID 6u
#define ISK_ST_CTX_BUSY 7u
#define ISK_ST_CTX_PARAM 8u
#define ISK_ST_KEY_EMPTY 9u
#define ISK_ST_BAD_OPCODE 10u
#define ISK_ST_DESC_ERROR 11u
#define ISK_ST_BUS_ERROR 12u
#define ISK_ST_ABORTED 13u
#define ISK_ST_KEY_INVALID 14u
#define ISK_ST_SUBGROUP 15u
#define ISK_ST_MODULUS 16u
#define ISK_ST_FORM 17u
#define ISK_ST_MSG_CHANGED 18u

/* Descriptor, 64 bytes, little-endian fields */
struct isk_desc {
  uint8_t opcode;
  uint8_t ctx;
  uint8_t key;
  uint8_t flags;
  uint16_t len[4];
  uint8_t cofactor; /* CTX_LOAD of an E or M context */
  uint8_t reserved[3];
  uint64_t tag;
  uint64_t addr[4];
  uint64_t result;
};

/* Completion record, 16 bytes */
struct isk_cpl {
  uint64_t tag;
  uint8_t status;
  uint8_t opcode;
  uint16_t index;
  uint32_t reserved;
};

#define ISK_DESC_BYTES 64u
#define ISK_CPL_BYTES 16u

#endif
