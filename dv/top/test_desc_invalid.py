"""test_desc_invalid: every invalid descriptor field gives DESC_INVALID with no data read and
no output write, between valid jobs of the same queue that complete normally; a second queue
runs random traffic meanwhile. Then, alone on an idle queue, a valid and two invalid
descriptors with the irq flag must each raise irq_cq_o."""

import random

import pyuvm
from cocotb.triggers import ClockCycles

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_seq_bulk import make_item
from hce_seq_desc_invalid import HceSeqDescInvalid
from hce_seq_jobs import HceSeqJobs
from hce_seq_random import HceSeqRandom


@pyuvm.test()
class test_desc_invalid(HceBaseTest):
    SEED = 808
    MAX_CYCLES = 300_000

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        await self.setup_queues([0, 1], sq_log2=3, cq_log2=3)
        rng = random.Random(self.SEED)
        mem.read_callbacks.append(self._check_read)
        await self.run_seqs([HceSeqDescInvalid("inv", queue=0, rng=rng, cfg=self.cfg),
                             HceSeqRandom("bg", queue=1, count=8, max_len=1500, rng=rng)])
        await self.wait_done()
        n_inv = env.sb.status_count.get("DESC_INVALID", 0)
        self.logger.info("DESC_INVALID completions: %d", n_inv)
        # Directed: alone on an idle queue, a job with the irq flag must raise irq_cq_o,
        # whether it completes OK (control) or DESC_INVALID.
        for case, ov in (("valid", {}), ("invalid rsvd0", {"rsvd0": 1}),
                         ("invalid alg", {"alg": 7})):
            sw = env.driver.qs[0]
            before = sw.irq_rises
            it = make_item(rng, 0, "sha256", 40)
            it.irq = True
            it.desc_overrides = ov
            await self.run_seqs([HceSeqJobs(f"irq_{case}", items=[it], rng=rng)])
            await self.wait_done()
            await ClockCycles(env.dut.aclk, 64)
            if sw.irq_rises == before:
                env.sb.error(f"{case} descriptor with the irq flag, alone on queue 0: "
                             f"irq_cq_o[0] never rose")

    def _check_read(self, rid, addr, beats, cycle):
        """No source or auxiliary read for a descriptor that must complete DESC_INVALID."""
        lo = addr
        hi = addr + beats * self.cfg.beat_bytes
        for exp in self.env.sb.live_expectations():
            d = exp.desc
            if exp.status != tlm.ST_DESC_INVALID or d is None or not d.src_len:
                continue
            src = d.src_addr & ((1 << tlm.ADDR_W) - 1)
            if lo < src + d.src_len and src < hi:
                name = exp.item.get_name() if getattr(exp, "item", None) else "?"
                self.env.sb.error(f"{name} {exp.describe()} src 0x{src:x}+{d.src_len}: data "
                                  f"read at 0x{addr:x} ({beats} beats, id {rid}) for a "
                                  f"descriptor that is invalid")
