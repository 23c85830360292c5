"""test_ctx_residency: what context residency saves. A session's parts on one context run back
to back on an idle engine (each part submitted after the previous completion, nothing else
running, so the core-lane that saved the context still holds it), against the same kind of
parts of several sessions interleaved one part at a time (2 * NUM_CORES + 1 contexts, so their
core-lanes have run other jobs in between and a part restores its context from the store).
Every part is a 128-byte SHA-512 update (both halves of a core); the latency of a part is aclk
cycles from its doorbell write's response to its completion record's write. Printed as INFO
(make perf): mean latency of both cases, the cycles saved per part, and the resident-hit rate
where the engine counts hits (otherwise the line says it is not counted). Every output digest
is checked as in every test."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed

ALG = "sha512"


@pyuvm.test()
class test_ctx_residency(HceBaseTest):
    SEED = 2606
    MAX_CYCLES = 300_000

    def _part(self, rng, flags, slot, msg_len=128):
        it = HceJobItem(f"res_{slot}_{flags}")
        it.queue = 0
        it.alg = ALG
        it.msg = rng.randbytes(msg_len)
        it.session_flags = flags
        it.ctx_slot = slot
        it.irq = False
        return it

    async def _one(self, it):
        """Submit one part on the idle engine and return its latency."""
        drv = self.env.driver
        await self.run_seqs([HceSeqJobs("p", items=[it])])
        await wait_completed(self.env, it)
        key = (0, it.sq_idx, it.tag)
        rec = drv.record_write_cycle.get(key)
        db = self.db_cycle.get(it.tag)
        if rec is None or db is None:
            self.env.sb.error(f"{it}: doorbell or record write not observed")
            return None
        return rec - db

    async def body(self):
        env = self.env
        env.model.sessions_supported = True
        mem = env.mem_agent.mem
        mem.set_latency(rd=(20, 20), wr=(20, 20))
        mem.set_backpressure(0, 0, 0, 0, 0)
        drv = env.driver
        await drv.setup_queue(0, sq_log2=3, cq_log2=3, irq_mode=False)
        drv.poll_interval = 4
        rng = random.Random(self.SEED)
        F, L = tlm.FLAG_FIRST, tlm.FLAG_LAST
        self.db_cycle = {}
        orig_write = env.csr.write

        async def write_hook(addr, value, expect_ok=True):
            resp = await orig_write(addr, value, expect_ok)
            if addr == tlm.qreg(0, tlm.QREG_SQ_TAIL):
                for exp in env.model.queues[0].outstanding.values():
                    self.db_cycle.setdefault(exp.tag, mem.now())
            return resp
        env.csr.write = write_hook
        parts = 12 if not self.small else 8
        # back to back on one context
        await self._one(self._part(rng, F, 0))
        b2b = []
        for _ in range(parts):
            lat = await self._one(self._part(rng, 0, 0))
            if lat is not None:
                b2b.append(lat)
        await self._one(self._part(rng, L, 0, 5))
        # interleaved over 2 * NUM_CORES + 1 contexts, one part at a time
        m = min(2 * self.cfg.num_cores + 1, self.cfg.num_contexts - 1)
        slots = list(range(1, m + 1))
        for s in slots:
            await self._one(self._part(rng, F, s))
        inter = []
        rounds = max(2, parts // m + 1)
        for _ in range(rounds):
            for s in slots:
                lat = await self._one(self._part(rng, 0, s))
                if lat is not None:
                    inter.append(lat)
        for s in slots:
            await self._one(self._part(rng, L, s, 3))
        env.csr.write = orig_write
        if not b2b or not inter:
            env.sb.error("no latency measured")
            return
        mean_b2b = sum(b2b) / len(b2b)
        mean_int = sum(inter) / len(inter)
        self.record_perf(f"ctx_residency {ALG} 128B update parts: back_to_back_mean_aclk="
                         f"{mean_b2b:.1f} (n={len(b2b)}, min {min(b2b)}, max {max(b2b)}) "
                         f"interleaved_mean_aclk={mean_int:.1f} (n={len(inter)}, {m} contexts, "
                         f"min {min(inter)}, max {max(inter)}) saved_per_part_aclk="
                         f"{mean_int - mean_b2b:.1f} resident_hit_rate=not counted by the "
                         f"engine INFO")
