/* Abacus-HCE in-memory layouts: the 64-byte descriptor and the 16-byte completion record.
 * Both are little-endian in memory: byte 0 of a field is its least significant byte. Every
 * multi-byte field below holds the little-endian image; store and load it through
 * hce_le16/32/64 (identity on little-endian CPUs, a byte swap on big-endian ones).
 * Enumeration values are those of the hardware package hce_pkg. */
#ifndef HCE_DESC_H
#define HCE_DESC_H

#include <stddef.h>
#include <stdint.h>

/* Operation, descriptor byte 0 */
enum hce_op {
  HCE_OP_HASH = 0x00,
  HCE_OP_HMAC = 0x01,
  HCE_OP_KMAC = 0x02, /* alg CSHAKE128 = KMAC128, CSHAKE256 = KMAC256 */
  HCE_OP_CHAIN = 0x03,
  HCE_OP_TREE = 0x04,
  HCE_OP_SAMPLE = 0x05 /* rejection sampling (HCE_FEAT_SAMPLE; DESC_INVALID without it) */
};

/* Algorithm, descriptor byte 1 bits 3:0. Bit 3 set: Keccak family. 6 and 7 are invalid. */
enum hce_alg {
  HCE_ALG_SHA224 = 0,
  HCE_ALG_SHA256 = 1,
  HCE_ALG_SHA384 = 2,
  HCE_ALG_SHA512 = 3,
  HCE_ALG_SHA512_224 = 4,
  HCE_ALG_SHA512_256 = 5,
  HCE_ALG_SHA3_224 = 8,
  HCE_ALG_SHA3_256 = 9,
  HCE_ALG_SHA3_384 = 10,
  HCE_ALG_SHA3_512 = 11,
  HCE_ALG_SHAKE128 = 12,
  HCE_ALG_SHAKE256 = 13,
  HCE_ALG_CSHAKE128 = 14,
  HCE_ALG_CSHAKE256 = 15
};

/* Flags, descriptor byte 2; bit 7 reserved, bit 6 masked. first|last is a one-shot job; first alone
 * starts a session; neither is an update; last alone finishes it; squeeze (last clear)
 * continues XOF output from the saved squeeze position. */
#define HCE_FLAG_FIRST   (1u << 0)
#define HCE_FLAG_LAST    (1u << 1)
#define HCE_FLAG_SQUEEZE (1u << 2)
#define HCE_FLAG_FENCE   (1u << 3)
#define HCE_FLAG_IRQ     (1u << 4)
#define HCE_FLAG_XOF     (1u << 5) /* KMAC only: KMACXOF */
#define HCE_FLAG_MASKED  (1u << 6) /* masked Keccak (HCE_FEAT_MASKED builds, one-shot Keccak
                                      HASH and KMAC jobs); else DESC_INVALID */

/* Completion status, record byte 6 */
enum hce_status {
  HCE_ST_OK = 0x00,
  HCE_ST_DESC_INVALID = 0x01, /* detail names the field */
  HCE_ST_DESC_BUS = 0x02,
  HCE_ST_DESC_ECC = 0x03,
  HCE_ST_DATA_BUS = 0x04,
  HCE_ST_DATA_ECC = 0x05,
  HCE_ST_WRITE_BUS = 0x06, /* output may be partly written */
  HCE_ST_STACK_ECC = 0x07,
  HCE_ST_CTX_ECC = 0x08,
  HCE_ST_CTX_INVALID = 0x09,
  HCE_ST_KEY_EMPTY = 0x0A,
  HCE_ST_KEY_POLICY = 0x0B,
  HCE_ST_KEY_ZEROIZED = 0x0C,
  HCE_ST_KEY_ECC = 0x0D,
  HCE_ST_STATE_PARITY = 0x0E,
  HCE_ST_ABORTED = 0x0F,
  HCE_ST_UNSUPPORTED = 0x10,
  HCE_ST_ENTROPY_TIMEOUT = 0x11, /* masked job waited ENT_TIMEOUT eclk for seeds (MASKED) */
  HCE_ST_FAULT = 0x12, /* recompute mismatch of a verified job (build option VERIFY) */
  HCE_ST_PACKET_TOO_LONG = 0x13, /* inline stream: packet past its maximum or the buffer */
  HCE_ST_STREAM_TID = 0x14, /* inline stream: disabled or unknown TID */
  /* engine-internal (a job that runs again); never in a completion record */
  HCE_ST_RETRY = 0x7F
};

