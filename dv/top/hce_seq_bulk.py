"""Bulk sequence: random messages of 0 to 8 KiB in the SHA-2, SHA-3, SHAKE and cSHAKE modes,
including every length within 9 bytes of a block or rate boundary, spread over queues.

Boundary plan per algorithm (block or rate size B): every length k*B + d with d in -9..+9
for k in `near_ks` (k = 0 gives 0..9), every d at one random far k (up to 8 KiB) for one
algorithm per distinct B, and for SHA-2 the lengths around the length-field spill point
(B - 9 / B - 17 for the 64-/128-bit field). SHAKE and cSHAKE take random output lengths
(several squeeze blocks included) and fixed-output modes a random truncation now and then;
cSHAKE takes random N and S (empty, short, and longer than one rate block)."""

from __future__ import annotations

import random
from typing import List

import hce_tlm as tlm
from hce_job_item import HceJobItem
from hce_seq_jobs import HceSeqJobs

ALGS = tuple(tlm.ALG_CODE)


def boundary_lengths(alg: str, near_ks=(0, 1, 2), far: bool = False,
                     rng: random.Random = None, max_len: int = 8192) -> List[int]:
    bsz = tlm.BLOCK_BYTES[alg]
    lens = set()
    for k in near_ks:
        for d in range(-9, 10):
            if 0 <= k * bsz + d <= max_len:
                lens.add(k * bsz + d)
    if alg in tlm.SHA2_ALGS:
        field = 8 if bsz == 64 else 16
        for k in near_ks:
            for d in (-2, -1, 0, 1, 2):
                v = k * bsz + bsz - field + d
                if 0 <= v <= max_len:
                    lens.add(v)
    if far and rng is not None:
        k = rng.randint(max(near_ks) + 1, max_len // bsz - 1)
        for d in range(-9, 10):
            lens.add(k * bsz + d)
    return sorted(lens)


def make_item(rng: random.Random, q: int, alg: str, length: int) -> HceJobItem:
    it = HceJobItem(f"{alg}_{length}")
    it.queue = q
    it.alg = alg
    it.msg = rng.randbytes(length)
    it.src_offset = rng.choice((0, 0, 0, rng.randrange(64)))
    it.dst_offset = rng.choice((0, 0, rng.randrange(64)))
    it.irq = rng.random() < 0.7
    if alg in tlm.XOF_ALGS:
        it.out_len = rng.choice((0, 0, 1, rng.randint(1, 64), rng.randint(65, 600),
                                 rng.randint(600, 1100)))
    elif rng.random() < 0.15:
        it.out_len = rng.randint(1, tlm.DIGEST_BYTES[alg])
    if alg.startswith("cshake"):
        choice = rng.random()
        if choice < 0.15:
            it.n, it.s = b"", b""
        elif choice < 0.85:
            it.n = rng.randbytes(rng.randint(0, 24))
            it.s = rng.randbytes(rng.randint(0, 40))
        else:
            it.n = rng.randbytes(rng.randint(0, 8))
            it.s = rng.randbytes(rng.randint(170, 300))  # bytepad over two rate blocks
    return it


class HceSeqBulk(HceSeqJobs):
    """Items for the queues in `queues`, boundary cases round-robin plus random lengths."""

    def __init__(self, name="hce_seq_bulk", queues=(0,), rng=None, near_ks=(0, 1, 2),
                 far_algs=None, random_per_queue=4, algs=ALGS, max_len=8192):
        super().__init__(name, rng=rng)
        self.queues = list(queues)
        self.near_ks = near_ks
        self.far_algs = set(far_algs or ())
        self.random_per_queue = random_per_queue
        self.algs = algs
        self.max_len = max_len

    def build_items(self):
        rng = self.rng
        nq = len(self.queues)
        items = []
        # Every algorithm's boundary lengths are dealt round-robin over the queues from an
        # offset per algorithm, so every mode runs on every queue (each algorithm has at least
        # as many boundary lengths as there are queues).
        for a, alg in enumerate(self.algs):
            lengths = boundary_lengths(alg, self.near_ks, alg in self.far_algs, rng,
                                       self.max_len)
            rng.shuffle(lengths)
            for j, length in enumerate(lengths):
                items.append((self.queues[(j + a) % nq], alg, length))
        for i in range(self.random_per_queue * nq):
            items.append((self.queues[i % nq], rng.choice(self.algs),
                          rng.randint(0, self.max_len)))
        rng.shuffle(items)
        self.items = [make_item(rng, q, alg, length) for q, alg, length in items]
        self.coverage = {(it.queue, it.alg) for it in self.items}
