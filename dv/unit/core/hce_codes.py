"""Encodings of hce_pkg used by the unit testbenches (typed from the package's enums)."""

ALG_CODE = {
    "sha224": 0,
    "sha256": 1,
    "sha384": 2,
    "sha512": 3,
    "sha512_224": 4,
    "sha512_256": 5,
    "sha3_224": 8,
    "sha3_256": 9,
    "sha3_384": 10,
    "sha3_512": 11,
    "shake128": 12,
    "shake256": 13,
    "cshake128": 14,
    "cshake256": 15,
}

# hce_core_op_e
CORE_INIT = 0
CORE_BLOCK = 1
CORE_PERMUTE = 2
CORE_DIGEST = 3
CORE_CLEAR = 4

# hce_op_e
OP_HASH = 0
OP_HMAC = 1
OP_KMAC = 2
OP_CHAIN = 3
OP_TREE = 4

# hce_flags_t bit positions (bit 0 = first)
FLAG_FIRST = 1 << 0
FLAG_LAST = 1 << 1
FLAG_SQUEEZE = 1 << 2
FLAG_FENCE = 1 << 3
FLAG_IRQ = 1 << 4
FLAG_XOF = 1 << 5

# hce_out_kind_e
OUT_DATA = 0
OUT_STATUS = 1
OUT_BURST_WORDS = 16

# hce_status_e
ST_OK = 0x00
ST_DATA_BUS = 0x04
ST_DATA_ECC = 0x05
ST_CTX_ECC = 0x08
ST_CTX_INVALID = 0x09
ST_STATE_PARITY = 0x0E
ST_ABORTED = 0x0F
ST_UNSUPPORTED = 0x10
ST_RETRY = 0x7F

# hce_ctx_op_e and the slot layout (CTX_W_*)
CTX_OP_READ = 0
CTX_OP_WRITE = 1
CTX_OP_INVAL = 2
CTX_W_META = 0
CTX_W_COUNT = 1
CTX_W_STATE = 3
CTX_W_PART = 28
CTX_W_USED = 49

STATUS_NAME = {
    0x00: "OK", 0x01: "DESC_INVALID", 0x02: "DESC_BUS", 0x03: "DESC_ECC", 0x04: "DATA_BUS",
    0x05: "DATA_ECC", 0x06: "WRITE_BUS", 0x07: "STACK_ECC", 0x08: "CTX_ECC", 0x09: "CTX_INVALID",
    0x0A: "KEY_EMPTY", 0x0B: "KEY_POLICY", 0x0C: "KEY_ZEROIZED", 0x0D: "KEY_ECC",
    0x0E: "STATE_PARITY", 0x0F: "ABORTED", 0x10: "UNSUPPORTED", 0x7F: "RETRY",
}

LANES = 2
BLK_WORDS = 21
