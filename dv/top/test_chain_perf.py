"""test_chain_perf: 16 SHA-256 chains of 15 steps each from one cached midstate (target: done in
2,500 eclk cycles or fewer at Datacenter-RoT).

The midstate (a HASH part with first set and last clear over one 64-byte prefix block) is made
first. Then, with the engine disabled, 16 CHAIN jobs are placed on the queues (two per queue on
Datacenter-RoT), all on that one context slot (CHAIN jobs only read their midstate, so they run
at once), and the engine is enabled. Each chain has a 54-byte template (a 22-byte address with
a one-byte step counter at offset 17, then the 32-byte value fed back at offset 22), so every
step is one SHA-256 block. 20-cycle memory, no backpressure. Measured on the engine side by the
lane monitor, in eclk cycles: from the first CHAIN job's handshake into a cluster (its dispatch)
to the last chain's STATUS word entering the output FIFO. Every output is checked against the
model, every step against hashlib.

Rule (Makefile header): at Datacenter-RoT a miss prints MISS and fails the test; on Secure-boot
(one core) the figure is printed with the Datacenter-RoT target and INFO."""

import random

import pyuvm

import hce_tlm as tlm
from hce_cts_items import chain_item, completed_status, midstate_item, require_cts
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed

LIMIT = 2500
CHAINS = 16
STEPS = 15
MEM_LAT = 18   # 20 cycles handshake to handshake (see test_latency)


@pyuvm.test()
class test_chain_perf(HceLaneBaseTest):
    SEED = 9901
    MAX_CYCLES = 300_000

    async def main(self):
        env = self.env
        sb = env.sb
        await require_cts(env, tlm.OP_CHAIN)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(MEM_LAT, MEM_LAT), wr=(MEM_LAT, MEM_LAT))
        mem.set_backpressure(0, 0, 0, 0, 0)
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=False)
        slot = 0
        mid = midstate_item(0, "sha256", slot, rng.randbytes(64))
        await self.run_seqs([HceSeqJobs("mid", items=[mid], rng=rng)])
        await wait_completed(env, mid)
        await env.driver.enable_engine(False)
        items = []
        for k in range(CHAINS):
            cp = tlm.HceChainParams(steps=STEPS, ctr_off0=17, ctr_off1=tlm.FIELD_UNUSED,
                                    ctr_width=1, fb_off=22, fb_len=32, ctr_start=0)
            items.append(chain_item(k % nq, "sha256", slot, rng.randbytes(54), cp, 0))
        await self.run_seqs([HceSeqJobs(f"chains{q}", items=[it for it in items
                                                             if it.queue == q])
                             for q in range(nq)])
        await self.wait_until(lambda: env.driver.pending() == 0 and
                              all(it.expect is not None for it in items), 20_000)
        await self.wait_until(lambda: all(sw.doorbell_written_abs == sw.sq_tail_abs
                                          for sw in env.driver.qs.values()), 5_000)
        await env.driver.enable_engine(True)
        await self.wait_done()
        bad = [it for it in items if completed_status(env, it) != tlm.ST_OK]
        if bad:
            self.record_perf(f"chains_{CHAINS}x{STEPS}_sha256_eclk=none target<={LIMIT} "
                             f"{'INFO' if self.small else 'MISS'} ({len(bad)} of {CHAINS} "
                             f"chains did not complete OK)")
            sb.error(f"chain rate: {len(bad)} of {CHAINS} chains did not complete OK, no figure")
            return
        mon = self.lanemon
        runs = [mon.runs.get(it.tag) for it in items]
        if not all(runs) or any(r[-1]["end"] is None for r in runs):
            sb.error("chain rate: a chain has no run from dispatch to STATUS in the lane "
                     "monitor")
            return
        t0 = min(r[0]["start"] for r in runs)
        t1 = max(r[-1]["end"] for r in runs)
        fig = t1 - t0
        lanes = sorted({(r[-1]["core"], r[-1]["lane"]) for r in runs})
        met = fig <= LIMIT
        verdict = "PASS" if met else "MISS"
        if self.small:
            verdict = f"INFO ({verdict} against the Datacenter-RoT target)"
        per_step = fig * len(lanes) / (CHAINS * STEPS)
        self.record_perf(f"chains_{CHAINS}x{STEPS}_sha256_eclk={fig} target<={LIMIT} {verdict} "
                         f"lanes_used={len(lanes)} eclk_per_step_per_lane={per_step:.1f} "
                         f"(engine-side eclk from the first CHAIN dispatch to the last STATUS "
                         f"word)")
        if not met and not self.small:
            sb.error(f"16 SHA-256 chains of 15 steps: {fig} eclk > {LIMIT}: MISS")
