"""Transaction-level reference model of Abacus-HCE: queues, descriptors, jobs and completions.

Written from the block's specification (the requirements, the architecture and the shared
package's in-memory layouts), never from the RTL. It predicts, per submitted descriptor:

- the completion record's content: tag, SQ index, status, output byte count, zero reserved
  fields (the CQ slot and phase bit follow from the order in which records arrive);
- the bytes at the destination (digest, truncated digest or XOF output);
- the effect of AXI errors on descriptor reads, data reads and data writes (DESC_BUS with the
  first error response of the descriptor's beats as detail, DATA_BUS, WRITE_BUS) and of
  descriptor validation (DESC_INVALID with the detail code of the first failing check of the
  queue manager's specification);
- the tag rule of an untrusted descriptor: a DESC_BUS or DESC_ECC completion (and an ABORTED
  completion of such a descriptor) carries tag 0 in its record and in its error-log record,
  with the exact SQ index, since the data of an error beat is undefined and a word with an
  uncorrectable error is not trusted;
- the queue's halt-or-continue policy and which records must raise the CQ interrupt (those of
  irq-flagged jobs, and every completion the queue manager writes without running the job);
- the error-log record of every non-OK completion, and the reset value of every register.

Weighted round-robin and the completion order are not predicted cycle by cycle: the model
checks invariants instead (each SQ entry completes exactly once, CQ slots are written in ring
order with the phase of their pass, a CQ slot is never written before software freed it).

Digests come from hce_hash_model (an independent pure-Python implementation of FIPS 180-4,
FIPS 202 and SP 800-185); where that module is missing, hashlib and pycryptodome stand behind
the same call.
"""

from __future__ import annotations

import dataclasses
import struct
from typing import Callable, Dict, List, Optional, Tuple

try:  # the project's independent hash model
    import hce_hash_model as _hash_model
except ImportError:  # pragma: no cover - fallback behind the same call
    _hash_model = None

# ------------------------------------------------------------------------------------------------
# Encodings (shared package: hce_op_e, hce_alg_e, hce_flags_t, hce_status_e, register map)
# ------------------------------------------------------------------------------------------------
OP_HASH, OP_HMAC, OP_KMAC, OP_CHAIN, OP_TREE, OP_SAMPLE = range(6)

ALG_CODE = {
    "sha224": 0, "sha256": 1, "sha384": 2, "sha512": 3, "sha512_224": 4, "sha512_256": 5,
    "sha3_224": 8, "sha3_256": 9, "sha3_384": 10, "sha3_512": 11,
    "shake128": 12, "shake256": 13, "cshake128": 14, "cshake256": 15,
}
ALG_NAME = {v: k for k, v in ALG_CODE.items()}

DIGEST_BYTES = {
    "sha224": 28, "sha256": 32, "sha384": 48, "sha512": 64, "sha512_224": 28, "sha512_256": 32,
    "sha3_224": 28, "sha3_256": 32, "sha3_384": 48, "sha3_512": 64,
    "shake128": 32, "shake256": 64, "cshake128": 32, "cshake256": 64,
}
BLOCK_BYTES = {
    "sha224": 64, "sha256": 64, "sha384": 128, "sha512": 128, "sha512_224": 128,
    "sha512_256": 128, "sha3_224": 144, "sha3_256": 136, "sha3_384": 104, "sha3_512": 72,
    "shake128": 168, "shake256": 136, "cshake128": 168, "cshake256": 136,
}
XOF_ALGS = ("shake128", "shake256", "cshake128", "cshake256")
SHA2_ALGS = ("sha224", "sha256", "sha384", "sha512", "sha512_224", "sha512_256")
KECCAK_ALGS = ("sha3_224", "sha3_256", "sha3_384", "sha3_512", "shake128", "shake256",
               "cshake128", "cshake256")

FLAG_FIRST = 1 << 0
FLAG_LAST = 1 << 1
FLAG_SQUEEZE = 1 << 2
FLAG_FENCE = 1 << 3
FLAG_IRQ = 1 << 4
FLAG_XOF = 1 << 5
FLAGS_RSVD_MASK = 0xC0

ST_OK = 0x00
ST_DESC_INVALID = 0x01
ST_DESC_BUS = 0x02
ST_DESC_ECC = 0x03
ST_DATA_BUS = 0x04
ST_DATA_ECC = 0x05
ST_WRITE_BUS = 0x06
ST_STACK_ECC = 0x07
ST_CTX_ECC = 0x08
ST_CTX_INVALID = 0x09
ST_KEY_EMPTY = 0x0A
ST_KEY_POLICY = 0x0B
ST_KEY_ZEROIZED = 0x0C
ST_KEY_ECC = 0x0D
# Detail field of the KEY_* statuses (programming guide, completion record): always 0; the key
# slot is the descriptor's key_slot, and a KEY_ECC word address is in the error-log record.
KEY_STATUS_DETAIL = 0
ST_STATE_PARITY = 0x0E
ST_ABORTED = 0x0F
ST_UNSUPPORTED = 0x10
# A masked job waited ENT_TIMEOUT eclk for PRNG seeds (masked Keccak option, masking page).
ST_ENTROPY_TIMEOUT = 0x11
STATUS_NAME = {
    0x00: "OK", 0x01: "DESC_INVALID", 0x02: "DESC_BUS", 0x03: "DESC_ECC", 0x04: "DATA_BUS",
    0x05: "DATA_ECC", 0x06: "WRITE_BUS", 0x07: "STACK_ECC", 0x08: "CTX_ECC",
    0x09: "CTX_INVALID", 0x0A: "KEY_EMPTY", 0x0B: "KEY_POLICY", 0x0C: "KEY_ZEROIZED",
    0x0D: "KEY_ECC", 0x0E: "STATE_PARITY", 0x0F: "ABORTED", 0x10: "UNSUPPORTED",
    0x11: "ENTROPY_TIMEOUT",
}

ADDR_W = 48
DESC_BYTES = 64
CPL_BYTES = 16
RING_LOG2_MIN = 2
RING_LOG2_MAX = 12
TREE_LEAVES_MAX = 4096

# Register map (byte offsets)
REG_ID = 0x000
REG_VERSION = 0x004
REG_CFG0 = 0x008
REG_CFG1 = 0x00C
REG_CFG2 = 0x010
REG_CFG3 = 0x014
REG_CTRL = 0x020
REG_STATUS = 0x024
REG_INTR_RAW = 0x040
REG_INTR_MASK = 0x044
REG_INTR_STATUS = 0x048
QREG_BASE = 0x100
QREG_STRIDE = 0x040
QREG_SQ_BASE_LO = 0x00
QREG_SQ_BASE_HI = 0x04
QREG_CQ_BASE_LO = 0x08
QREG_CQ_BASE_HI = 0x0C
QREG_SIZE = 0x10
QREG_SQ_TAIL = 0x14
QREG_SQ_HEAD = 0x18
QREG_CQ_HEAD = 0x1C
QREG_CQ_TAIL = 0x20
QREG_CTRL = 0x24
QREG_STATUS = 0x28
QREG_CMD = 0x2C
REG_ERRLOG_STATUS = 0x400
REG_ERRLOG_DATA0 = 0x404
REG_ERRLOG_DATA1 = 0x408
REG_ERRLOG_DATA2 = 0x40C
REG_ERRLOG_POP = 0x410
REG_CORR_CNT_BASE = 0x420
NUM_RAM_IDS = 8
REG_INJECT = 0x460
REG_INJECT_BITS = 0x464
REG_SCRUB_CTRL = 0x468
REG_KEY_DATA_BASE = 0x500
KEY_DATA_WORDS = 16
HCE_ID_VALUE = 0x48434531
HCE_VERSION_VALUE = 0x00010000
HCE_CFG3_VALUE = 0x00003006
SCRUB_CTRL_RESET = 0x01000000
QSIZE_RESET = 0x00000202
QCTRL_RESET = 0x00000100
QSTATUS_RESET = 0x00000002
INTR_ERR_BIT = 16


def qreg(q: int, off: int) -> int:
    """Byte address of a per-queue register."""
    return QREG_BASE + q * QREG_STRIDE + off


# ------------------------------------------------------------------------------------------------
# Configurations (top-level parameters of the two shipped builds)
# ------------------------------------------------------------------------------------------------
@dataclasses.dataclass(frozen=True)
class HceConfig:
    name: str
    num_cores: int
    num_queues: int
    num_contexts: int
    num_keys: int
    axi_data_w: int
    rd_outstanding: int
    rd_buf_bytes: int
    wr_outstanding: int
    prefetch_per_queue: int
    tree_stack_entries: int
    dispatch_window: int
    sha2_rounds_per_cycle: int = 1  # SHA2_ROUNDS_PER_CYCLE (REG_FEATURE bit FEAT_SHA2_2R)
    verify_built: bool = False  # VERIFY: the descriptor's verify flag (byte 2 bit 7) is legal
    inline_en: bool = False  # INLINE_EN (REG_FEATURE bit FEAT_INLINE, inline registers)
    inline_buf_bytes: int = 32768  # INLINE_BUF_BYTES
    masked_keccak: bool = False  # MASKED_KECCAK (REG_FEATURE bit FEAT_MASKED)

    @property
    def beat_bytes(self) -> int:
        return self.axi_data_w // 8

    def cfg_words(self) -> Tuple[int, int, int]:
        """CFG0, CFG1 and CFG2 as the register map defines them from the parameters."""
        cfg0 = self.num_cores | (self.num_queues << 8) | (self.num_contexts << 16) | \
            (self.num_keys << 24)
        cfg1 = self.beat_bytes | (self.rd_outstanding << 8) | (self.wr_outstanding << 16) | \
            (self.prefetch_per_queue << 24)
        cfg2 = self.rd_buf_bytes | (self.tree_stack_entries << 16) | \
            (self.dispatch_window << 24)
        return cfg0, cfg1, cfg2

    def reset_values(self) -> List[Tuple[str, int, int, int]]:
        """(name, offset, mask, value) of every local register whose read value after
        either reset the register map fixes. Status bits that depend on traffic are masked;
        write-only registers read 0."""
        cfg0, cfg1, cfg2 = self.cfg_words()
        regs = [
            ("ID", REG_ID, 0xFFFFFFFF, HCE_ID_VALUE),
            ("VERSION", REG_VERSION, 0xFFFFFFFF, HCE_VERSION_VALUE),
            ("CFG0", REG_CFG0, 0xFFFFFFFF, cfg0),
            ("CFG1", REG_CFG1, 0xFFFFFFFF, cfg1),
            ("CFG2", REG_CFG2, 0xFFFFFFFF, cfg2),
            ("CFG3", REG_CFG3, 0xFFFFFFFF, HCE_CFG3_VALUE),
            ("CTRL", REG_CTRL, 0xFFFFFFFF, 0),
            ("STATUS", REG_STATUS, 0x1, 0x1),
            ("INTR_RAW", REG_INTR_RAW, 0xFFFFFFFF, 0),
            ("INTR_MASK", REG_INTR_MASK, 0xFFFFFFFF, 0),
            ("INTR_STATUS", REG_INTR_STATUS, 0xFFFFFFFF, 0),
            ("ERRLOG_STATUS", REG_ERRLOG_STATUS, 0xFFFFFFFF, 0),
            ("ERRLOG_DATA0", REG_ERRLOG_DATA0, 0xFFFFFFFF, 0),
            ("ERRLOG_DATA1", REG_ERRLOG_DATA1, 0xFFFFFFFF, 0),
            ("ERRLOG_DATA2", REG_ERRLOG_DATA2, 0xFFFFFFFF, 0),
            ("INJECT", REG_INJECT, 0xFFFFFFFF, 0),
            ("INJECT_BITS", REG_INJECT_BITS, 0xFFFFFFFF, 0),
            ("SCRUB_CTRL", REG_SCRUB_CTRL, 0xFFFFFFFF, SCRUB_CTRL_RESET),
        ]
        regs += [(f"CORR_CNT[{r}]", REG_CORR_CNT_BASE + 4 * r, 0xFFFFFFFF, 0)
                 for r in range(NUM_RAM_IDS)]
        regs += ras_reset_values(self.num_queues)
        if self.inline_en:
            regs += inline_reset_values(self.inline_buf_bytes)
        regs += [(f"KEY_DATA[{w}]", REG_KEY_DATA_BASE + 4 * w, 0xFFFFFFFF, 0)
                 for w in range(KEY_DATA_WORDS)]
        for q in range(self.num_queues):
            for name, off, val in (("SQ_BASE_LO", QREG_SQ_BASE_LO, 0),
                                   ("SQ_BASE_HI", QREG_SQ_BASE_HI, 0),
                                   ("CQ_BASE_LO", QREG_CQ_BASE_LO, 0),
                                   ("CQ_BASE_HI", QREG_CQ_BASE_HI, 0),
                                   ("SIZE", QREG_SIZE, QSIZE_RESET),
                                   ("SQ_TAIL", QREG_SQ_TAIL, 0), ("SQ_HEAD", QREG_SQ_HEAD, 0),
                                   ("CQ_HEAD", QREG_CQ_HEAD, 0), ("CQ_TAIL", QREG_CQ_TAIL, 0),
                                   ("CTRL", QREG_CTRL, QCTRL_RESET),
                                   ("STATUS", QREG_STATUS, QSTATUS_RESET),
                                   ("CMD", QREG_CMD, 0)):
                regs.append((f"Q{q}.{name}", qreg(q, off), 0xFFFFFFFF, val))
        return regs


