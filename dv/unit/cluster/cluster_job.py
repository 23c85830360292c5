"""One cluster job: its descriptor fields, its place in the test memory, the expected output
(reference model, cross-checked against hashlib / pycryptodome when the job is made), the
expected output word layout and the expected STATUS word; plus what the testbench saw of it."""

import hce_hash_model as model
from hce_codes import (ALG_CODE, FLAG_FIRST, FLAG_LAST, FLAG_SQUEEZE, FLAG_XOF, OP_CHAIN,
                       OP_HASH, OP_HMAC, OP_KMAC, OP_TREE, OUT_BURST_WORDS, ST_OK)
from mac_ref import mac_digest
from ref_digest import library_digest

# FEAT_* bits of hce_pkg and the bits the cluster under test was built with (set by the
# environment from the bench's features_o port).
FEAT_HMAC = 1 << 3
FEAT_KMAC = 1 << 4
FEAT_CHAIN = 1 << 5
FEAT_TREE = 1 << 6
FEATURES = 0


def is_pairable(alg, op=OP_HASH):
    return alg in ("sha224", "sha256") and op in (OP_HASH, OP_HMAC, OP_CHAIN)


def runs(op, alg, flags):
    """The cluster runs the job (else it ends UNSUPPORTED): the cluster specification's job
    decode with the build's features."""
    xof = bool(flags & FLAG_XOF)
    cshake = alg.startswith("cshake")
    if op == OP_HASH:
        return not xof
    if op == OP_HMAC:
        return bool(FEATURES & FEAT_HMAC) and model.is_sha2(alg) and not xof and \
            not flags & FLAG_SQUEEZE
    if op == OP_KMAC:
        return bool(FEATURES & FEAT_KMAC) and cshake
    if op in (OP_CHAIN, OP_TREE):
        feat = FEAT_TREE if op == OP_TREE else FEAT_CHAIN
        return bool(FEATURES & feat) and not cshake and not xof
    return False


def resolved_out_len(alg, out_len):
    """Output bytes of a job: an out_len of 0 reads as the default length (the cluster
    specification: the dispatcher never sends 0, the cluster takes it as the default)."""
    return out_len if out_len else model.digest_bytes(alg)


def word_layout(alg, out_bytes, first_chunk=None):
    """Expected (nbytes, burst_end) of every DATA word, from the cluster and squeeze
    specifications: one chunk of the output for a fixed-output mode, chunks of at most one rate
    block for an XOF (a squeeze part's first chunk is the rest of its saved block,
    first_chunk bytes); in each chunk 8-byte words but the chunk's last, burst_end on every
    OUT_BURST_WORDS-th word of the chunk and on its last word."""
    chunk = model.rate_bytes(alg) if model.is_xof(alg) else out_bytes
    sizes = []
    left = out_bytes
    if first_chunk is not None and left:
        sizes.append(min(first_chunk, left))
        left -= sizes[0]
    while left > 0:
        sizes.append(min(chunk, left))
        left -= sizes[-1]
    words = []
    for size in sizes:
        nwords = (size + 7) // 8
        for w in range(nwords):
            nb = 8 if w < nwords - 1 else size - 8 * (nwords - 1)
            end = (w + 1) % OUT_BURST_WORDS == 0 or w == nwords - 1
            words.append((nb, int(end)))
    return words