/* CHAIN parameters, descriptor bytes 48-63 */
typedef struct {
  uint8_t steps;       /* byte 48: 1..255 */
  uint8_t ctr_off0;    /* byte 49: first counter offset in the template */
  uint8_t ctr_off1;    /* byte 50: second counter offset, 0xFF = unused */
  uint8_t ctr_width;   /* byte 51: counter bytes 1..4, big-endian in the template */
  uint8_t fb_off;      /* byte 52: offset of the previous step's output */
  uint8_t fb_len;      /* byte 53: bytes of the previous output patched per step */
  uint16_t rsvd;       /* bytes 54-55: zero */
  uint32_t ctr_start;  /* bytes 56-59: counter value of the first step (LE) */
  uint32_t rsvd_hi;    /* bytes 60-63: zero */
} hce_chain_params_t;

/* TREE parameters, descriptor bytes 48-63 */
typedef struct {
  uint16_t leaf_count;   /* bytes 48-49: 1..4096 (LE) */
  uint8_t rsvd;          /* byte 50: zero */
  uint8_t child_off;     /* byte 51: offset of the two children in the template */
  uint8_t height_off;    /* byte 52: offset of the 8-bit node height */
  uint8_t index_off;     /* byte 53: offset of the 32-bit node index */
  uint8_t node_len;      /* byte 54: node output bytes (truncation) */
  uint8_t stack_limit;   /* byte 55: live entries kept on chip, 0 = stack size */
  uint64_t scratch_addr; /* bytes 56-63: node-stack spill buffer (LE) */
} hce_tree_params_t;

/* SAMPLE parameters, descriptor bytes 48-63: N coefficients of the SHAKE stream, candidates of
 * group_bits bits least significant bit first, masked to width_bits, kept while below modulus */
typedef struct {
  uint16_t coef_count; /* bytes 48-49: N, 1..1024 (LE) */
  uint8_t group_bits;  /* byte 50: g, 4, 8, 12, 16 or 24 */
  uint8_t width_bits;  /* byte 51: w, 1..g */
  uint32_t modulus;    /* bytes 52-55: q, 1..2^w (LE); at most 2^16 with 2-byte coefficients */
  uint8_t coef_fmt;    /* byte 56: [2:0] coefficient bytes 2 or 4, [5:4] enum hce_sample_map */
  uint8_t rsvd[7];     /* bytes 57-63: zero */
} hce_sample_params_t;

/* SAMPLE value map (coef_fmt[5:4]): FIPS 204 CoeffFromHalfByte, two's-complement output */
enum hce_sample_map {
  HCE_SAMPLE_MAP_NONE = 0, /* the kept candidate */
  HCE_SAMPLE_MAP_ETA2 = 1, /* 2 - (z mod 5); needs g = w = 4, q = 15 */
  HCE_SAMPLE_MAP_ETA4 = 2  /* 4 - z; needs g = w = 4, q = 9 */
};

#define HCE_SAMPLE_COEF_MAX 1024u

