"""test_chain_perf_var: chain rates beside the chains target (INFO figures; the SHA-512 run is
printed against its target of at most 92 eclk per step per lane, with PASS or MISS, and does not
decide the test).

The workload of test_chain_perf (16 chains of 15 steps from one cached midstate of one prefix
block, placed with the engine disabled, two per queue on Datacenter-RoT, then the engine
enabled; 20-cycle memory, no backpressure) with another layout or algorithm per run:
  sha256_fb0     the 54-byte template with the 32 feedback bytes at byte 0 (the counter at byte
                 17 lies inside them: counter bytes win)
  sha256_fbend   a 55-byte template (the longest with its padding in one block) with the 32
                 feedback bytes at 23, ending at the last template byte
  sha512         SHA-512: an 86-byte template, counter at 17, 64 feedback bytes at 22
  shake256       SHAKE256: the 54-byte template, counter at 17, 32 feedback bytes at 22
Measured on the engine side by the lane monitor, in eclk cycles, from the first CHAIN job's
dispatch to the last chain's STATUS word. Every output is checked against the model, every
step against hashlib. Each figure is printed with INFO (no requirement names a target for
them); on Secure-boot the same runs with its two queues and one core."""

import random

import pyuvm

import hce_tlm as tlm
from hce_chain_trace import HceChainTrace
from hce_cts_items import chain_item, chain_timeline, completed_status, midstate_item, \
    require_cts
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed

CHAINS = 16
STEPS = 15
# Per-step targets of the direct feedback path (chain sequencer page, Per-step budget), eclk per
# step per lane used, Datacenter-RoT.
STEP_TARGET = {"sha512": 92}
MEM_LAT = 18   # 20 cycles handshake to handshake (see test_latency)

# name, algorithm, template length, counter offset, feedback offset, feedback length
RUNS = (
    ("sha256_fb0", "sha256", 54, 17, 0, 32),
    ("sha256_fbend", "sha256", 55, 17, 23, 32),
    ("sha512", "sha512", 86, 17, 22, 64),
    ("shake256", "shake256", 54, 17, 22, 32),
)


@pyuvm.test()
class test_chain_perf_var(HceLaneBaseTest):
    SEED = 9907
    MAX_CYCLES = 600_000

    async def main(self):
        env = self.env
        await require_cts(env, tlm.OP_CHAIN)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(MEM_LAT, MEM_LAT), wr=(MEM_LAT, MEM_LAT))
        mem.set_backpressure(0, 0, 0, 0, 0)
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=False)
        for slot, run in enumerate(RUNS):
            await self.one_run(rng, slot, *run)

    async def one_run(self, rng, slot, name, alg, tmpl_len, ctr_off, fb_off, fb_len):
        env = self.env
        nq = self.cfg.num_queues
        mid = midstate_item(0, alg, slot, rng.randbytes(tlm.BLOCK_BYTES[alg]))
        await self.run_seqs([HceSeqJobs(f"mid_{name}", items=[mid], rng=rng)])
        await wait_completed(env, mid)
        await env.driver.enable_engine(False)
        items = []
        for k in range(CHAINS):
            cp = tlm.HceChainParams(steps=STEPS, ctr_off0=ctr_off, ctr_off1=tlm.FIELD_UNUSED,
                                    ctr_width=1, fb_off=fb_off, fb_len=fb_len, ctr_start=0)
            items.append(chain_item(k % nq, alg, slot, rng.randbytes(tmpl_len), cp, 0))
        await self.run_seqs([HceSeqJobs(f"{name}_q{q}", items=[it for it in items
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
        bad = [it for it in items if completed_status(env, it) != tlm.ST_OK]
        if bad:
            self.record_perf(f"chains_{CHAINS}x{STEPS}_{name}_eclk=none INFO ({len(bad)} of "
                             f"{CHAINS} chains did not complete OK)")
            env.sb.error(f"{name}: {len(bad)} of {CHAINS} chains did not complete OK")
            return
        runs = [self.lanemon.runs.get(it.tag) for it in items]
        if not all(runs) or any(r[-1]["end"] is None for r in runs):
            env.sb.error(f"{name}: a chain has no run from dispatch to STATUS in the lane "
                         f"monitor")
            return
        t0 = min(r[0]["start"] for r in runs)
        t1 = max(r[-1]["end"] for r in runs)
        fig = t1 - t0
        lanes = sorted({(r[-1]["core"], r[-1]["lane"]) for r in runs})
        per_step = fig * len(lanes) / (CHAINS * STEPS)
        # Step loop of the paired SHA-224/256 chains: eclk between two consecutive CORE_BLOCK
        # handshakes with both lanes on one core inside the run (the budget's figure).
        gaps = []
        for core, log in self.lanemon.block_log.items():
            cyc = [cy for cy, m in log if m == 3 and t0 <= cy <= t1]
            gaps += [b - a for a, b in zip(cyc, cyc[1:])]
        loop = ""
        if gaps:
            gaps.sort()
            loop = (f" paired_block_to_block_eclk median={gaps[len(gaps) // 2]} "
                    f"min={gaps[0]} over {len(gaps)}")
        tgt = STEP_TARGET.get(name)
        verdict = "INFO"
        if tgt is not None:
            sb_note = " (against the Datacenter-RoT target)" if self.small else ""
            verdict = (f"target_per_step<={tgt} {'PASS' if per_step <= tgt else 'MISS'} "
                       f"INFO{sb_note}")
        self.record_perf(f"chains_{CHAINS}x{STEPS}_{name}_eclk={fig} {verdict} "
                         f"lanes_used={len(lanes)} eclk_per_step_per_lane={per_step:.1f}"
                         f"{loop} "
                         f"(template {tmpl_len} bytes, counter at {ctr_off}, {fb_len} "
                         f"feedback bytes at {fb_off}; engine-side eclk from the first CHAIN "
                         f"dispatch to the last STATUS word)")
        if len(lanes) <= self.cfg.num_cores:
            self.record_perf(f"chains_{CHAINS}x{STEPS}_{name}_timeline "
                             f"{chain_timeline(self.lanemon, [r[-1] for r in runs])} INFO")
        self.record_perf(f"chains_{CHAINS}x{STEPS}_{name}_head_trace {trace.by_order()} INFO")
