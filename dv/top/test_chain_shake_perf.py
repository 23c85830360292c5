"""test_chain_shake_perf: SHAKE256 chains from one cached midstate (printed against the target
of at most 32 eclk per step per core, with PASS or MISS, INFO: it does not decide the test).

The midstate (a SHAKE256 HASH part with first set and last clear over one 136-byte rate block)
is made first. Then, with the engine disabled, CHAIN jobs are placed on the queues (two per
core), all on that one context slot, and the engine is enabled. Each chain has 15 steps and a
54-byte template (a 22-byte address with a one-byte step counter at offset 17, then the 32
bytes fed back at offset 22), so every step is one rate block after the midstate; the last
step outputs 32 bytes. 20-cycle memory, no backpressure. Measured on the engine side by the
lane monitor, in eclk cycles: from the first CHAIN job's dispatch into a cluster to the last
chain's STATUS word entering the output FIFO, and per step per lane used (a Keccak job holds
its whole core, so one lane per core). Every output is checked against the model.

The figure shows what a pass start costs: a Keccak step restores the 25-lane midstate from the
context store, or reloads it from the core's midstate store (cluster and core pages)."""

import random

import pyuvm

import hce_tlm as tlm
from hce_chain_trace import HceChainTrace
from hce_cts_items import chain_item, chain_timeline, completed_status, midstate_item, \
    require_cts
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed

STEPS = 15
STEP_TARGET = 32  # eclk per step per core (chain sequencer page, Per-step budget)
MEM_LAT = 18   # 20 cycles handshake to handshake (see test_latency)


@pyuvm.test()
class test_chain_shake_perf(HceLaneBaseTest):
    SEED = 9911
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
        chains = 2 * self.cfg.num_cores
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=False)
        slot = 0
        mid = midstate_item(0, "shake256", slot, rng.randbytes(136))
        await self.run_seqs([HceSeqJobs("mid", items=[mid], rng=rng)])
        await wait_completed(env, mid)
        await env.driver.enable_engine(False)
        items = []
        for k in range(chains):
            cp = tlm.HceChainParams(steps=STEPS, ctr_off0=17, ctr_off1=tlm.FIELD_UNUSED,
                                    ctr_width=1, fb_off=22, fb_len=32, ctr_start=0)
            items.append(chain_item(k % nq, "shake256", slot, rng.randbytes(54), cp, 32))
        await self.run_seqs([HceSeqJobs(f"chains{q}", items=[it for it in items
                                                             if it.queue == q])
                             for q in range(nq)])
        await self.wait_until(lambda: env.driver.pending() == 0 and
                              all(it.expect is not None for it in items), 20_000)
        await self.wait_until(lambda: all(sw.doorbell_written_abs == sw.sq_tail_abs
                                          for sw in env.driver.qs.values()), 5_000)
        trace = HceChainTrace(env.dut, self.cfg)
        trace.start()
        await env.driver.enable_engine(True)
        await self.wait_done()
        trace.stop()
        name = f"chains_{chains}x{STEPS}_shake256_eclk"
        bad = [it for it in items if completed_status(env, it) != tlm.ST_OK]
        if bad:
            self.record_perf(f"{name}=none INFO ({len(bad)} of {chains} chains did not "
                             f"complete OK)")
            sb.error(f"SHAKE256 chains: {len(bad)} of {chains} did not complete OK, no figure")
            return
        runs = [self.lanemon.runs.get(it.tag) for it in items]
        if not all(runs) or any(r[-1]["end"] is None for r in runs):
            sb.error("SHAKE256 chains: a chain has no run from dispatch to STATUS in the lane "
                     "monitor")
            return
        t0 = min(r[0]["start"] for r in runs)
        t1 = max(r[-1]["end"] for r in runs)
        fig = t1 - t0
        lanes = sorted({(r[-1]["core"], r[-1]["lane"]) for r in runs})
        per_step = fig * len(lanes) / (chains * STEPS)
        verdict = f"target_per_step<={STEP_TARGET} {'PASS' if per_step <= STEP_TARGET else 'MISS'}"
        self.record_perf(f"{name}={fig} {verdict} INFO lanes_used={len(lanes)} "
                         f"eclk_per_step_per_lane={per_step:.1f} (engine-side eclk from the "
                         f"first CHAIN dispatch to the last STATUS word; one 136-byte rate "
                         f"block per step)")
        self.record_perf(f"{name}_timeline {chain_timeline(self.lanemon, [r[-1] for r in runs])}"
                         f" INFO")
        self.record_perf(f"{name}_head_trace {trace.by_order()} INFO")
