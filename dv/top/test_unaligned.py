"""test_unaligned: every source and destination byte offset within a beat, offsets up to 63,
and buffers that cross a 4 KiB page, over all modes, on two queues with light backpressure."""

import random

import pyuvm

from hce_base_test import HceBaseTest
from hce_seq_unaligned import HceSeqUnaligned


@pyuvm.test()
class test_unaligned(HceBaseTest):
    SEED = 303
    MAX_CYCLES = 400_000

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(2, 40), wr=(2, 40))
        mem.set_backpressure(0.1, 0.15, 0.1, 0.15, 0.1)
        queues = [0, 1]
        await self.setup_queues(queues, sq_log2=3, cq_log2=3)
        offsets = range(self.cfg.beat_bytes * 2) if not self.small else range(8)
        seq = HceSeqUnaligned("unaligned", queues=queues, rng=random.Random(self.SEED),
                              offsets=offsets, page_cross=8 if not self.small else 4)
        await self.run_seqs([seq])
        await self.wait_done()