CONFIGS = {
    "datacenter_rot": HceConfig("datacenter_rot", 4, 8, 64, 16, 128, 16, 4096, 8, 4, 64, 16),
    "secure_boot": HceConfig("secure_boot", 1, 2, 4, 2, 64, 2, 512, 2, 4, 64, 4),
}
# Datacenter-RoT with the option of two SHA-2 rounds per cycle (rtl/cfg/datacenter_rot_2r.f).
CONFIGS["datacenter_rot_2r"] = HceConfig("datacenter_rot_2r", 4, 8, 64, 16, 128, 16, 4096, 8, 4,
                                         64, 16, 2)
# Datacenter-RoT with the recompute option (rtl/cfg/datacenter_rot_verify.f): the descriptor's
# verify flag is legal (a verified job's result is the unverified one's); FEAT_VERIFY stays
# clear until the option is complete.
CONFIGS["datacenter_rot_verify"] = HceConfig("datacenter_rot_verify", 4, 8, 64, 16, 128, 16,
                                             4096, 8, 4, 64, 16, verify_built=True)
# Datacenter-RoT with the masked Keccak option (rtl/cfg/datacenter_rot_masked.f): FEAT_MASKED,
# the descriptor's masked flag legal on one-shot Keccak-family HASH and KMAC jobs (the
# masking page; masked sessions, CHAIN and TREE are not built in this release).
CONFIGS["datacenter_rot_masked"] = HceConfig("datacenter_rot_masked", 4, 8, 64, 16, 128, 16,
                                             4096, 8, 4, 64, 16, masked_keccak=True)
# Datacenter-RoT with the AXI4-Stream inline path (rtl/cfg/datacenter_rot_inline.f): stream
# ports, profile and global registers, FEAT_INLINE; the job path is not built (doc/units/inline).
CONFIGS["datacenter_rot_inline"] = HceConfig("datacenter_rot_inline", 4, 8, 64, 16, 128, 16,
                                             4096, 8, 4, 64, 16, inline_en=True,
                                             inline_buf_bytes=32768)


# ------------------------------------------------------------------------------------------------
# Digest helper: hce_hash_model when present, hashlib / pycryptodome otherwise
# ------------------------------------------------------------------------------------------------
def _fallback_digest(alg: str, msg: bytes, out_len: Optional[int] = None, n: bytes = b"",
                     s: bytes = b"") -> bytes:
    import hashlib
    dlen = DIGEST_BYTES[alg]
    if out_len is None:
        out_len = dlen
    if alg in ("shake128", "shake256") or (alg.startswith("cshake") and not n and not s):
        h = hashlib.new("shake_128" if alg.endswith("128") else "shake_256", msg)
        return h.digest(out_len)
    if alg.startswith("cshake"):
        from Crypto.Hash import cSHAKE128, cSHAKE256
        mod = cSHAKE128 if alg == "cshake128" else cSHAKE256
        # pycryptodome's public new() has no function-name argument; its _new() takes one.
        return mod._new(msg, s, n).read(out_len)
    return hashlib.new(alg, msg).digest()[:out_len]


def model_digest(alg: str, msg: bytes, out_len: Optional[int] = None, n: bytes = b"",
                 s: bytes = b"") -> bytes:
    """digest(alg, msg, out_len, n, s) of the project's hash model."""
    if _hash_model is not None:
        return _hash_model.digest(alg, msg, out_len, n, s)
    return _fallback_digest(alg, msg, out_len, n, s)


def hash_model_source() -> str:
    return "hce_hash_model" if _hash_model is not None else "hashlib/pycryptodome fallback"


# ------------------------------------------------------------------------------------------------
# Descriptor and completion record (byte layouts of hce_desc_t and hce_cpl_t)
# ------------------------------------------------------------------------------------------------
@dataclasses.dataclass
class HceDescriptor:
    op: int = OP_HASH
    alg: int = 1
    alg_rsvd: int = 0
    flags: int = FLAG_FIRST | FLAG_LAST
    flags_rsvd: int = 0
    rsvd0: int = 0
    ctx_slot: int = 0
    key_slot: int = 0
    rsvd1: int = 0
    tag: int = 0
    out_len: int = 0
    src_addr: int = 0
    dst_addr: int = 0
    aux_addr: int = 0
    src_len: int = 0
    aux_len0: int = 0
    aux_len1: int = 0
    params: bytes = bytes(16)

    def pack(self) -> bytes:
        b = bytearray(DESC_BYTES)
        b[0] = self.op & 0xFF
        b[1] = (self.alg & 0xF) | ((self.alg_rsvd & 0xF) << 4)
        b[2] = (self.flags & 0x3F) | ((self.flags_rsvd & 0x3) << 6)
        b[3] = self.rsvd0 & 0xFF
        b[4] = self.ctx_slot & 0xFF
        b[5] = self.key_slot & 0xFF
        struct.pack_into("<H", b, 6, self.rsvd1 & 0xFFFF)
        struct.pack_into("<I", b, 8, self.tag & 0xFFFFFFFF)
        struct.pack_into("<I", b, 12, self.out_len & 0xFFFFFFFF)
        struct.pack_into("<Q", b, 16, self.src_addr & (2**64 - 1))
        struct.pack_into("<Q", b, 24, self.dst_addr & (2**64 - 1))
        struct.pack_into("<Q", b, 32, self.aux_addr & (2**64 - 1))
        struct.pack_into("<I", b, 40, self.src_len & 0xFFFFFFFF)
        struct.pack_into("<H", b, 44, self.aux_len0 & 0xFFFF)
        struct.pack_into("<H", b, 46, self.aux_len1 & 0xFFFF)
        assert len(self.params) == 16
        b[48:64] = self.params
        return bytes(b)

    @classmethod
    def unpack(cls, b: bytes) -> "HceDescriptor":
        assert len(b) == DESC_BYTES
        return cls(
            op=b[0], alg=b[1] & 0xF, alg_rsvd=b[1] >> 4, flags=b[2] & 0x3F,
            flags_rsvd=b[2] >> 6, rsvd0=b[3], ctx_slot=b[4], key_slot=b[5],
            rsvd1=struct.unpack_from("<H", b, 6)[0], tag=struct.unpack_from("<I", b, 8)[0],
            out_len=struct.unpack_from("<I", b, 12)[0],
            src_addr=struct.unpack_from("<Q", b, 16)[0],
            dst_addr=struct.unpack_from("<Q", b, 24)[0],
            aux_addr=struct.unpack_from("<Q", b, 32)[0],
            src_len=struct.unpack_from("<I", b, 40)[0],
            aux_len0=struct.unpack_from("<H", b, 44)[0],
            aux_len1=struct.unpack_from("<H", b, 46)[0], params=bytes(b[48:64]))


@dataclasses.dataclass
class HceCompletion:
    tag: int = 0
    sq_idx: int = 0
    status: int = 0
    phase: int = 0
    rsvd_b7: int = 0
    out_bytes: int = 0
    detail: int = 0
    rsvd: int = 0

    def pack(self) -> bytes:
        return struct.pack("<IHBBIHH", self.tag, self.sq_idx, self.status,
                           (self.phase & 1) | ((self.rsvd_b7 & 0x7F) << 1), self.out_bytes,
                           self.detail, self.rsvd)

    @classmethod
    def unpack(cls, b: bytes) -> "HceCompletion":
        assert len(b) == CPL_BYTES
        tag, sq_idx, status, b7, out_bytes, detail, rsvd = struct.unpack("<IHBBIHH", b)
        return cls(tag, sq_idx, status, b7 & 1, b7 >> 1, out_bytes, detail, rsvd)

    def __str__(self) -> str:
        return (f"cpl(tag=0x{self.tag:08x} sq_idx={self.sq_idx} "
                f"status={STATUS_NAME.get(self.status, hex(self.status))} phase={self.phase} "
                f"out_bytes={self.out_bytes} detail=0x{self.detail:04x} "
                f"rsvd=0x{self.rsvd:04x}/0x{self.rsvd_b7:02x})")


# ------------------------------------------------------------------------------------------------
# Memory error map (what the memory agent injects, as the model sees it)
# ------------------------------------------------------------------------------------------------
@dataclasses.dataclass
class HceErrRange:
    lo: int          # first byte address
    hi: int          # one past the last byte
    resp: int        # 2 = SLVERR, 3 = DECERR
    on_read: bool = True
    on_write: bool = True

    def hits(self, lo: int, hi: int, beat_bytes: int, write: bool) -> bool:
        """True when an access of the beats covering [lo, hi) touches the range."""
        if hi <= lo or (write and not self.on_write) or (not write and not self.on_read):
            return False
        blo = lo - lo % beat_bytes
        bhi = hi + (-hi) % beat_bytes
        return blo < self.hi and self.lo < bhi


# ------------------------------------------------------------------------------------------------
# Expected result of one descriptor
# ------------------------------------------------------------------------------------------------
@dataclasses.dataclass
class HceExpect:
    queue: int
    sq_idx: int
    tag: int
    status: int
    out_bytes: Optional[int]         # None: not predicted (WRITE_BUS partial writes)
    dst_addr: int
    dst_len: int                     # bytes the job may write at dst_addr
    out_data: Optional[bytes]        # expected bytes at dst_addr (OK only)
    desc_untrusted: bool = False     # descriptor read had an error beat, or an uncorrectable
                                     # prefetch-buffer error: its record carries tag 0
    irq: bool = False                # the record must raise the queue's CQ interrupt
    direct: bool = False             # completed by the queue manager without running the job
    detail: Optional[int] = None     # expected detail field (None: not predicted)
    halts: bool = False              # a non-OK completion on a HALT-policy queue
    alt_status: Tuple[int, ...] = ()  # an injected RAM error whose victim is not known: one
                                     # of these statuses (no output) is accepted as well
    desc: Optional[HceDescriptor] = None
    alg: str = ""
    msg: bytes = b""
    n: bytes = b""
    s: bytes = b""
    abort_ok: bool = False           # the queue was aborted after the job had left the queue
                                     # manager: an ABORTED record is accepted as well
    aborted_in_engine: bool = False  # set when such a job's record came back ABORTED
    session_part: str = ""           # first, update, last or squeeze ("" for one-shot)
    xof_skip: int = 0                # XOF bytes of the session's stream before this output:
                                     # the output is bytes xof_skip.. of the one-shot XOF of msg
    op: int = OP_HASH                # descriptor operation
    mac_key: Optional[bytes] = None  # HMAC and KMAC: the key the output is computed with
    xof: bool = False                # KMACXOF
    # CHAIN and TREE: every hash the job computes, as (message prefix || T, output bytes,
    # output), for the independent check of each step or node; None for other operations
    hash_steps: Optional[List[Tuple[bytes, int, bytes]]] = None
    scratch: Tuple[int, int] = (0, 0)   # TREE: byte range spill bursts may write
    spill_must: int = 0              # TREE: stack depths 0..spill_must-1 are spilled for sure

    @property
    def record_tag(self) -> int:
        """Tag the completion record and its error-log record must carry: the descriptor's
        tag, or 0 for a descriptor whose words cannot be trusted (DESC_BUS, DESC_ECC and an
        ABORTED completion of such a descriptor)."""
        return 0 if self.desc_untrusted else self.tag

    def describe(self) -> str:
        return (f"q{self.queue} sq_idx={self.sq_idx} tag=0x{self.tag:08x} alg={self.alg} "
                f"len={len(self.msg)} expect={STATUS_NAME.get(self.status)}")


# ------------------------------------------------------------------------------------------------
# Reliability: RAM ids, injection words, state-bank parity detail, RAS counters and error log
# (register map: INJECT, INJECT_BITS, CORR_CNT, ERRLOG_*; unit interfaces: parity retry)
# ------------------------------------------------------------------------------------------------
RAM_RD_BUF = 0
RAM_DESC_BUF = 1
RAM_CTX = 2
RAM_KEY = 3
RAM_NODE_STACK = 4
RAM_STATE_BANK = 5
RAM_MIDSTATE = 6             # CHAIN/TREE midstate store parity, one per core
RAM_PKT_BUF = 7              # inline packet buffer (builds with INLINE_EN; counts 0 otherwise)
RAM_NONE = 0xF               # error-log RAM id of an error that is not a RAM error
RAM_NAME = {RAM_RD_BUF: "read buffer", RAM_DESC_BUF: "descriptor buffer",
            RAM_CTX: "context store", RAM_KEY: "key store", RAM_NODE_STACK: "node stacks",
            RAM_STATE_BANK: "state-bank parity", RAM_MIDSTATE: "midstate parity",
            RAM_PKT_BUF: "packet buffer"}
