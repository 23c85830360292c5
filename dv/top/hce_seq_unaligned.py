"""Unaligned-buffer sequence: every source and destination byte offset within a data beat
(0..15, and a few up to 63), sources and destinations that cross a 4 KiB page, short buffers
that sit inside one beat, and outputs that end mid-beat."""

from __future__ import annotations

import hce_tlm as tlm
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs


class HceSeqUnaligned(HceSeqJobs):

    def __init__(self, name="hce_seq_unaligned", queues=(0,), rng=None, offsets=range(16),
                 page_cross=8):
        super().__init__(name, rng=rng)
        self.queues = list(queues)
        self.offsets = list(offsets)
        self.page_cross = page_cross

    def build_items(self):
        rng = self.rng
        algs = tuple(tlm.ALG_CODE)
        items = []
        n = 0
        for so in self.offsets:
            do = self.offsets[(so * 7 + 3) % len(self.offsets)]
            length = rng.choice((1, 2, 7, 15, 16, 17, rng.randint(1, 40), rng.randint(41, 700)))
            it = make_item(rng, self.queues[n % len(self.queues)], rng.choice(algs), length)
            it.src_offset, it.dst_offset = so, do
            items.append(it)
            n += 1
        for so in (17, 31, 33, 47, 63):
            it = make_item(rng, self.queues[n % len(self.queues)], rng.choice(algs),
                           rng.randint(100, 1500))
            it.src_offset, it.dst_offset = so, rng.randrange(64)
            items.append(it)
            n += 1
        for _ in range(self.page_cross):
            it = make_item(rng, self.queues[n % len(self.queues)], rng.choice(algs),
                           rng.randint(20, 3000))
            it.src_align = 4096
            it.src_offset = 4096 - rng.randint(1, min(len(it.msg), 300))
            it.dst_align = 4096
            out = it.out_len or tlm.DIGEST_BYTES[it.alg]
            it.dst_offset = 4096 - rng.randint(1, max(1, out - 1)) if out > 1 else 0
            items.append(it)
            n += 1
        self.items = items