class ClusterJob:
    def __init__(self, alg, msg, out_len=None, n=b"", s=b"", op=OP_HASH,
                 flags=FLAG_FIRST | FLAG_LAST, label=None, expected=None, first_chunk=None,
                 slot=0, retry=0, resident=0, after=None, key=None, key_slot=0, tmpl=b"",
                 params=0, masked=0):
        self.alg = alg
        self.masked = masked  # descriptor flag masked (a MASKED_KECCAK build's Keccak jobs)
        self.msg = msg
        self.n = n
        self.s = s
        self.op = op
        self.flags = flags
        # out_len: the value driven on job_i.out_len (None: the algorithm's default length).
        self.out_field = out_len if out_len is not None else model.digest_bytes(alg)
        self.out_len = resolved_out_len(alg, self.out_field)
        self.label = label or f"{alg} len {len(msg)} out {self.out_field}" + \
            (f" N {len(n)} S {len(s)}" if (n or s) else "")
        self.one_shot = flags & (FLAG_FIRST | FLAG_LAST | FLAG_SQUEEZE) == FLAG_FIRST | FLAG_LAST
        self.supported = runs(op, alg, flags)
        self.mac = op in (OP_HMAC, OP_KMAC)
        self.key = key  # the slot's key as loaded (None: no key expected)
        self.key_slot = key_slot
        self.pass_job = op in (OP_CHAIN, OP_TREE)
        self.tmpl = tmpl  # CHAIN, TREE: the template (auxiliary buffer)
        self.params = params
        # Session parts (sessions.py): the expected output comes from the whole session.
        self.slot = slot
        self.retry = retry
        self.resident = resident
        self.after = after  # presented only once this job has its STATUS
        self.session = not self.one_shot
        self.first_chunk = first_chunk
        self.squeeze = bool(flags & FLAG_SQUEEZE)
        self.first = bool(flags & FLAG_FIRST) and not self.squeeze
        self.final = bool(flags & (FLAG_LAST | FLAG_SQUEEZE))
        if expected is not None or (self.supported and not self.one_shot):
            self.expected = expected if expected is not None else b""
            self.out_len = len(self.expected)
            self.layout = word_layout(alg, self.out_len, first_chunk)
        elif self.supported and self.mac:
            # HMAC from Python's hmac module, KMAC from pycryptodome (KMACXOF from the model's
            # cSHAKE, checked against pycryptodome's KMAC construction in mac_digest).
            self.expected = mac_digest(op, alg, key or b"", msg, self.out_len, s,
                                       bool(flags & FLAG_XOF)) if key is not None else b""
            self.layout = word_layout(alg, self.out_len)
        elif self.supported:
            self.expected = model.digest(alg, msg, self.out_len, n, s)
            lib = library_digest(alg, msg, self.out_len, n, s)
            if lib != self.expected:
                raise AssertionError(f"{self.label}: model and library disagree")
            self.layout = word_layout(alg, self.out_len)
        else:
            self.expected = b""
            self.layout = []
        self.exp_status = ST_OK
        self.exp_detail = 0
        self.detail_mask = 0xFFFF  # detail bits the specification defines for exp_status
        self.poison = None       # (beat index in the job's read stream, bus_err)
        self.abort_ok = False    # an abort was sent: ABORTED or (if it raced the end) OK
        self.abort_cycle = None  # cycle of the first abort_i pulse on the job's lane
        self.words_after_abort = 0
        self.abort_lane_busy = None  # lane_busy_o of the lane when the abort was sent
        self.abort_out_bytes = 0
        self.parity_ok = False   # a parity injection may hit this job: STATE_PARITY allowed
        self.force_lane = None   # directed tests: run on this lane
        self.present_early = False  # directed tests: present before the lane rule holds
        # Placement, lane and id: set by the environment / job driver.
        self.job_id = None
        self.lane = None
        self.src_addr = 0
        self.aux_addr = 0
        # Observed.
        self.segments = []       # expected read ranges, in order: [addr, len]
        self.read_pos = 0        # index into segments of the next expected command
        self.read_off = 0        # bytes of that segment already requested
        self.beats_sent = 0
        self.beats_total = 0
        self.out = bytearray()
        self.spill_words = 0     # words of the tree sequencer's spill bursts
        self.spill_reads = 0
        self.data_words = 0
        self.status = None
        self.detail = None
        self.accept_cycle = None
        self.status_cycle = None
        self.first_data_cycle = None

    @property
    def keccak(self):
        return model.is_keccak(self.alg)

    @property
    def alg_code(self):
        return ALG_CODE[self.alg]

    @property
    def pairable(self):
        return is_pairable(self.alg, self.op)

    def aux(self):
        """The auxiliary segment as read, first part (or one-shot) only: N || S of cSHAKE, S of
        KMAC."""
        if self.pass_job and self.supported:
            return self.tmpl
        if not self.alg.startswith("cshake") or not self.supported or \
                self.op not in (OP_HASH, OP_KMAC):
            return b""
        return self.n + self.s if self.first else b""

    def fields(self):
        aux = self.aux()
        return {
            "job_job_id_i": self.job_id,
            "job_lane_i": self.lane,
            "job_op_i": self.op,
            "job_alg_i": self.alg_code,
            "job_flags_i": self.flags,
            "job_ctx_slot_i": self.slot,
            "job_retry_i": self.retry,
            "job_ctx_resident_i": self.resident,
            "job_key_slot_i": self.key_slot,
            "job_src_addr_i": self.src_addr,
            "job_src_len_i": len(self.msg),
            "job_aux_addr_i": self.aux_addr,
            "job_aux_len0_i": len(self.tmpl) if self.pass_job else len(self.n) if aux else 0,
            "job_aux_len1_i": 0 if self.pass_job else len(self.s) if aux else 0,
            "job_out_len_i": self.out_field,
            "job_params_i": self.params,
            "job_masked_i": self.masked,
        }

    def reads_complete(self):
        return self.read_pos >= len(self.segments)

    def blocks(self):
        """Blocks (SHA-2) or rate blocks (Keccak) that the job absorbs."""
        if model.is_sha2(self.alg):
            return len(model.sha2_pad(self.alg, self.msg))
        return len(model.keccak_blocks(self.alg, self.msg, self.n, self.s))