INJ_DBL = 1 << 4
# Inline stream registers (register map, inline stream registers; INLINE_EN builds only)
REG_INL_CTRL = 0x4C0
REG_INL_STATUS = 0x4C4
REG_INL_FREE = 0x4C8
REG_INL_PKT_CNT = 0x4CC
REG_INL_ERR_CNT = 0x4D0
REG_INL_POISON_CNT = 0x4D4
REG_INL_RING_SEL = 0x4D8
REG_INL_RING_IDX = 0x4DC
PRF_BASE = 0x600
PRF_STRIDE = 0x20
PRF_CTRL, PRF_OUT_LEN, PRF_MAX_LEN, PRF_AUX_LO = 0x00, 0x04, 0x08, 0x0C
PRF_AUX_HI, PRF_LEN1, PRF_RING_LO, PRF_RING_HI = 0x10, 0x14, 0x18, 0x1C
INL_PROFILES = 16


def prf_reg(tid: int, off: int) -> int:
    """Byte address of a word of stream profile tid."""
    return PRF_BASE + tid * PRF_STRIDE + off


def inline_reset_values(buf_bytes: int) -> List[Tuple[str, int, int, int]]:
    """(name, offset, mask, value) of the inline stream registers after reset: empty table,
    every profile disabled and zero (the WRR weight and the ring slot count read 1 for 0)."""
    regs = [("INL_CTRL", REG_INL_CTRL, 0xFFFFFFFF, 0),
            ("INL_STATUS", REG_INL_STATUS, 0xFFFFFFFF, 0x2),
            ("INL_FREE", REG_INL_FREE, 0xFFFFFFFF, buf_bytes),
            ("INL_PKT_CNT", REG_INL_PKT_CNT, 0xFFFFFFFF, 0),
            ("INL_ERR_CNT", REG_INL_ERR_CNT, 0xFFFFFFFF, 0),
            ("INL_POISON_CNT", REG_INL_POISON_CNT, 0xFFFFFFFF, 0),
            ("INL_RING_SEL", REG_INL_RING_SEL, 0xFFFFFFFF, 0),
            ("INL_RING_IDX", REG_INL_RING_IDX, 0xFFFFFFFF, 0)]
    for p in range(INL_PROFILES):
        for name, off, val in (("CTRL", PRF_CTRL, 0x01000000), ("OUT_LEN", PRF_OUT_LEN, 0),
                               ("MAX_LEN", PRF_MAX_LEN, 0), ("AUX_LO", PRF_AUX_LO, 0),
                               ("AUX_HI", PRF_AUX_HI, 0), ("LEN1", PRF_LEN1, 0),
                               ("RING_LO", PRF_RING_LO, 0),
                               ("RING_HI", PRF_RING_HI, 0x00010000)):
            regs.append((f"PRF{p}.{name}", prf_reg(p, off), 0xFFFFFFFF, val))
    return regs
INJ_ARM = 1 << 5
INJ_CORE_LSB = 8
ERRLOG_DEPTH = 16
CNT_MAX = 0xFFFF
DET_PAR_GRP_LSB = 0
DET_PAR_LANE_LSB = 8
DET_PAR_SINGLE_BIT = 15
DET_PAR_MID_BIT = 14         # STATE_PARITY from the midstate check, not the state bank
REG_FEATURE = 0x018          # FEATURE: one bit per function of the build
REG_ERR_CAUSE = 0x04C        # sticky causes of the error interrupt (RW1C)
REG_ERR_CAUSE_EN = 0x050     # causes that set INTR_RAW[16]
ERR_CAUSE_EN_RESET = 0xFF    # every cause bit (ERR_CAUSE_W = 8)
QREG_IRQ_COAL = 0x30
QREG_CPL_CNT = 0x34
QREG_ERR_CNT = 0x38
FEATURES_ALWAYS = 0x7        # FEATURE bits every build has: SHA-2, SHA-3 and SHAKE, cSHAKE
FEAT_SESSIONS = 7            # multi-part sessions with the context store
CTX_SLOT_WORDS = 64          # 64-bit words per context slot (RAM word address {slot, word})
FEAT_PAIRING = 9
FEAT_PAR_RETRY = 10
FEAT_SCRUB_BUS = 11          # scrubbing of the descriptor and read buffers
FEAT_SCRUB_ENG = 12          # scrubbing of the engine-domain RAMs
FEAT_INJ_ENG = 13            # injection into the engine-domain RAMs and the state-bank parity


def ras_reset_values(num_queues: int) -> List[Tuple[str, int, int, int]]:
    """(name, offset, mask, value) of the RAS and CSR-periphery registers: FEATURE (the bits
    every build has; the others depend on the build), ERR_CAUSE, ERR_CAUSE_EN and per queue
    IRQ_COAL, CPL_CNT, ERR_CNT."""
    regs = [("FEATURE", REG_FEATURE, FEATURES_ALWAYS, FEATURES_ALWAYS),
            ("ERR_CAUSE", REG_ERR_CAUSE, 0xFFFFFFFF, 0),
            ("ERR_CAUSE_EN", REG_ERR_CAUSE_EN, 0xFFFFFFFF, ERR_CAUSE_EN_RESET)]
    for q in range(num_queues):
        for name, off in (("IRQ_COAL", QREG_IRQ_COAL), ("CPL_CNT", QREG_CPL_CNT),
                          ("ERR_CNT", QREG_ERR_CNT)):
            regs.append((f"Q{q}.{name}", qreg(q, off), 0xFFFFFFFF, 0))
    return regs


def errlog_addr(cpl: "HceCompletion") -> int:
    """Address field of the error-log record of a completion (write DMA page, error-log
    records): the detail, except STATE_PARITY, which logs the bank lane of detail[12:8]."""
    if cpl.status == ST_STATE_PARITY:
        return (cpl.detail >> DET_PAR_LANE_LSB) & 0x1F
    return cpl.detail


def inject_word(ram: int, dbl: bool = False, arm: bool = True, core: int = 0) -> int:
    """REG_INJECT value: target RAM id, double, arm, core (per-core engine RAMs)."""
    return (ram & 0xF) | (INJ_DBL if dbl else 0) | (INJ_ARM if arm else 0) | \
        ((core & 0x3) << INJ_CORE_LSB)


def inject_bits_word(bit_a: int, bit_b: int) -> int:
    """REG_INJECT_BITS value (state bank: bit a = bank lane, bit b = data bit)."""
    return (bit_a & 0xFF) | ((bit_b & 0xFF) << 8)


def state_bank_groups(bit_b: int, dbl: bool) -> int:
    """32-bit halves of the bank lane a state-bank injection flips: bit b, and bit b ^ 32 with
    double (bit 0 the lower half, bit 1 the upper)."""
    g = 1 << ((bit_b >> 5) & 1)
    if dbl:
        g |= 1 << (((bit_b ^ 32) >> 5) & 1)
    return g


def state_bank_job_lanes(bit_b: int, dbl: bool, paired_mode: bool) -> Dict[int, int]:
    """Job lane -> parity groups it sees from one state-bank injection. In the SHA-224/256 mode
    the lower half belongs to job lane 0 and the upper half to job lane 1; otherwise both belong
    to lane 0 (core specification, lane parity)."""
    g = state_bank_groups(bit_b, dbl)
    if not paired_mode:
        return {0: bin(g).count("1")}
    out = {}
    if g & 1:
        out[0] = 1
    if g & 2:
        out[1] = 1
    return out


def state_parity_detail(groups: int, bank_lane: int, single: bool) -> int:
    """Detail of ST_STATE_PARITY (and ST_RETRY): halves in error, lowest bank lane in error,
    single-group flag."""
    return ((groups & 0x3) << DET_PAR_GRP_LSB) | ((bank_lane & 0x1F) << DET_PAR_LANE_LSB) | \
        ((1 if single else 0) << DET_PAR_SINGLE_BIT)


def expect_poisoned(exp: HceExpect, status: int, detail: Optional[int] = None) -> None:
    """The job is the victim of an uncorrectable RAM error (DATA_ECC, STATE_PARITY, ...):
    that status, no output; the queue's policy applies."""
    exp.status = status
    exp.detail = detail
    exp.out_bytes = 0
    exp.out_data = None
    exp.halts = exp.halts or False


def allow_status(exp: HceExpect, *statuses: int) -> None:
    """An injected error may hit this job or another one: each of statuses (no output) is
    accepted besides the predicted one."""
    exp.alt_status = tuple(statuses)


def apply_alt_status(exp: HceExpect, cpl: HceCompletion) -> None:
    """complete(): a record with one of the accepted alternative statuses becomes the
    expectation (no output, detail not predicted)."""
    if exp.alt_status and cpl.status in exp.alt_status and cpl.status != exp.status:
        exp.status = cpl.status
        exp.detail = None
        # a WRITE_BUS job may have written part of its output (count not predicted)
        exp.out_bytes = None if cpl.status == ST_WRITE_BUS else 0
        exp.out_data = None


class HceRasModel:
    """Expected RAS state: per RAM id a corrected and an uncorrectable count (16 bits each,
    saturating; a write clears both), the error log (16 records, overflow flag set when a record
    finds it full and is dropped) and the error bit of INTR_RAW (set by every record that reaches
    the log, also a dropped one). A retried job's single-group parity error counts as a
    corrected state-bank event and writes no record."""

    def __init__(self):
        self.corr = [0] * NUM_RAM_IDS
        self.uncorr = [0] * NUM_RAM_IDS
        self.log: List[Tuple[HceExpect, HceCompletion]] = []
        self.overflow = False
        self.err_raw = False

    def count(self, ram: int, corr: int = 0, uncorr: int = 0) -> None:
        self.corr[ram] = min(CNT_MAX, self.corr[ram] + corr)
        self.uncorr[ram] = min(CNT_MAX, self.uncorr[ram] + uncorr)

    def clear_counter(self, ram: int) -> None:
        self.corr[ram] = 0
        self.uncorr[ram] = 0

    def counter_word(self, ram: int) -> int:
        return self.corr[ram] | (self.uncorr[ram] << 16)

    @staticmethod
    def counter_fields(word: int) -> Tuple[int, int]:
        return word & 0xFFFF, (word >> 16) & 0xFFFF

    def record(self, exp: HceExpect, cpl: HceCompletion) -> None:
        """A non-OK completion: its error-log record (or the overflow flag)."""
        self.err_raw = True
        if len(self.log) >= ERRLOG_DEPTH:
            self.overflow = True
        else:
            self.log.append((exp, cpl))

    def pop(self, clear_overflow: bool = False):
        rec = self.log.pop(0) if self.log else None
        if clear_overflow:
            self.overflow = False
        return rec

    def status_word(self) -> int:
        return len(self.log) | ((1 if self.overflow else 0) << 8)


