"""Descriptor-validation sequence: one descriptor per invalid field (reserved bytes and bits,
op and alg codes, address bits above bit 47, params on a HASH, xof outside KMAC, out_len beyond
a fixed digest), each between valid jobs that must complete normally."""

from __future__ import annotations

import hce_tlm as tlm
from hce_seq_bulk import ALGS, make_item
from hce_seq_jobs import HceSeqJobs

INVALID_CASES = (
    ("rsvd0", {"rsvd0": 0x01}),
    ("rsvd1", {"rsvd1": 0x8000}),
    ("alg_rsvd", {"alg_rsvd": 0x8}),
    ("flags_rsvd6", {"flags_rsvd": 0x1}),
    ("flags_rsvd7", {"flags_rsvd": 0x2}),
    ("alg6", {"alg": 6}),
    ("alg7", {"alg": 7}),
    ("op5", {"op": 5}),
    ("op255", {"op": 0xFF}),
    ("src_addr_bit48", {"src_addr": lambda a: a | (1 << 48)}),
    ("dst_addr_bit63", {"dst_addr": lambda a: a | (1 << 63)}),
    ("aux_addr_bit50", {"aux_addr": lambda a: a | (1 << 50)}),
    ("params", {"params": bytes(15) + b"\x01"}),
    ("xof_on_hash", {"flags": tlm.FLAG_FIRST | tlm.FLAG_LAST | tlm.FLAG_XOF}),
)


class HceSeqDescInvalid(HceSeqJobs):

    def __init__(self, name="hce_seq_desc_invalid", queue=0, rng=None):
        super().__init__(name, rng=rng)
        self.queue = queue

    def build_items(self):
        rng = self.rng
        items = []
        for name, ov in INVALID_CASES:
            items.append(make_item(rng, self.queue, rng.choice(ALGS), rng.randint(0, 600)))
            it = make_item(rng, self.queue, rng.choice(("sha256", "sha3_256", "shake128")),
                           rng.randint(1, 600))
            it.set_name(f"invalid_{name}")
            it.desc_overrides = dict(ov)
            items.append(it)
        for alg in ("sha256", "sha512_224", "sha3_512"):
            it = make_item(rng, self.queue, alg, rng.randint(1, 300))
            it.set_name(f"invalid_out_len_{alg}")
            it.out_len = tlm.DIGEST_BYTES[alg] + 1
            items.append(it)
        items.append(make_item(rng, self.queue, rng.choice(ALGS), rng.randint(0, 600)))
        self.items = items
