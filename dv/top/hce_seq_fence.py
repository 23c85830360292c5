"""FENCE sequence for one queue: long jobs followed by a FENCE job, repeated, with short jobs
after each fence (which may start once the fence job started)."""

from __future__ import annotations

from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs


class HceSeqFence(HceSeqJobs):

    def __init__(self, name="hce_seq_fence", queue=0, rounds=3, rng=None):
        super().__init__(name, rng=rng)
        self.queue = queue
        self.rounds = rounds

    def build_items(self):
        rng = self.rng
        items = []
        for r in range(self.rounds):
            for alg in ("sha512", "shake256", "sha3_256"):
                items.append(make_item(rng, self.queue, alg, rng.randint(2000, 5000)))
            f = make_item(rng, self.queue, rng.choice(("sha256", "sha3_512")),
                          rng.randint(1, 200))
            f.fence = True
            f.set_name(f"fence{r}")
            items.append(f)
            items.append(make_item(rng, self.queue, "sha224", rng.randint(1, 100)))
        self.items = items
