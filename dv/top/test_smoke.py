"""test_smoke: one SHA-256 and one SHA3-256 job on queue 0, gentle backpressure."""

import random

import pyuvm

from hce_base_test import HceBaseTest
from hce_seq_smoke import HceSeqSmoke


@pyuvm.test()
class test_smoke(HceBaseTest):
    SEED = 101
    MAX_CYCLES = 60_000

    async def body(self):
        env = self.env
        env.mem_agent.mem.set_latency(rd=(5, 30), wr=(5, 30))
        env.mem_agent.mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        await self.setup_queues([0], sq_log2=2, cq_log2=2)
        await self.run_seqs([HceSeqSmoke("smoke", rng=random.Random(self.SEED))])
        await self.wait_done()
        if env.sb.checked_digests != 2:
            env.sb.error(f"{env.sb.checked_digests} digests checked, 2 expected")
