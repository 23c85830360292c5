"""test_bulk_all_queues: random messages of 0 to 8 KiB in all SHA-2, SHA-3, SHAKE and cSHAKE
modes on every queue at once (every mode on every queue), every length within 9 bytes of a
block or rate boundary, random output lengths, under AXI backpressure on all five channels
(alternating heavy and light phases), random latency, responses reordered across IDs and read
data interleaved. Small rings and a delayed CQ-head write keep the CQ-full reservation path
busy. A shorter set on Secure-boot."""

import random

import cocotb
import pyuvm

from hce_base_test import HceBaseTest
from hce_seq_bulk import HceSeqBulk
from hce_timing import aclk_cycles


@pyuvm.test()
class test_bulk_all_queues(HceBaseTest):
    SEED = 202
    MAX_CYCLES = 1_500_000

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 80), wr=(4, 60))
        phases = cocotb.start_soon(self.backpressure_phases(mem))
        mem.reorder = True
        mem.interleave = True
        nq = self.cfg.num_queues
        rng = random.Random(self.SEED)
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=rng.choice((2, 3, 4, 5)),
                                         cq_log2=rng.choice((2, 3, 4)),
                                         weight=rng.choice((0, 1, 2, 4, 8)),
                                         irq_mode=(q % 2 == 0), cq_hold=rng.choice((0, 50)))
        if self.small:
            seq = HceSeqBulk("bulk", queues=range(nq), rng=rng, near_ks=(0, 1),
                             far_algs=("sha256",), random_per_queue=2)
        else:
            # one algorithm per distinct block / rate size takes the far boundary
            seq = HceSeqBulk("bulk", queues=range(nq), rng=rng, near_ks=(0, 1, 2),
                             far_algs=("sha256", "sha512", "sha3_224", "shake256", "sha3_384",
                                       "sha3_512", "cshake128"), random_per_queue=3)
        await self.run_seqs([seq])
        await self.wait_done()
        phases.cancel()
        missing = sorted(pair for pair in seq.coverage if not env.sb.ok_by_queue_alg[pair])
        if missing:
            env.sb.error(f"no OK digest checked for (queue, algorithm) {missing[:20]}")
        queues_algs = {(q, a) for q in range(nq) for a in seq.algs}
        if not queues_algs <= seq.coverage:
            env.sb.error("the sequence did not place every algorithm on every queue")
        self.record_perf(f"bulk_jobs={env.sb.completions} digests={env.sb.checked_digests}")

    async def backpressure_phases(self, mem, cycles=8000):
        """Backpressure on all five channels in alternating phases: heavy (about half of the
        cycles paused on R and W) and light, so that both the stall paths and full queues with
        many jobs in flight are exercised within the test's budget."""
        heavy = True
        while True:
            if heavy:
                mem.set_backpressure(p_ar=0.2, p_r=0.25, p_aw=0.2, p_w=0.25, p_b=0.2)
            else:
                mem.set_backpressure(p_ar=0.05, p_r=0.05, p_aw=0.05, p_w=0.05, p_b=0.05)
            await aclk_cycles(self.env.dut.aclk, cycles)
            heavy = not heavy
