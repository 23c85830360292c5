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
        # filled by the driver
        self.tag = 0
        self.sq_idx = -1
        self.expect = None

    def __str__(self):
        return (f"job(q{self.queue} {self.alg} len={len(self.msg)} out_len={self.out_len} "
                f"src+{self.src_offset} dst+{self.dst_offset} err={self.err_kind})")
