"""Bus-error sequence for one queue: jobs whose descriptor read, source read, cSHAKE N/S read
or destination write meets SLVERR or DECERR, between jobs that must finish correctly.
Descriptor-read errors take four beat patterns: every beat (SLVERR), only the beat that holds
the tag (DECERR), and the last two beats, which do not hold the tag, with SLVERR then DECERR
and DECERR then SLVERR (the detail must be the first error response)."""

from __future__ import annotations

from hce_seq_bulk import ALGS, make_item
from hce_seq_jobs import HceSeqJobs


class HceSeqBusErrors(HceSeqJobs):

    def __init__(self, name="hce_seq_bus_errors", queue=0, kinds=("desc", "src", "dst"),
                 resps=(2, 3), good_between=2, rng=None):
        super().__init__(name, rng=rng)
        self.queue = queue
        self.kinds = kinds
        self.resps = resps
        self.good_between = good_between

    def build_items(self):
        rng = self.rng
        items = []
        for kind in self.kinds:
            if kind == "desc":
                cases = [(2, "all"), (3, "tag_beat"), (2, "late_beats"), (3, "late_beats")]
            else:
                cases = [(resp, "all") for resp in self.resps]
            for resp, beats in cases:
                for _ in range(self.good_between):
                    items.append(make_item(rng, self.queue, rng.choice(ALGS),
                                           rng.randint(0, 1500)))
                alg = rng.choice(("cshake128", "cshake256")) if kind == "aux" else \
                    rng.choice(ALGS)
                it = make_item(rng, self.queue, alg, rng.randint(256, 2500))
                if kind == "aux":
                    it.n = rng.randbytes(rng.randint(1, 16))
                    it.s = rng.randbytes(rng.randint(1, 40))
                it.err_kind = kind
                it.err_resp = resp
                it.err_desc_beats = beats
                items.append(it)
        for _ in range(self.good_between):
            items.append(make_item(rng, self.queue, rng.choice(ALGS), rng.randint(0, 1500)))
        self.items = items