/* Descriptor: 64 bytes, one SQ entry. Reserved fields must be zero (else DESC_INVALID). */
typedef struct {
  uint8_t op;        /* byte 0: enum hce_op */
  uint8_t alg;       /* byte 1: [3:0] enum hce_alg, [7:4] zero */
  uint8_t flags;     /* byte 2: HCE_FLAG_*, [7:6] zero */
  uint8_t rsvd0;     /* byte 3: zero */
  uint8_t ctx_slot;  /* byte 4: context slot (sessions, CHAIN/TREE midstate) */
  uint8_t key_slot;  /* byte 5: key slot (HMAC, KMAC) */
  uint16_t rsvd1;    /* bytes 6-7: zero */
  uint32_t tag;      /* bytes 8-11: returned in the completion record (there 0 for
                        DESC_BUS and DESC_ECC, whose descriptor words are not trusted) */
  uint32_t out_len;  /* bytes 12-15: output bytes, 0 = algorithm default */
  uint64_t src_addr; /* bytes 16-23: source, any alignment; bits 63:48 zero */
  uint64_t dst_addr; /* bytes 24-31: destination, any alignment; bits 63:48 zero */
  uint64_t aux_addr; /* bytes 32-39: N then S (cSHAKE), S (KMAC), template (CHAIN/TREE) */
  uint32_t src_len;  /* bytes 40-43: source bytes */
  uint16_t aux_len0; /* bytes 44-45: N bytes (cSHAKE); template bytes (CHAIN/TREE) */
  uint16_t aux_len1; /* bytes 46-47: S bytes (cSHAKE, KMAC) */
  union {
    uint8_t raw[16];
    hce_chain_params_t chain;
    hce_tree_params_t tree;
    hce_sample_params_t sample;
  } params; /* bytes 48-63: zero for HASH, HMAC, KMAC */
} hce_desc_t;

/* Completion record: 16 bytes, one CQ entry, written by the engine in one burst. */
typedef struct {
  uint32_t tag;       /* bytes 0-3: the descriptor's tag; 0 for DESC_BUS and DESC_ECC (and
                         ABORTED of such a descriptor): find it by sq_idx */
  uint16_t sq_idx;    /* bytes 4-5: SQ index of the descriptor */
  uint8_t status;     /* byte 6: enum hce_status */
  uint8_t phase;      /* byte 7: [0] phase, 1 on the first pass around the CQ; [7:1] zero */
  uint32_t out_bytes; /* bytes 8-11: output bytes written */
  uint16_t detail;    /* bytes 12-13: failing field, RAM address or slot */
  uint16_t rsvd;      /* bytes 14-15: zero */
} hce_cpl_t;

#define HCE_CPL_PHASE 0x01u

_Static_assert(sizeof(hce_chain_params_t) == 16, "chain params are 16 bytes");
_Static_assert(sizeof(hce_tree_params_t) == 16, "tree params are 16 bytes");
_Static_assert(sizeof(hce_sample_params_t) == 16, "sample params are 16 bytes");
_Static_assert(offsetof(hce_sample_params_t, modulus) == 4, "modulus at byte 52");
_Static_assert(offsetof(hce_sample_params_t, coef_fmt) == 8, "coef_fmt at byte 56");
_Static_assert(sizeof(hce_desc_t) == 64, "descriptor is 64 bytes");
_Static_assert(offsetof(hce_desc_t, tag) == 8, "tag at byte 8");
_Static_assert(offsetof(hce_desc_t, src_addr) == 16, "src_addr at byte 16");
_Static_assert(offsetof(hce_desc_t, src_len) == 40, "src_len at byte 40");
_Static_assert(offsetof(hce_desc_t, aux_len1) == 46, "aux_len1 at byte 46");
_Static_assert(offsetof(hce_desc_t, params) == 48, "params at byte 48");
_Static_assert(offsetof(hce_tree_params_t, scratch_addr) == 8, "scratch_addr at byte 56");
_Static_assert(sizeof(hce_cpl_t) == 16, "completion record is 16 bytes");
_Static_assert(offsetof(hce_cpl_t, status) == 6, "status at byte 6");
_Static_assert(offsetof(hce_cpl_t, out_bytes) == 8, "out_bytes at byte 8");
_Static_assert(offsetof(hce_cpl_t, detail) == 12, "detail at byte 12");

/* CPU value <-> little-endian memory image; the conversion is its own inverse. */
#if defined(__BYTE_ORDER__) && (__BYTE_ORDER__ == __ORDER_BIG_ENDIAN__)
static inline uint16_t hce_le16(uint16_t v) { return __builtin_bswap16(v); }
static inline uint32_t hce_le32(uint32_t v) { return __builtin_bswap32(v); }
static inline uint64_t hce_le64(uint64_t v) { return __builtin_bswap64(v); }
#else
static inline uint16_t hce_le16(uint16_t v) { return v; }
static inline uint32_t hce_le32(uint32_t v) { return v; }
static inline uint64_t hce_le64(uint64_t v) { return v; }
#endif

#endif /* HCE_DESC_H */
