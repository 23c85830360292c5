"""test_ctx_dual_lane: interleaved SHA-256 sessions on the cores' two lanes, where every part
restores its context and saves it again. 4 * NUM_CORES + 2 sessions on as many context slots
(more sessions than core-lanes, so a lane's context is never the next part's) submit their
parts at once, each session's parts in order (FIRST, four updates of 128 to 190 bytes, LAST),
so the dispatcher pairs SHA-256 parts on both lanes of a core while the other lane saves or
restores. Figure (INFO, also `make perf`): eclk from the first doorbell to the last record per
part and per core, with the lane-occupancy monitor's pairing rate; while one lane's context
moves, the other lane's core commands should not wait. Every digest is checked."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_ctx_check import check_ctx_valid, require_sessions
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_session import HceSeqSession, HceSessionPart


@pyuvm.test()
class test_ctx_dual_lane(HceLaneBaseTest):
    SEED = 2901
    MAX_CYCLES = 600_000

    async def main(self):
        env = self.env
        await require_sessions(env)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(10, 10), wr=(10, 10))
        mem.set_backpressure(0, 0, 0, 0, 0)
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5)
        ncores = self.cfg.num_cores
        nsess = min(4 * ncores + 2, self.cfg.num_contexts)
        seqs = []
        for s in range(nsess):
            q = s % nq
            parts = [HceSessionPart(q, tlm.FLAG_FIRST, rng.randbytes(128))]
            parts += [HceSessionPart(q, 0, rng.randbytes(rng.randrange(128, 191)))
                      for _ in range(4)]
            parts.append(HceSessionPart(q, tlm.FLAG_LAST, rng.randbytes(rng.randrange(1, 60))))
            seqs.append(HceSeqSession(f"dl{s}", env=env, alg="sha256", slot=s, parts=parts,
                                      rng=random.Random(rng.randrange(1 << 30))))
        cycles = [0]

        async def count():
            while True:
                await RisingEdge(env.dut.eclk)
                cycles[0] += 1
        counter = cocotb.start_soon(count())
        await self.run_seqs(seqs)
        await self.wait_done()
        counter.cancel()
        nparts = sum(len(s.items) for s in seqs)
        ok = env.sb.status_count.get("OK", 0)
        if ok != nparts:
            env.sb.error(f"{ok} OK completions for {nparts} session parts")
        t = cycles[0]
        self.record_perf(f"ctx_dual_lane: {nsess} SHA-256 sessions, {nparts} parts on "
                         f"{ncores} core(s) in {t} eclk: {t / nparts:.1f} eclk per part, "
                         f"{t * ncores / nparts:.1f} eclk per part per core INFO")
        await check_ctx_valid(env, "after the sessions")
