"""Smoke sequence: one SHA-256 and one SHA3-256 job on queue 0."""

from __future__ import annotations

from hce_job_item import HceJobItem
from hce_seq_jobs import HceSeqJobs


class HceSeqSmoke(HceSeqJobs):

    def build_items(self):
        a = HceJobItem("sha256_abc")
        a.queue = 0
        a.alg = "sha256"
        a.msg = b"abc"
        b = HceJobItem("sha3_256_200")
        b.queue = 0
        b.alg = "sha3_256"
        b.msg = self.rng.randbytes(200)
        self.items = [a, b]