# ------------------------------------------------------------------------------------------------
# Per-queue ring model
# ------------------------------------------------------------------------------------------------
class HceQueueModel:
    """Software-visible state of one SQ/CQ pair and the invariants the engine must keep."""

    def __init__(self, qid: int):
        self.qid = qid
        self.configure(0, 0, 2, 2, halt_policy=False, weight=1)
        self.enabled = False

    def configure(self, sq_base: int, cq_base: int, sq_log2: int, cq_log2: int,
                  halt_policy: bool, weight: int) -> None:
        assert RING_LOG2_MIN <= sq_log2 <= RING_LOG2_MAX
        assert RING_LOG2_MIN <= cq_log2 <= RING_LOG2_MAX
        assert sq_base % DESC_BYTES == 0 and cq_base % CPL_BYTES == 0
        self.sq_base = sq_base
        self.cq_base = cq_base
        self.sq_log2 = sq_log2
        self.cq_log2 = cq_log2
        self.halt_policy = halt_policy
        self.weight = weight
        self.enabled = True
        self.halted = False
        self.sq_tail_abs = 0       # descriptors submitted (absolute count)
        self.cq_head_abs = 0       # records consumed by software and written to CQ_HEAD
        self.cq_written_abs = 0    # lowest CQ index not yet written
        self.cq_written_set = set()  # absolute CQ indices written above cq_written_abs
        self.outstanding: Dict[int, "HceExpect"] = {}   # by SQ index
        self.irq_jobs_done = 0
        self.err_count = 0

    @property
    def sq_size(self) -> int:
        return 1 << self.sq_log2

    @property
    def cq_size(self) -> int:
        return 1 << self.cq_log2

    def sq_free(self) -> int:
        """Entries software may add. A slot is reused only after its completion arrived, so
        an SQ index identifies one outstanding job."""
        return self.sq_size - 1 - len(self.outstanding)

    def sq_slot_addr(self, sq_idx: int) -> int:
        return self.sq_base + sq_idx * DESC_BYTES

    def cq_slot_addr(self, cq_idx: int) -> int:
        return self.cq_base + (cq_idx % self.cq_size) * CPL_BYTES

    @staticmethod
    def phase_of(cq_abs: int, cq_size: int) -> int:
        """Phase bit of the record at absolute CQ index cq_abs: 1 on the first pass (memory is
        zeroed by software, so a fresh record is told apart), then flips on each pass."""
        return 1 - ((cq_abs // cq_size) & 1)

    def record_written(self, cq_slot: int) -> Tuple[int, List[str]]:
        """A record was written into CQ slot cq_slot. Returns its absolute index and a list of
        invariant violations (empty when the write was legal)."""
        errs = []
        size = self.cq_size
        # The candidate absolute index: first unwritten index >= cq_written_abs in this slot.
        base = self.cq_written_abs
        abs_idx = base + ((cq_slot - base) % size)
        while abs_idx in self.cq_written_set:
            abs_idx += size
        # At most size - 1 records wait for software (a full ring would read as empty).
        if abs_idx >= self.cq_head_abs + size - 1:
            errs.append(f"q{self.qid}: CQ overflow: record into slot {cq_slot} (index {abs_idx}) "
                        f"while software head is {self.cq_head_abs} and ring size {size}")
        self.cq_written_set.add(abs_idx)
        while self.cq_written_abs in self.cq_written_set:
            self.cq_written_set.discard(self.cq_written_abs)
            self.cq_written_abs += 1
        return abs_idx, errs


# ------------------------------------------------------------------------------------------------
# The model
# ------------------------------------------------------------------------------------------------
class HceTlm:
    """Reference model: predicts one completion per descriptor and checks ring invariants."""

    def __init__(self, cfg: HceConfig,
                 unsupported_ops=(OP_HMAC, OP_KMAC, OP_CHAIN, OP_TREE, OP_SAMPLE),
                 sessions_supported: bool = False, sample_built: bool = True):
        self.cfg = cfg
        self.queues = [HceQueueModel(q) for q in range(cfg.num_queues)]
        for qm in self.queues:
            qm.enabled = False
        self.err_ranges: List[HceErrRange] = []
        self.unsupported_ops = tuple(unsupported_ops)
        self.sessions_supported = sessions_supported
        # The queue manager accepts SAMPLE descriptors in a build with FEAT_SAMPLE (else the
        # operation is unknown, DESC_INVALID); the engine then runs them.
        self.sample_built = sample_built
        self.engine_enabled = False
        self.ctx = HceCtxStore(cfg.num_contexts)
        self.keys = HceKeyStore(cfg.num_keys)
        self.keys.masked_build = cfg.masked_keccak

    # -- configuration ----------------------------------------------------------------------
    def reset(self) -> None:
        """Either domain's reset: jobs in flight are dropped without completion, every queue
        comes back disabled."""
        for qm in self.queues:
            qm.outstanding.clear()
            qm.enabled = False
            qm.halted = False
        self.engine_enabled = False
        self.ctx.reset()
        self.keys.reset()

    def add_err_range(self, rng: HceErrRange) -> None:
        self.err_ranges.append(rng)

    def clear_err_ranges(self) -> None:
        self.err_ranges.clear()

    def _bus_err(self, lo: int, length: int, write: bool) -> bool:
        return self._bus_resp(lo, length, write) != 0

    def _bus_resp(self, lo: int, length: int, write: bool) -> int:
        """AXI response (2 SLVERR, 3 DECERR) of the first erroring beat of the access, in
        beat (address) order as an INCR burst returns them, 0 when no beat errs. A beat takes
        the response of the first range that covers it."""
        bb = self.cfg.beat_bytes
        if length <= 0:
            return 0
        beat = lo - lo % bb
        while beat < lo + length:
            for r in self.err_ranges:
                if r.hits(beat, beat + bb, bb, write):
                    return r.resp
            beat += bb
        return 0

    # -- descriptor validation --------------------------------------------------------------
    # DESC_INVALID detail codes of the queue manager's specification, in check order.
    DETAIL_RSVD_BYTE3 = 1
    DETAIL_RSVD_BYTES6_7 = 2
    DETAIL_RSVD_FLAGS = 3
    DETAIL_RSVD_ALG = 4
    DETAIL_OP = 5
    DETAIL_ALG = 6
    DETAIL_ALG_FOR_OP = 7
    DETAIL_FLAGS = 8
    DETAIL_CTX_SLOT = 9
    DETAIL_KEY_SLOT = 10
    DETAIL_OUT_LEN = 11
    DETAIL_ADDR = 12
    DETAIL_PARAMS = 13
    DETAIL_OP_PARAMS = 14
    DETAIL_AUX_LEN = 15

    def invalid_checks(self, d: HceDescriptor) -> List[Tuple[int, str]]:
        """Every failing validation check as (detail code, reason), in check order; empty for
        a well-formed descriptor."""
        fails: List[Tuple[int, str]] = []
        op_ok = d.op <= OP_TREE or (d.op == OP_SAMPLE and self.sample_built)
        alg = ALG_NAME.get(d.alg)
        one_shot = (d.flags & (FLAG_FIRST | FLAG_LAST | FLAG_SQUEEZE)) == \
            (FLAG_FIRST | FLAG_LAST)
        if d.rsvd0:
            fails.append((self.DETAIL_RSVD_BYTE3, "reserved byte 3"))
        if d.rsvd1:
            fails.append((self.DETAIL_RSVD_BYTES6_7, "reserved bytes 6-7"))
        # byte 2 bit 6 (flags_rsvd bit 0) is the masked flag: legal in a masked build on a
        # one-shot HASH of SHA-3, SHAKE or cSHAKE and a one-shot KMAC; bit 7 (flags_rsvd bit 1)
        # is the verify flag, legal in a VERIFY build.
        masked_ok = self.cfg.masked_keccak and alg in KECCAK_ALGS and \
            d.op in (OP_HASH, OP_KMAC) and one_shot
        if (d.flags_rsvd & 0x2 and not self.cfg.verify_built) or \
                (d.flags_rsvd & 0x1 and not masked_ok):
            fails.append((self.DETAIL_RSVD_FLAGS, "reserved flag bits"))
        if d.alg_rsvd:
            fails.append((self.DETAIL_RSVD_ALG, "reserved bits of byte 1"))
        if not op_ok:
            fails.append((self.DETAIL_OP, "op"))
        if alg is None:
            fails.append((self.DETAIL_ALG, "alg"))
        if op_ok and alg is not None:
            if d.op == OP_HMAC and alg not in SHA2_ALGS:
                fails.append((self.DETAIL_ALG_FOR_OP, "HMAC over a non-SHA-2 algorithm"))
            if d.op == OP_KMAC and alg not in ("cshake128", "cshake256"):
                fails.append((self.DETAIL_ALG_FOR_OP, "KMAC without cSHAKE128/256"))
            if d.op in (OP_CHAIN, OP_TREE) and alg in ("cshake128", "cshake256"):
                fails.append((self.DETAIL_ALG_FOR_OP, "CHAIN/TREE over cSHAKE"))
            if d.op == OP_SAMPLE and alg not in ("shake128", "shake256"):
                fails.append((self.DETAIL_ALG_FOR_OP, "SAMPLE without SHAKE128/256"))
        if op_ok:
            bad_flags = False
            if d.op != OP_KMAC and d.flags & FLAG_XOF:
                bad_flags = True
            if d.flags & FLAG_SQUEEZE:
                if d.flags & FLAG_FIRST:
                    bad_flags = True
                xof_alg = (d.op == OP_HASH and alg in XOF_ALGS) or \
                    (d.op == OP_KMAC and d.flags & FLAG_XOF)
                if not xof_alg:
                    bad_flags = True
            if d.op in (OP_CHAIN, OP_TREE, OP_SAMPLE) and not one_shot:
                bad_flags = True
            if bad_flags:
                fails.append((self.DETAIL_FLAGS, "illegal flags"))
            uses_ctx = d.op in (OP_CHAIN, OP_TREE) or bool(d.flags & FLAG_SQUEEZE) or \
                not (d.flags & FLAG_FIRST and d.flags & FLAG_LAST)
            if uses_ctx and d.ctx_slot >= self.cfg.num_contexts:
                fails.append((self.DETAIL_CTX_SLOT, "context slot"))
            if d.op in (OP_HMAC, OP_KMAC) and d.key_slot >= self.cfg.num_keys:
                fails.append((self.DETAIL_KEY_SLOT, "key slot"))
            if alg is not None and d.op != OP_KMAC and alg not in XOF_ALGS and \
                    d.out_len > DIGEST_BYTES[alg]:
                fails.append((self.DETAIL_OUT_LEN, "out_len beyond the digest length"))
            if d.op == OP_SAMPLE and sample_out_len(d) >= 0 and d.out_len != sample_out_len(d):
                fails.append((self.DETAIL_OUT_LEN, "SAMPLE out_len not N x coefficient bytes"))
        for name in ("src_addr", "dst_addr", "aux_addr"):
            if getattr(d, name) >> ADDR_W:
                fails.append((self.DETAIL_ADDR, f"{name} above {ADDR_W} bits"))
                break
        if op_ok and d.op in (OP_HASH, OP_HMAC, OP_KMAC) and any(d.params):
            fails.append((self.DETAIL_PARAMS, "params on a HASH, HMAC or KMAC"))
        if d.op == OP_CHAIN and self._chain_bad(d, alg):
            fails.append((self.DETAIL_OP_PARAMS, "chain parameters"))
        if d.op == OP_TREE and self._tree_bad(d, alg):
            fails.append((self.DETAIL_OP_PARAMS, "tree parameters"))
        if op_ok and d.op == OP_SAMPLE and sample_params_bad(d, alg):
            fails.append((self.DETAIL_OP_PARAMS, "sample parameters"))
        if d.op == OP_KMAC and d.aux_len0:
            fails.append((self.DETAIL_AUX_LEN, "KMAC with aux_len0 (S is aux_len1 bytes)"))
        return fails

    @staticmethod
    def _template_max(alg: Optional[str], blocks: int) -> int:
        """Template bytes that fit the given blocks with their padding (descriptor rules):
        0x80 and an 8-byte (SHA-224/256) or 16-byte (SHA-512 family) length for SHA-2; one
        rate block less the sponge padding byte for SHA-3 and SHAKE."""
        if alg is None:
            return 0
        if alg in ("sha224", "sha256"):
            return blocks * 64 - 9
        if alg in SHA2_ALGS:
            return blocks * 128 - 17
        return BLOCK_BYTES[alg] - 1

    def _chain_bad(self, d: HceDescriptor, alg: Optional[str]) -> bool:
        """CHAIN descriptor rules: steps, counter width and offsets, feedback bytes and the
        one-block template inside it; no source, no second auxiliary part, reserved zero."""
        p = d.params
        steps, off0, off1, width, fb_off, fb_len = p[0], p[1], p[2], p[3], p[4], p[5]
        t = d.aux_len0
        digest = DIGEST_BYTES.get(alg, 0) if alg else 0
        return (steps == 0 or not 1 <= width <= 4 or off0 + width > t or
                (off1 != 0xFF and off1 + width > t) or not 1 <= fb_len <= digest or
                fb_off + fb_len > t or not 1 <= t <= self._template_max(alg, 1) or
                d.aux_len1 != 0 or d.src_len != 0 or any(p[6:8]) or any(p[12:16]))

    def _tree_bad(self, d: HceDescriptor, alg: Optional[str]) -> bool:
        """TREE descriptor rules: leaf count, node length, the source holding the leaves,
        children, height and index inside the template of up to two blocks (one rate block),
        out_len 0 or node_len, the scratch buffer 64-byte aligned below 2^48, reserved zero."""
        p = d.params
        leaves = p[0] | (p[1] << 8)
        child_off, height_off, index_off, node_len = p[3], p[4], p[5], p[6]
        scratch = int.from_bytes(p[8:16], "little")
        t = d.aux_len0
        digest = DIGEST_BYTES.get(alg, 0) if alg else 0
        blocks = 1 if alg not in SHA2_ALGS else 2
        return (p[2] != 0 or not 1 <= leaves <= TREE_LEAVES_MAX or
                not 1 <= node_len <= digest or d.src_len != leaves * node_len or
                child_off + 2 * node_len > t or
                (height_off != 0xFF and height_off >= t) or
                (index_off != 0xFF and index_off + 4 > t) or
                not 1 <= t <= self._template_max(alg, blocks) or
                d.out_len not in (0, node_len) or d.aux_len1 != 0 or
                scratch % 64 != 0 or scratch >> ADDR_W != 0)

    def validate(self, d: HceDescriptor) -> Optional[str]:
        """None when the descriptor is well formed, else the reason for DESC_INVALID."""
        fails = self.invalid_checks(d)
        return fails[0][1] if fails else None

    def invalid_detail(self, d: HceDescriptor) -> Optional[int]:
        """Detail code of the DESC_INVALID completion: the first failing check."""
        fails = self.invalid_checks(d)
        return fails[0][0] if fails else None

    @staticmethod
    def resolved_out_len(d: HceDescriptor) -> int:
        alg = ALG_NAME[d.alg]
        return d.out_len if d.out_len else DIGEST_BYTES[alg]

    # -- prediction ---------------------------------------------------------------------------
    def predict(self, q: int, sq_idx: int, d: HceDescriptor,
                mem_read: Callable[[int, int], bytes]) -> HceExpect:
        """Expected completion and output of the descriptor at SQ index sq_idx of queue q,
        with the source and auxiliary bytes as they sit in memory (mem_read)."""
        qm = self.queues[q]
        desc_addr = qm.sq_slot_addr(sq_idx)
        alg = ALG_NAME.get(d.alg, "")
        out_len = self.resolved_out_len(d) if alg else 0
        exp = HceExpect(queue=q, sq_idx=sq_idx, tag=d.tag, status=ST_OK, out_bytes=0,
                        dst_addr=d.dst_addr, dst_len=0, out_data=None,
                        irq=bool(d.flags & FLAG_IRQ), desc=d, alg=alg, op=d.op)
        desc_resp = self._bus_resp(desc_addr, DESC_BYTES, write=False)
        # A completion the queue manager writes without running the job always raises the CQ
        # interrupt: the descriptor's irq flag may be unreadable.
        if desc_resp:
            exp.status = ST_DESC_BUS
            exp.desc_untrusted = True   # AXI leaves the data of an error beat undefined
            exp.direct = True
            exp.irq = True
            exp.detail = desc_resp
        elif self.validate(d) is not None:
            exp.status = ST_DESC_INVALID
            exp.direct = True
            exp.irq = True
            exp.detail = self.invalid_detail(d)
        elif d.op in self.unsupported_ops:
            exp.status = ST_UNSUPPORTED
        elif d.op in (OP_HMAC, OP_KMAC):
            predict_mac(self, exp, d, mem_read)
        elif d.op in (OP_CHAIN, OP_TREE):
            predict_cts(self, exp, d, mem_read)
        elif d.op == OP_SAMPLE:
            predict_sample(self, exp, d, mem_read)
        elif d.op == OP_HASH and not self.sessions_supported and \
                (d.flags & (FLAG_FIRST | FLAG_LAST | FLAG_SQUEEZE)) != (FLAG_FIRST | FLAG_LAST):
            exp.status = ST_UNSUPPORTED
        elif d.op == OP_HASH and \
                (d.flags & (FLAG_FIRST | FLAG_LAST | FLAG_SQUEEZE)) != (FLAG_FIRST | FLAG_LAST):
            self.ctx.predict(self, exp, d, mem_read)
        else:
            n = s = b""
            is_cshake = alg.startswith("cshake")
            aux_total = d.aux_len0 + d.aux_len1 if is_cshake else 0
            if aux_total and self._bus_err(d.aux_addr, aux_total, write=False):
                exp.status = ST_DATA_BUS
            elif d.src_len and self._bus_err(d.src_addr, d.src_len, write=False):
                exp.status = ST_DATA_BUS
            else:
                msg = bytes(mem_read(d.src_addr, d.src_len)) if d.src_len else b""
                if aux_total:
                    aux = bytes(mem_read(d.aux_addr, aux_total))
                    n, s = aux[:d.aux_len0], aux[d.aux_len0:]
                exp.msg, exp.n, exp.s = msg, n, s
                exp.dst_len = out_len
                if self._bus_err(d.dst_addr, out_len, write=True):
                    exp.status = ST_WRITE_BUS
                    exp.out_bytes = None
                else:
                    exp.out_data = model_digest(alg, msg, out_len, n, s)
                    exp.out_bytes = out_len
        exp.halts = exp.status != ST_OK and qm.halt_policy
        return exp

    def expect_desc_ecc(self, exp: HceExpect, slot: Optional[int] = None) -> None:
        """The descriptor's prefetch-buffer word takes an uncorrectable error (an injection):
        DESC_ECC, written by the queue manager without running the job (so it raises the CQ
        interrupt), tag 0, detail the buffer slot (queue * PREFETCH_PER_QUEUE + i) when the
        caller knows it. A descriptor read error outranks it."""
        if exp.status == ST_DESC_BUS:
            return
        exp.status = ST_DESC_ECC
        exp.desc_untrusted = True
        exp.direct = True
        exp.irq = True
        exp.detail = slot
        exp.out_bytes = 0
        exp.out_data = None
        exp.dst_len = 0
        exp.halts = self.queues[exp.queue].halt_policy

    def expect_aborted(self, exp: HceExpect) -> None:
        """Software aborted the queue before the job reached the engine: ABORTED, detail 0,
        no output, the CQ interrupt raised; a descriptor that could not be trusted (read error
        or uncorrectable buffer error) keeps tag 0."""
        exp.status = ST_ABORTED
        exp.direct = True
        exp.irq = True
        exp.detail = 0
        exp.out_bytes = 0
        exp.out_data = None
        exp.dst_len = 0
        exp.halts = False   # an abort halts the queue itself; no error policy applies

    def expect_abort_or_ok(self, exp: HceExpect) -> None:
        """Software aborted the queue after the job had left the queue manager (launched to
        the engine): the engine ends it ABORTED (detail 0), or it completes as predicted if its
        STATUS word was already on its way. Both are accepted; an ABORTED job that was running
        may have written part of its output inside its destination (at most the DATA words
        already on their way when the abort reached the lane), so out_bytes and the output are
        not predicted for it."""
        exp.abort_ok = True

    # -- ring bookkeeping -----------------------------------------------------------------------
    def submit(self, q: int, exp: HceExpect) -> None:
        qm = self.queues[q]
        assert exp.sq_idx not in qm.outstanding, "SQ slot reused before its completion"
        qm.outstanding[exp.sq_idx] = exp
        qm.sq_tail_abs += 1

    def complete(self, q: int, cpl: HceCompletion) -> Tuple[Optional[HceExpect], List[str]]:
        """Match a completion record popped by software; return the expectation and the list
        of mismatches (empty on a correct record)."""
        qm = self.queues[q]
        errs: List[str] = []
        exp = qm.outstanding.pop(cpl.sq_idx, None)
        if exp is None:
            return None, [f"q{q}: unexpected completion {cpl} (no outstanding job at that "
                          f"SQ index)"]
        apply_alt_status(exp, cpl)
        if exp.abort_ok and cpl.status == ST_ABORTED and exp.status != ST_ABORTED:
            exp.status = ST_ABORTED
            exp.detail = 0
            exp.out_bytes = None
            exp.out_data = None
            exp.aborted_in_engine = True
        if cpl.tag != exp.record_tag:
            why = " (untrusted descriptor: tag 0)" if exp.desc_untrusted else ""
            errs.append(f"tag 0x{cpl.tag:08x} != 0x{exp.record_tag:08x}{why}")
        if cpl.status != exp.status:
            errs.append(f"status {STATUS_NAME.get(cpl.status, hex(cpl.status))} != "
                        f"{STATUS_NAME.get(exp.status)}")
        if exp.out_bytes is not None and cpl.out_bytes != exp.out_bytes:
            errs.append(f"out_bytes {cpl.out_bytes} != {exp.out_bytes}")
        if cpl.rsvd or cpl.rsvd_b7:
            errs.append("reserved record bits set")
        if cpl.status == ST_OK and cpl.detail:
            errs.append(f"detail 0x{cpl.detail:04x} on an OK completion")
        elif cpl.status == exp.status and exp.detail is not None and cpl.detail != exp.detail:
            errs.append(f"detail 0x{cpl.detail:04x} != 0x{exp.detail:04x}")
        if exp.irq and cpl.status == exp.status:
            qm.irq_jobs_done += 1
        if cpl.status != ST_OK:
            qm.err_count += 1
            if qm.halt_policy:
                qm.halted = True
        return exp, errs

    # RAM id of the error-log record per status (the completion writer's specification); other
    # statuses name no RAM.
    ERRLOG_RAM = {ST_DATA_ECC: 0, ST_DESC_ECC: 1, ST_CTX_ECC: 2, ST_KEY_ECC: 3, ST_STACK_ECC: 4,
                  ST_STATE_PARITY: 5}
    RECORD_WRITE_MARKER = 0xFFFF

    @staticmethod
    def errlog_fields(d0: int, d1: int, d2: int) -> Dict[str, int]:
        """Fields of the head error-log record from ERRLOG_DATA0..2."""
        return {"status": d0 & 0xFF, "ram": (d0 >> 8) & 0xF, "queue": (d0 >> 12) & 0x7,
                "no_job": (d0 >> 15) & 1, "tag": d1, "sq_idx": d2 & 0xFFFF,
                "addr": (d2 >> 16) & 0xFFFF}

    def errlog_mismatch(self, exp: HceExpect, cpl: HceCompletion,
                        rec: Dict[str, int]) -> List[str]:
        """Differences between an error-log record and the non-OK completion it logs."""
        errs = []
        if rec["status"] != cpl.status or rec["queue"] != exp.queue or \
                rec["sq_idx"] != exp.sq_idx:
            errs.append("status, queue or SQ index")
        if rec["tag"] != exp.record_tag:
            why = " (untrusted descriptor: tag 0)" if exp.desc_untrusted else ""
            errs.append(f"tag 0x{rec['tag']:08x} != 0x{exp.record_tag:08x}{why}")
        if rec["tag"] != cpl.tag:
            errs.append(f"tag 0x{rec['tag']:08x} differs from the record's 0x{cpl.tag:08x}")
        want_ram = self.ERRLOG_RAM.get(cpl.status, RAM_NONE)
        if cpl.status == ST_STATE_PARITY and (cpl.detail >> DET_PAR_MID_BIT) & 1:
            want_ram = RAM_MIDSTATE
        if rec["ram"] != want_ram:
            errs.append(f"RAM id 0x{rec['ram']:x} != 0x{want_ram:x}")
        if rec.get("no_job"):
            errs.append("no-job bit set in the record of a completion")
        want_addr = errlog_addr(cpl)
        if rec["addr"] != want_addr:
            errs.append(f"address/detail 0x{rec['addr']:04x} != 0x{want_addr:04x} (record "
                        f"detail 0x{cpl.detail:04x})")
        return errs

    def restart(self, q: int) -> None:
        self.queues[q].halted = False

    def outstanding_count(self) -> int:
        return sum(len(qm.outstanding) for qm in self.queues)


# ------------------------------------------------------------------------------------------------
# Multi-part sessions and the context store (interfaces specification, "Sessions")
# ------------------------------------------------------------------------------------------------
PHASE_ABSORB = "absorb"
PHASE_SQUEEZE = "squeeze"
REG_CTX_INVALIDATE = 0x580
REG_CTX_VALID_LO = 0x584
REG_CTX_VALID_HI = 0x588


@dataclasses.dataclass
class HceCtxSlot:
    """What one context slot holds, as software can know it. The hash state is not modelled
    as words: the slot keeps every byte absorbed so far (and N and S of a cSHAKE session), so
    a digest is always one one-shot computation over the whole message, and the squeeze
    position as the count of XOF bytes already output (the XOF stream is recomputed longer and
    sliced)."""
    valid: bool = False
    alg: str = ""
    op: int = OP_HASH
    phase: str = PHASE_ABSORB
    msg: bytes = b""
    n: bytes = b""
    s: bytes = b""
    sqz_out: int = 0            # XOF bytes output so far (squeeze phase)
    flip: Optional[str] = None  # None, "single" or "double": an injected flip in a saved word
    key_slot: int = 0           # HMAC and KMAC sessions: the key slot and its generation at
    key_gen: int = 0            # the first part's ACQUIRE (checked by every later restore)
    key: bytes = b""            # the key of that generation (for the expected output)
    xof: bool = False           # KMACXOF session
    unknown: bool = False       # a part ended with an error whose effect on the slot the
                                # specification leaves open: later parts are not predicted

    @property
    def sqz_pos(self) -> int:
        """Bytes of the current output block already output (1..rate), as the slot saves it."""
        if self.phase != PHASE_SQUEEZE or not self.sqz_out:
            return 0
        rate = BLOCK_BYTES[self.alg]
        return (self.sqz_out - 1) % rate + 1


class HceCtxStore:
    """Context store model: NUM_CONTEXTS slots, their valid bits and the corrected and
    uncorrectable event counts of RAM_CTX. Session prediction (HceTlm.predict) calls
    predict_part in the order in which the engine runs the jobs of one context: the SQ order
    of one queue, or completion order when a session's parts are spread over queues."""

    def __init__(self, num_contexts: int):
        self.num_contexts = num_contexts
        self.slots = [HceCtxSlot() for _ in range(num_contexts)]
        self.corrected = 0
        self.uncorrectable = 0

    def reset(self) -> None:
        """The engine domain's reset clears every slot's valid bit."""
        self.slots = [HceCtxSlot() for _ in range(self.num_contexts)]

    def valid_bits(self) -> int:
        """REG_CTX_VALID_HI:LO as one integer (bit i = slot i)."""
        return sum(1 << i for i, sl in enumerate(self.slots) if sl.valid)

    def invalidate(self, slot: int) -> None:
        """REG_CTX_INVALIDATE (or the store's own invalidation after a double-bit error)."""
        self.slots[slot] = HceCtxSlot()

    def flip(self, slot: int, double: bool) -> None:
        """An injection fired on a word that a save wrote into slot `slot` (REG_INJECT with
        RAM_CTX flips the next word written). The next restore of the slot from the store
        corrects and counts a single flip, or ends CTX_ECC and invalidates the slot."""
        assert self.slots[slot].valid, "the flip is written by a save of a valid slot"
        self.slots[slot].flip = "double" if double else "single"

    @staticmethod
    def part_kind(flags: int) -> str:
        """one_shot, first, update, last or squeeze (descriptor session flags)."""
        if flags & FLAG_SQUEEZE:
            return "squeeze"
        first, last = bool(flags & FLAG_FIRST), bool(flags & FLAG_LAST)
        if first and last:
            return "one_shot"
        if first:
            return "first"
        return "last" if last else "update"

    def _restore(self, slot: int, alg: str, op: int, kind: str) -> Tuple[int, HceCtxSlot]:
        """Restore checks of a part that reads its context: (status, slot state)."""
        sl = self.slots[slot]
        assert not sl.unknown, (f"context slot {slot}: an earlier part ended with an error "
                                f"whose effect on the slot is not specified")
        want_phase = PHASE_SQUEEZE if kind == "squeeze" else PHASE_ABSORB
        if not sl.valid or sl.alg != alg or sl.op != op or sl.phase != want_phase:
            return ST_CTX_INVALID, sl
        if sl.flip == "double":
            self.uncorrectable += 1
            self.invalidate(slot)
            return ST_CTX_ECC, self.slots[slot]
        if sl.flip == "single":
            self.corrected += 1
            sl.flip = None   # corrected on the read; the save of this part rewrites the word
        return ST_OK, sl

    def predict_part(self, d: HceDescriptor, msg: bytes, n: bytes, s: bytes,
                     out_len: int) -> Tuple[int, Optional[bytes], Optional[Tuple[int, bytes]]]:
        """Predict a session part (not one-shot) that passed validation and whose reads
        succeed: (status, output bytes or None, (XOF bytes skipped, whole message) for the
        independent check). Updates the slot as the part's save does."""
        alg = ALG_NAME[d.alg]
        slot = d.ctx_slot
        kind = self.part_kind(d.flags)
        if kind == "first":
            self.slots[slot] = HceCtxSlot(valid=True, alg=alg, op=d.op, msg=msg, n=n, s=s)
            return ST_OK, b"", (0, msg)
        st, sl = self._restore(slot, alg, d.op, kind)
        if st != ST_OK:
            return st, None, None
        if kind == "update":
            sl.msg = sl.msg + msg
            return ST_OK, b"", (0, sl.msg)
        if kind == "last":
            whole = sl.msg + msg
            out = model_digest(alg, whole, out_len, sl.n, sl.s)
            if alg in XOF_ALGS:
                # the XOF saves its squeeze state; a fixed-output algorithm saves nothing
                sl.msg = whole
                sl.phase = PHASE_SQUEEZE
                sl.sqz_out = out_len
            return ST_OK, out, (0, whole)
        # squeeze: the XOF stream goes on from the saved position
        skip = sl.sqz_out
        out = model_digest(alg, sl.msg, skip + out_len, sl.n, sl.s)[skip:]
        sl.sqz_out = skip + out_len
        return ST_OK, out, (skip, sl.msg)

    def part_failed(self, d: HceDescriptor) -> None:
        """A part that reads or writes its context ended with a bus error: the specification
        does not say what the slot then holds."""
        if self.part_kind(d.flags) != "one_shot" and d.ctx_slot < self.num_contexts:
            self.slots[d.ctx_slot].unknown = True

    def predict(self, tlm: "HceTlm", exp: HceExpect, d: HceDescriptor,
                mem_read: Callable[[int, int], bytes]) -> None:
        """Fill exp for a valid HASH session part (not one-shot): source and auxiliary reads
        (a squeeze part reads neither; N and S are read by the first part only), the restore
        checks, the output and the slot update."""
        alg = ALG_NAME[d.alg]
        kind = self.part_kind(d.flags)
        out_len = HceTlm.resolved_out_len(d) if kind in ("last", "squeeze") else 0
        n = s = b""
        aux_total = d.aux_len0 + d.aux_len1 if alg.startswith("cshake") and \
            kind == "first" else 0
        src_len = 0 if kind == "squeeze" else d.src_len
        if aux_total and tlm._bus_err(d.aux_addr, aux_total, write=False):
            exp.status = ST_DATA_BUS
        elif src_len and tlm._bus_err(d.src_addr, src_len, write=False):
            exp.status = ST_DATA_BUS
        if exp.status != ST_OK:
            # The part is killed before its save starts (every source beat comes before the
            # save): its slot keeps what it held, valid or not (programming guide, Sessions).
            exp.session_part = kind
            return
        msg = bytes(mem_read(d.src_addr, src_len)) if src_len else b""
        if aux_total:
            aux = bytes(mem_read(d.aux_addr, aux_total))
            n, s = aux[:d.aux_len0], aux[d.aux_len0:]
        wbus = bool(out_len) and tlm._bus_err(d.dst_addr, out_len, write=True)
        st, out, ref = self.predict_part(d, msg, n, s, out_len)
        exp.session_part = kind
        if wbus and st == ST_OK:
            # Only the output write failed: the part ran to its end, so its slot update stands
            # (a fixed-output last saves nothing, an XOF saves its squeeze state).
            exp.status = ST_WRITE_BUS
            exp.out_bytes = None
            exp.dst_len = out_len
            return
        exp.status = st
        if st != ST_OK:
            exp.detail = d.ctx_slot
            exp.out_bytes = 0
            return
        sl = self.slots[d.ctx_slot]
        exp.n, exp.s = sl.n, sl.s
        exp.xof_skip, exp.msg = ref
        exp.out_data = out
        exp.out_bytes = len(out)
        exp.dst_len = len(out)


# ------------------------------------------------------------------------------------------------
# Key store and keyed MACs (interfaces specification, "Chain, tree, key and MAC channels":
# Descriptor rules HMAC and KMAC, Key store, Ordering of loads, Key use in the cluster; register
# map, key registers)
# ------------------------------------------------------------------------------------------------
REG_KEY_CTRL = 0x540
REG_KEY_ZEROIZE = 0x544
REG_KEY_STATUS = 0x548
REG_KEY_PENDING = 0x54C
KEY_CTRL_COMMIT = 1 << 31
KEY_ZEROIZE_GO = 1 << 31
KEY_MAX_BYTES = 64
KEY_SLOT_WORDS = 8           # 64-bit RAM words per slot
KEY_GEN_MASK = 0xFF          # the slot generation has 8 bits and wraps
# hce_key_policy_t bits
POL_SIDEBAND = 1 << 0        # informational: loaded over the sideband port
POL_HMAC_SHA256 = 1 << 2     # HMAC with SHA-224 or SHA-256
POL_HMAC_SHA512 = 1 << 3     # HMAC with SHA-384, SHA-512, SHA-512/224, SHA-512/256
POL_KMAC128 = 1 << 4
POL_KMAC256 = 1 << 5
POL_MASKED_ONLY = 1 << 6     # MASKED_KECCAK builds: a job without the masked flag is refused
POL_ALL = POL_HMAC_SHA256 | POL_HMAC_SHA512 | POL_KMAC128 | POL_KMAC256
FEAT_HMAC = 3
FEAT_KMAC = 4
FEAT_KEY_STORE = 8


def key_ctrl_word(slot: int, length: int, policy: int, commit: bool = True) -> int:
    """KEY_CTRL: [7:0] slot, [14:8] length, [23:16] policy, [31] commit."""
    return (slot & 0xFF) | ((length & 0x7F) << 8) | ((policy & 0xFF) << 16) | \
        (KEY_CTRL_COMMIT if commit else 0)


def key_zeroize_word(slot: int) -> int:
    """KEY_ZEROIZE: [7:0] slot, [31] go."""
    return (slot & 0xFF) | KEY_ZEROIZE_GO


def key_data_words(key: bytes) -> List[int]:
    """KEY_DATA[0..15]: key bytes 4w..4w+3, byte 4w in bits 7:0; bytes past the key zero."""
    assert len(key) <= KEY_MAX_BYTES
    padded = key + bytes(KEY_MAX_BYTES - len(key))
    return [int.from_bytes(padded[4 * w:4 * w + 4], "little") for w in range(16)]


def policy_needed(op: int, alg: str) -> int:
    """The policy bit an ACQUIRE of (op, alg) needs."""
    if op == OP_HMAC:
        return POL_HMAC_SHA256 if alg in ("sha224", "sha256") else POL_HMAC_SHA512
    if op == OP_KMAC:
        return POL_KMAC128 if alg == "cshake128" else POL_KMAC256
    raise ValueError("only HMAC and KMAC use keys")


def mac_fetches(op: int, kind: str) -> int:
    """FETCHes of the slot's key by one job part: one before each key prefix (HMAC ipad in the
    first part, opad in the last; the KMAC key block in the first part)."""
    if op == OP_HMAC:
        return {"one_shot": 2, "first": 1, "update": 0, "last": 1}[kind]
    return 1 if kind in ("one_shot", "first") else 0


@dataclasses.dataclass
class HceKeySlot:
    valid: bool = False
    key: bytes = b""
    policy: int = 0
    gen: int = 0
    pending: List[tuple] = dataclasses.field(default_factory=list)  # ops waiting for holders
    holders: set = dataclasses.field(default_factory=set)
    flip: Optional[str] = None   # None, "single" or "double": an injected flip in a key word

    @property
    def length(self) -> int:
        return len(self.key)


class HceKeyStore:
    """Key store model: per slot valid, key (len = its length), policy, 8-bit generation,
    the load or zeroize operations pending while the slot has holders, the holders, and an
    injected SECDED flip; the RAM_KEY corrected and uncorrectable event counts.

    A load or zeroize of a slot without holders is carried out at once and bumps the
    generation; with holders it is pending: ACQUIREs answer KEY_ZEROIZED, the holders are
    killed (their jobs end KEY_ZEROIZED), and the operation runs when the last holder
    released. ACQUIRE checks valid (KEY_EMPTY), pending (KEY_ZEROIZED) and the policy
    (KEY_POLICY) in that order. A FETCH that reads a word with a double-bit flip ends the job
    KEY_ECC and invalidates the slot (generation bumped); a single-bit flip is corrected and
    counted on every FETCH that reads it (the key of an injected slot is 64 bytes in the tests,
    so every FETCH reads every word)."""

    def __init__(self, num_keys: int):
        self.num_keys = num_keys
        self.reset()

    def reset(self) -> None:
        """The engine domain's reset clears every slot (valid, len, policy, holders)."""
        self.slots = [HceKeySlot() for _ in range(self.num_keys)]
        self.corrected = 0
        self.uncorrectable = 0

    # -- loads and zeroize ------------------------------------------------------------------
    def _apply(self, sl: HceKeySlot, op: tuple) -> None:
        if op[0] == "load":
            sl.valid, sl.key, sl.policy = True, op[1], op[2]
        else:
            sl.valid, sl.key, sl.policy = False, b"", 0
        sl.gen = (sl.gen + 1) & KEY_GEN_MASK
        sl.flip = None   # every word of the slot is written again

    def _op(self, slot: int, op: tuple) -> str:
        if slot >= self.num_keys:
            return "dropped"
        sl = self.slots[slot]
        if sl.holders or sl.pending:
            sl.pending.append(op)
            return "pending"
        self._apply(sl, op)
        return "done"

    def load(self, slot: int, key: bytes, policy: int) -> str:
        """A key load reaches the store: 'done', 'pending' (holders) or 'dropped' (slot at or
        above NUM_KEYS)."""
        assert len(key) <= KEY_MAX_BYTES
        return self._op(slot, ("load", bytes(key), policy & 0xFF))

    def zeroize(self, slot: int) -> str:
        return self._op(slot, ("zeroize",))

    # -- job side ---------------------------------------------------------------------------
    masked_build = False  # MASKED_KECCAK: the MASKED_ONLY policy bit is checked

    def check(self, slot: int, op: int, alg: str, masked: bool = False) -> int:
        """The status an ACQUIRE of (op, alg) gets now (masked: the job's masked flag)."""
        sl = self.slots[slot]
        if not sl.valid:
            return ST_KEY_EMPTY
        if sl.pending:
            return ST_KEY_ZEROIZED
        if not sl.policy & policy_needed(op, alg):
            return ST_KEY_POLICY
        if self.masked_build and sl.policy & POL_MASKED_ONLY and not masked:
            return ST_KEY_POLICY
        return ST_OK

    def acquire(self, slot: int, op: int, alg: str, holder) -> Tuple[int, int]:
        """(status, generation); with ST_OK the holder (a core-lane) holds the slot."""
        st = self.check(slot, op, alg)
        if st == ST_OK:
            self.slots[slot].holders.add(holder)
        return st, self.slots[slot].gen

    def release(self, slot: int, holder) -> None:
        sl = self.slots[slot]
        sl.holders.discard(holder)
        if not sl.holders:
            while sl.pending:
                self._apply(sl, sl.pending.pop(0))

    def killed(self, slot: int) -> bool:
        """Holders of the slot are being killed (a pending operation)."""
        return bool(self.slots[slot].pending and self.slots[slot].holders)

    def flip(self, slot: int, double: bool) -> None:
        """A RAM_KEY injection fired on a word of the last load of the slot."""
        assert self.slots[slot].valid, "the injection lands in a word a load wrote"
        self.slots[slot].flip = "double" if double else "single"

    def fetch(self, slot: int) -> int:
        """A FETCH of the slot's key: ST_OK or ST_KEY_ECC (the slot is then invalid)."""
        sl = self.slots[slot]
        if sl.flip == "double":
            self.uncorrectable += 1
            sl.valid, sl.key, sl.policy, sl.flip = False, b"", 0, None
            sl.gen = (sl.gen + 1) & KEY_GEN_MASK
            return ST_KEY_ECC
        if sl.flip == "single":
            self.corrected += 1
        return ST_OK

    # -- registers --------------------------------------------------------------------------
    def status_bits(self) -> int:
        """KEY_STATUS: slot valid bits."""
        return sum(1 << i for i, sl in enumerate(self.slots) if sl.valid)

    def pending_bits(self) -> int:
        """KEY_PENDING: a load or zeroize waits for the slot's holders."""
        return sum(1 << i for i, sl in enumerate(self.slots) if sl.pending)


def _mac_reads(tlm: "HceTlm", exp: HceExpect, d: HceDescriptor, kind: str,
               mem_read: Callable[[int, int], bytes]) -> Optional[Tuple[bytes, bytes]]:
    """Source and S reads of a MAC part: (message chunk, S) or None after a DATA_BUS. S (KMAC,
    aux_len1 bytes at aux_addr) is read by a one-shot job and a first part only."""
    s_len = d.aux_len1 if d.op == OP_KMAC and kind in ("one_shot", "first") else 0
    src_len = 0 if kind == "squeeze" else d.src_len
    if s_len and tlm._bus_err(d.aux_addr, s_len, write=False):
        exp.status = ST_DATA_BUS
        return None
    if src_len and tlm._bus_err(d.src_addr, src_len, write=False):
        exp.status = ST_DATA_BUS
        return None
    msg = bytes(mem_read(d.src_addr, src_len)) if src_len else b""
    s = bytes(mem_read(d.aux_addr, s_len)) if s_len else b""
    return msg, s


def _mac_fail(exp: HceExpect, status: int, detail: Optional[int] = None) -> None:
    exp.status = status
    exp.detail = detail
    exp.out_bytes = 0
    exp.out_data = None
    exp.dst_len = 0


def predict_mac(tlm: "HceTlm", exp: HceExpect, d: HceDescriptor,
                mem_read: Callable[[int, int], bytes]) -> None:
    """Fill exp for a valid HMAC or KMAC descriptor (one-shot or a session part), with the key
    store as it stands when the job is accepted by a core (no holder of its slot is killed while
    it runs: the race tests set those expectations themselves).

    Order of the outcomes: the ACQUIRE answer (KEY_EMPTY, KEY_ZEROIZED, KEY_POLICY; detail not
    predicted), the source and S reads (DATA_BUS), the restore of a later part (CTX_INVALID on
    a slot, algorithm, operation, phase, key slot or key generation mismatch, detail = slot;
    CTX_ECC), the FETCHes (KEY_ECC on a double-bit flip; a single-bit flip is counted per
    FETCH), the destination write (WRITE_BUS). Sessions: HMAC saves at the first and update
    parts and nothing at the last (fixed output); KMAC as cSHAKE, KMACXOF saves its squeeze
    state at the last part and squeeze parts continue the stream."""
    alg = ALG_NAME[d.alg]
    kind = HceCtxStore.part_kind(d.flags)
    xof = bool(d.flags & FLAG_XOF) and d.op == OP_KMAC
    exp.op = d.op
    exp.xof = xof
    exp.session_part = "" if kind == "one_shot" else kind
    keys = tlm.keys
    st = keys.check(d.key_slot, d.op, alg, bool(d.flags_rsvd & 0x1))
    if st != ST_OK:
        # KEY_EMPTY, KEY_ZEROIZED, KEY_POLICY: detail 0 (the slot is the descriptor's)
        _mac_fail(exp, st, KEY_STATUS_DETAIL)
        return
    ksl = keys.slots[d.key_slot]
    gen, key = ksl.gen, ksl.key
    if kind != "one_shot" and not tlm.sessions_supported:
        _mac_fail(exp, ST_UNSUPPORTED)
        return
    reads = _mac_reads(tlm, exp, d, kind, mem_read)
    if reads is None:
        tlm.ctx.part_failed(d)
        return
    msg, s = reads
    out_len = HceTlm.resolved_out_len(d) if kind in ("one_shot", "last", "squeeze") else 0
    ctx = tlm.ctx
    sl = None
    if kind in ("update", "last", "squeeze"):
        cst, sl = ctx._restore(d.ctx_slot, alg, d.op, kind)
        if cst == ST_OK and (sl.key_slot != d.key_slot or sl.key_gen != gen):
            cst = ST_CTX_INVALID
        if cst != ST_OK:
            _mac_fail(exp, cst, d.ctx_slot)
            return
        if xof != sl.xof and kind in ("last", "squeeze"):
            # the parts of one session carry the same xof flag in the tests
            raise AssertionError("KMAC session parts with different xof flags")
    for _ in range(mac_fetches(d.op, kind)):
        if keys.fetch(d.key_slot) == ST_KEY_ECC:
            _mac_fail(exp, ST_KEY_ECC, KEY_STATUS_DETAIL)
            return
    if out_len and tlm._bus_err(d.dst_addr, out_len, write=True):
        exp.status = ST_WRITE_BUS
        exp.out_bytes = None
        exp.dst_len = out_len
        ctx.part_failed(d)
        return
    # the output and the slot update
    skip = 0
    if kind == "one_shot":
        whole, s_all = msg, s
    elif kind == "first":
        ctx.slots[d.ctx_slot] = HceCtxSlot(valid=True, alg=alg, op=d.op, msg=msg, s=s,
                                           key_slot=d.key_slot, key_gen=gen, key=key, xof=xof)
        whole, s_all = msg, s
    elif kind == "update":
        sl.msg = sl.msg + msg
        whole, s_all = sl.msg, sl.s
    elif kind == "last":
        whole, s_all = sl.msg + msg, sl.s
        if d.op == OP_KMAC:
            sl.msg = whole
            if xof:
                sl.phase = PHASE_SQUEEZE
                sl.sqz_out = out_len
            else:
                # the specification does not say what a KMAC (not XOF) last part saves
                sl.unknown = True
    else:  # squeeze
        whole, s_all = sl.msg, sl.s
        skip = sl.sqz_out
        sl.sqz_out = skip + out_len
    exp.msg, exp.s, exp.mac_key, exp.xof_skip = whole, s_all, key, skip
    if kind in ("first", "update"):
        exp.out_data = b""
        exp.out_bytes = 0
        exp.dst_len = 0
        return
    if d.op == OP_HMAC:
        out = _mac_hmac(alg, key, whole, out_len)
    else:
        out = _mac_kmac(alg, key, whole, s_all, out_len, xof, skip)
    exp.out_data = out
    exp.out_bytes = out_len
    exp.dst_len = out_len


def _mac_hmac(alg: str, key: bytes, msg: bytes, out_len: int) -> bytes:
    if _hash_model is not None:
        return _hash_model.hmac_job(alg, key, msg, out_len)
    import hmac as _hmac  # pragma: no cover - fallback behind the same call
    import hashlib
    return _hmac.new(key, msg, lambda: hashlib.new(alg)).digest()[:out_len]


def _mac_kmac(alg: str, key: bytes, msg: bytes, s: bytes, out_len: int, xof: bool,
              skip: int) -> bytes:
    if _hash_model is not None:
        return _hash_model.kmac_job(alg, key, msg, s, out_len, xof, skip)
    from Crypto.Hash import cSHAKE128, cSHAKE256  # pragma: no cover - fallback
    from Crypto.Hash.cSHAKE128 import _bytepad, _encode_str, _right_encode
    rate = BLOCK_BYTES[alg]
    new_x = _bytepad(_encode_str(key), rate) + msg + _right_encode(0 if xof else 8 * out_len)
    mod = cSHAKE128 if alg == "cshake128" else cSHAKE256
    return mod._new(new_x, s, b"KMAC").read(skip + out_len)[skip:]
# CHAIN and TREE jobs (unit interfaces, "Chain, tree, key and MAC channels": Descriptor rules)
# ------------------------------------------------------------------------------------------------
FIELD_UNUSED = 0xFF          # ctr_off1, height_off, index_off: the field is not used
SPILL_ENTRY_BYTES = 64       # one node-stack entry in the scratch buffer
REG_ENG_BASE = 0x800
EREG_TREE_LIMIT = REG_ENG_BASE + 0x28   # [8c+7:8c] node-stack limit of core c, 0 = none
# Masked Keccak engine registers (masking page, "Entropy input and registers")
EREG_ENT_STATUS = REG_ENG_BASE + 0x40    # RO core c: [4c] seeded, [4c+1] reseed pending,
                                         #    [4c+2] a masked round or start waits
EREG_ENT_WAITS = REG_ENG_BASE + 0x44     # RO core-cycles waited for the PRNG; write clears
EREG_ENT_TIMEOUT = REG_ENG_BASE + 0x48   # RW eclk cycles a masked job may wait, 0 = none
EREG_RESEED_PERMS = REG_ENG_BASE + 0x4C  # RW [15:0] masked permutations per seed, 0 = never
EREG_ENT_REPEAT = REG_ENG_BASE + 0x50    # RO repeated seed words; write clears
FEAT_MASKED = 18
ERR_CAUSE_ENTROPY = 3
FEAT_CHAIN = 5
FEAT_TREE = 6
TREE_MAX_TEMPLATE_BLOCKS = 2  # SHA-2 TREE templates: up to two blocks with the padding


@dataclasses.dataclass
class HceChainParams:
    """hce_chain_params_t, descriptor bytes 48-63."""
    steps: int = 1
    ctr_off0: int = 0
    ctr_off1: int = FIELD_UNUSED
    ctr_width: int = 4
    fb_off: int = 4
    fb_len: int = 1
    ctr_start: int = 0
    rsvd: int = 0
    rsvd_hi: int = 0

    def pack(self) -> bytes:
        return struct.pack("<BBBBBBHII", self.steps & 0xFF, self.ctr_off0 & 0xFF,
                           self.ctr_off1 & 0xFF, self.ctr_width & 0xFF, self.fb_off & 0xFF,
                           self.fb_len & 0xFF, self.rsvd & 0xFFFF, self.ctr_start & 0xFFFFFFFF,
                           self.rsvd_hi & 0xFFFFFFFF)

    @classmethod
    def unpack(cls, b: bytes) -> "HceChainParams":
        f = struct.unpack("<BBBBBBHII", bytes(b))
        return cls(steps=f[0], ctr_off0=f[1], ctr_off1=f[2], ctr_width=f[3], fb_off=f[4],
                   fb_len=f[5], rsvd=f[6], ctr_start=f[7], rsvd_hi=f[8])


@dataclasses.dataclass
class HceTreeParams:
    """hce_tree_params_t, descriptor bytes 48-63."""
    leaf_count: int = 1
    child_off: int = 0
    height_off: int = FIELD_UNUSED
    index_off: int = FIELD_UNUSED
    node_len: int = 32
    stack_limit: int = 0
    scratch_addr: int = 0
    rsvd: int = 0

    def pack(self) -> bytes:
        return struct.pack("<HBBBBBBQ", self.leaf_count & 0xFFFF, self.rsvd & 0xFF,
                           self.child_off & 0xFF, self.height_off & 0xFF, self.index_off & 0xFF,
                           self.node_len & 0xFF, self.stack_limit & 0xFF,
                           self.scratch_addr & (2**64 - 1))

    @classmethod
    def unpack(cls, b: bytes) -> "HceTreeParams":
        f = struct.unpack("<HBBBBBBQ", bytes(b))
        return cls(leaf_count=f[0], rsvd=f[1], child_off=f[2], height_off=f[3], index_off=f[4],
                   node_len=f[5], stack_limit=f[6], scratch_addr=f[7])


def cts_template_max(op: int, alg: str) -> int:
    """Largest template (aux_len0) of a CHAIN or TREE job: one block with its padding for
    CHAIN (block - 9 for SHA-224/256, block - 17 for the SHA-384/512 family, rate - 1 for SHA-3
    and SHAKE); TREE allows two SHA-2 blocks (2 block - 9, 2 block - 17) or one rate block."""
    bsz = BLOCK_BYTES[alg]
    if alg not in SHA2_ALGS:
        return bsz - 1
    blocks = TREE_MAX_TEMPLATE_BLOCKS if op == OP_TREE else 1
    return blocks * bsz - (9 if bsz == 64 else 17)


def cts_param_failures(d: HceDescriptor) -> List[str]:
    """Every failing CHAIN or TREE decode rule of the contract (detail DETAIL_OP_PARAMS); rules
    that depend on the algorithm are applied to the algorithms CHAIN and TREE accept."""
    why: List[str] = []
    alg = ALG_NAME.get(d.alg)
    alg_ok = alg is not None and alg not in ("cshake128", "cshake256")
    tl = d.aux_len0
    if d.aux_len1:
        why.append("aux_len1 not 0")
    if tl < 1:
        why.append("empty template")
    elif alg_ok and tl > cts_template_max(d.op, alg):
        why.append(f"template {tl} bytes beyond {cts_template_max(d.op, alg)}")
    if d.op == OP_CHAIN:
        p = HceChainParams.unpack(d.params)
        if p.rsvd or p.rsvd_hi:
            why.append("reserved chain parameter bytes")
        if not 1 <= p.steps <= 255:
            why.append("steps not 1..255")
        if not 1 <= p.ctr_width <= 4:
            why.append("counter width not 1..4")
        else:
            if p.ctr_off0 + p.ctr_width > tl:
                why.append("counter 0 past the template")
            if p.ctr_off1 != FIELD_UNUSED and p.ctr_off1 + p.ctr_width > tl:
                why.append("counter 1 past the template")
        if p.fb_len < 1 or (alg_ok and p.fb_len > DIGEST_BYTES[alg]):
            why.append("fb_len not 1..digest bytes")
        if p.fb_off + p.fb_len > tl:
            why.append("feedback past the template")
        if d.src_len:
            why.append("src_len not 0")
    else:
        p = HceTreeParams.unpack(d.params)
        if p.rsvd:
            why.append("reserved tree parameter byte")
        if not 1 <= p.leaf_count <= TREE_LEAVES_MAX:
            why.append("leaf count not 1..4096")
        if p.node_len < 1 or (alg_ok and p.node_len > DIGEST_BYTES[alg]):
            why.append("node_len not 1..digest bytes")
        if d.src_len != p.leaf_count * p.node_len:
            why.append("src_len not leaf_count * node_len")
        if p.child_off + 2 * p.node_len > tl:
            why.append("children past the template")
        if p.height_off != FIELD_UNUSED and p.height_off >= tl:
            why.append("height past the template")
        if p.index_off != FIELD_UNUSED and p.index_off + 4 > tl:
            why.append("index past the template")
        if d.out_len not in (0, p.node_len):
            why.append("out_len not 0 or node_len")
        if p.scratch_addr % SPILL_ENTRY_BYTES or p.scratch_addr >> ADDR_W:
            why.append("scratch address not 64-byte aligned below 2^48")
    return why


def tree_onchip_limit(stack_limit: int, tree_limit: int, stack_entries: int) -> int:
    """Live entries a TREE job keeps on chip: the smallest non-zero of the descriptor's
    stack_limit, the core's EREG_TREE_LIMIT field and TREE_STACK_ENTRIES, at least 2."""
    return max(2, min(v for v in (stack_limit, tree_limit, stack_entries) if v))


def tree_spill_plan(leaf_count: int, limit: int) -> Tuple[int, int]:
    """(s_max, must): the largest whole-stack size right after a push, and the number of bottom
    stack depths that are certainly written to the scratch buffer (a push that finds `limit`
    entries on chip spills the oldest, so with s entries at most `limit` are on chip and the
    bottom s - limit are in the scratch buffer). Each spilled entry is a child of a later node,
    so each of those depths is also read back."""
    s_max = max(_hash_depths(leaf_count) or [1])
    return s_max, max(0, s_max - limit)


def _hash_depths(leaf_count: int) -> List[int]:
    if _hash_model is not None:
        return _hash_model.tree_stack_depths(leaf_count)
    return [bin(j).count("1") + 1 for j in range(leaf_count)]


def cts_midstate(tlm: "HceTlm", d: HceDescriptor, alg: str) -> Tuple[int, bytes]:
    """Restore checks of a CHAIN or TREE midstate (not made by a one-leaf TREE, which reads no
    context): (status, prefix). The slot must be valid, in
    the absorb phase, of op HASH and the job's algorithm, with no partial-block bytes. A CHAIN
    or TREE job saves nothing, so a single-bit flip stays in the slot (counted per restore)."""
    store = tlm.ctx
    sl = store.slots[d.ctx_slot]
    assert not sl.unknown, f"context slot {d.ctx_slot}: state not specified after an error"
    if not sl.valid or sl.op != OP_HASH or sl.alg != alg or sl.phase != PHASE_ABSORB or \
            len(sl.msg) % BLOCK_BYTES[alg]:
        return ST_CTX_INVALID, b""
    if sl.flip == "double":
        store.uncorrectable += 1
        store.invalidate(d.ctx_slot)
        return ST_CTX_ECC, b""
    if sl.flip == "single":
        store.corrected += 1
    return ST_OK, sl.msg


def _err_hits(tlm: "HceTlm", lo: int, length: int, write: bool) -> bool:
    return tlm._bus_err(lo, length, write)


def predict_cts(tlm: "HceTlm", exp: HceExpect, d: HceDescriptor,
                mem_read: Callable[[int, int], bytes]) -> None:
    """Fill exp for a valid CHAIN or TREE descriptor: template and leaf reads, the midstate,
    spill bursts and reads (TREE), every hash of the job and the output."""
    alg = ALG_NAME[d.alg]
    tree = d.op == OP_TREE
    reasons = []   # (status, certain)
    if _err_hits(tlm, d.aux_addr, d.aux_len0, write=False):
        reasons.append((ST_DATA_BUS, True))
    if tree and d.src_len and _err_hits(tlm, d.src_addr, d.src_len, write=False):
        reasons.append((ST_DATA_BUS, True))
    one_leaf = tree and HceTreeParams.unpack(d.params).leaf_count == 1
    # a one-leaf TREE runs no pass: its context is not read, so it makes no midstate check
    st, prefix = cts_midstate(tlm, d, alg) if not one_leaf else (ST_OK, b"")
    if st != ST_OK:
        reasons.append((st, True))
    if tree:
        p = HceTreeParams.unpack(d.params)
        limits = getattr(tlm, "tree_limits", None) or [0] * tlm.cfg.num_cores
        lim_hi = max(tree_onchip_limit(p.stack_limit, lim, tlm.cfg.tree_stack_entries)
                     for lim in limits)
        s_max, must = tree_spill_plan(p.leaf_count, lim_hi)
        exp.scratch = (p.scratch_addr, p.scratch_addr + SPILL_ENTRY_BYTES * s_max)
        exp.spill_must = must
        for depth in range(max(0, s_max - 2)):
            a = p.scratch_addr + SPILL_ENTRY_BYTES * depth
            if _err_hits(tlm, a, SPILL_ENTRY_BYTES, write=True):
                reasons.append((ST_WRITE_BUS, depth < must))
            if _err_hits(tlm, a, SPILL_ENTRY_BYTES, write=False):
                reasons.append((ST_DATA_BUS, depth < must))
        out_len = p.node_len
    else:
        out_len = HceTlm.resolved_out_len(d)
    exp.dst_len = out_len
    if _err_hits(tlm, d.dst_addr, out_len, write=True):
        reasons.append((ST_WRITE_BUS, True))
    certain = [s for s, c in reasons if c]
    if certain:
        exp.status = certain[0]
        exp.detail = d.ctx_slot if exp.status in (ST_CTX_INVALID, ST_CTX_ECC) else None
        others = tuple(s for s, _ in reasons if s != exp.status)
        if others:
            allow_status(exp, *others)
        exp.out_bytes = None if exp.status == ST_WRITE_BUS else 0
        if exp.status != ST_WRITE_BUS:
            exp.dst_len = 0 if exp.status != ST_OK else exp.dst_len
        return
    maybe = tuple(s for s, _ in reasons)
    template = bytes(mem_read(d.aux_addr, d.aux_len0))
    if tree:
        leaves_raw = bytes(mem_read(d.src_addr, d.src_len))
        leaves = [leaves_raw[j * p.node_len:(j + 1) * p.node_len]
                  for j in range(p.leaf_count)]
        trace: list = []
        root = _hash_model.tree(alg, prefix, template, leaves, p.child_off, p.height_off,
                                p.index_off, p.node_len, trace)
        exp.hash_steps = [(m, p.node_len, v) for _t, m, _h, _i, v in trace]
        exp.out_data = root
    else:
        c = HceChainParams.unpack(d.params)
        steps = _hash_model.chain(alg, prefix, template, c.steps, c.ctr_off0, c.ctr_off1,
                                  c.ctr_width, c.ctr_start, c.fb_off, c.fb_len, out_len)
        exp.hash_steps = [(m, len(v), v) for _t, m, v in steps]
        exp.out_data = steps[-1][2]
    exp.out_bytes = out_len
    exp.msg = prefix + template
    if maybe:
        # an error on a spill entry that may or may not be spilled: accepted, not required
        allow_status(exp, *sorted(set(maybe)))


# ------------------------------------------------------------------------------------------------
# SAMPLE jobs (programming page, "SAMPLE jobs"): the seed is the source buffer, the output N
# coefficients of the XOF stream kept below q (hce_sample_model)
# ------------------------------------------------------------------------------------------------
FEAT_SAMPLE = 16

try:
    import hce_sample_model as _sample_model
except ImportError:  # pragma: no cover - the model lives beside this file
    _sample_model = None


@dataclasses.dataclass
class HceSampleParams:
    """hce_sample_params_t, descriptor bytes 48-63."""
    coef_count: int = 256
    group_bits: int = 12
    width_bits: int = 12
    modulus: int = 3329
    coef_bytes: int = 2
    coef_map: int = 0
    fmt_rsvd: int = 0
    rsvd: int = 0

    def pack(self) -> bytes:
        fmt = (self.coef_bytes & 0x7) | ((self.coef_map & 0x3) << 4) | self.fmt_rsvd
        return (self.coef_count.to_bytes(2, "little") +
                bytes([self.group_bits & 0xFF, self.width_bits & 0xFF]) +
                (self.modulus & 0xFFFFFFFF).to_bytes(4, "little") + bytes([fmt & 0xFF]) +
                self.rsvd.to_bytes(7, "little"))

    @classmethod
    def unpack(cls, p: bytes) -> "HceSampleParams":
        return cls(coef_count=p[0] | (p[1] << 8), group_bits=p[2], width_bits=p[3],
                   modulus=int.from_bytes(p[4:8], "little"), coef_bytes=p[8] & 0x7,
                   coef_map=(p[8] >> 4) & 0x3, fmt_rsvd=p[8] & 0xC8,
                   rsvd=int.from_bytes(p[9:16], "little"))


def sample_out_len(d: HceDescriptor) -> int:
    sp = HceSampleParams.unpack(d.params)
    return sp.coef_count * sp.coef_bytes if sp.coef_bytes in (2, 4) else -1


def sample_params_bad(d: HceDescriptor, alg: Optional[str]) -> bool:
    """The SAMPLE parameter rules (and no auxiliary buffer)."""
    sp = HceSampleParams.unpack(d.params)
    return d.aux_len0 != 0 or d.aux_len1 != 0 or _sample_model.params_bad(
        "shake128", sp.group_bits, sp.width_bits, sp.modulus, sp.coef_count, sp.coef_bytes,
        sp.coef_map, sp.fmt_rsvd, sp.rsvd)


def predict_sample(tlm: "HceTlm", exp: HceExpect, d: HceDescriptor,
                   mem_read: Callable[[int, int], bytes]) -> None:
    """A valid SAMPLE job: DATA_BUS on a seed read error, WRITE_BUS on an output write error,
    else the N coefficients."""
    sp = HceSampleParams.unpack(d.params)
    alg = ALG_NAME[d.alg]
    out_len = sp.coef_count * sp.coef_bytes
    if d.src_len and tlm._bus_err(d.src_addr, d.src_len, write=False):
        exp.status = ST_DATA_BUS
        return
    seed = bytes(mem_read(d.src_addr, d.src_len)) if d.src_len else b""
    exp.msg = seed
    exp.dst_len = out_len
    if tlm._bus_err(d.dst_addr, out_len, write=True):
        exp.status = ST_WRITE_BUS
        exp.out_bytes = None
        return
    exp.out_data = _sample_model.sample_bytes(alg, seed, sp.group_bits, sp.width_bits,
                                              sp.modulus, sp.coef_count, sp.coef_bytes,
                                              sp.coef_map)
    exp.out_bytes = out_len
    # kept for a killed job (ABORTED, STATE_PARITY): it may have written a prefix of it
    exp.sample_data = exp.out_data
