"""One job request of the Abacus-HCE top-level testbench: what software wants hashed, where
its buffers sit relative to alignment, and which AXI error (if any) the memory injects."""

from __future__ import annotations

from typing import Dict, Optional

from pyuvm import uvm_sequence_item


class HceJobItem(uvm_sequence_item):
    """Fields are set by sequences; the driver allocates buffers and builds the descriptor."""

    def __init__(self, name="hce_job_item"):
        super().__init__(name)
        self.queue = 0
        self.alg = "sha256"
        self.msg = b""
        self.out_len = 0            # 0: default length
        self.n = b""                # cSHAKE function name
        self.s = b""                # cSHAKE customization string
        self.src_offset = 0         # byte offset of the source from a 64-byte boundary
        self.dst_offset = 0         # byte offset of the destination from a 64-byte boundary
        self.src_align = 64         # alignment the source offset counts from (4096: page)
        self.dst_align = 64
        self.irq = True
        self.fence = False
        self.err_kind: Optional[str] = None  # None, 'desc', 'src', 'aux' (cSHAKE N/S), 'dst'
        self.err_resp = 2           # 2 SLVERR, 3 DECERR
        # 'desc' only: which beats of the descriptor read err. 'all'; 'tag_beat' (only the
        # beat that holds the tag); 'late_beats' (the last two beats, neither holds the tag:
        # err_resp on the first of them, the other response on the last)
        self.err_desc_beats = "all"
        self.err_ranges = []        # the HceErrRange objects the driver placed for err_kind
        self.desc_overrides: Dict[str, int] = {}  # raw descriptor fields (invalid cases)
        # session part: None for a one-shot job, else the descriptor's FIRST/LAST/SQUEEZE
        # flags (hce_tlm.FLAG_*); ctx_slot names the context. A part without output (FIRST or
        # update) gets a destination of 0 bytes between its guard bytes.
        self.session_flags: Optional[int] = None
        self.ctx_slot = 0
        # operation (hce_tlm.OP_*): HMAC and KMAC take the key of key_slot; xof = KMACXOF. A
        # KMAC job's customization string S is `s` (aux_len1 bytes; `n` stays empty)
        self.op = 0
        self.key_slot = 0
        self.xof = False
        # filled by the driver
        self.tag = 0
        self.sq_idx = -1
        self.expect = None

    def __str__(self):
        opname = ("", "HMAC ", "KMAC ", "CHAIN ", "TREE ")[self.op] if self.op < 5 else "?"
        return (f"job(q{self.queue} {opname}{self.alg} len={len(self.msg)} "
                f"out_len={self.out_len} src+{self.src_offset} dst+{self.dst_offset} "
                f"err={self.err_kind})")
