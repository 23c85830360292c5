"""Random background traffic on one queue: random algorithm, length, alignment, output
length and customization (the 'other queues finish correctly' load of the error and reset
tests)."""

from __future__ import annotations

from hce_seq_bulk import ALGS, make_item
from hce_seq_jobs import HceSeqJobs


class HceSeqRandom(HceSeqJobs):

    def __init__(self, name="hce_seq_random", queue=0, count=8, max_len=2048, rng=None,
                 algs=ALGS, max_gap_ns=0):
        super().__init__(name, rng=rng, max_gap_ns=max_gap_ns)
        self.queue = queue
        self.count = count
        self.max_len = max_len
        self.algs = algs

    def build_items(self):
        rng = self.rng
        self.items = [make_item(rng, self.queue, rng.choice(self.algs),
                                rng.randint(0, self.max_len)) for _ in range(self.count)]
