"""Sequence that sends a prepared list of HceJobItem to the driver, with optional random
gaps between submissions (the base of every Abacus-HCE top-level sequence)."""

from __future__ import annotations

import random

from cocotb.triggers import Timer
from pyuvm import uvm_sequence


class HceSeqJobs(uvm_sequence):

    def __init__(self, name="hce_seq_jobs", items=None, rng=None, max_gap_ns=0):
        super().__init__(name)
        self.items = list(items or [])
        self.rng = rng or random.Random(0)
        self.max_gap_ns = max_gap_ns

    def build_items(self):
        """Subclasses fill self.items here."""

    async def body(self):
        self.build_items()
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)
            if self.max_gap_ns:
                gap = self.rng.randrange(self.max_gap_ns + 1)
                if gap:
                    await Timer(gap, unit="ns")
