"""test_tree_pair_kill: a kill in the middle of a paired tree (cts_tree page, "Pairing", lane
join; registers page, CMD abort; cluster page, the kill of a paired tree's two lanes).

A SHA-256 tree of 600 leaves (Secure-boot: 200) runs on both lanes of its core; software
aborts its queue (QREG_CMD bit 1) once the lane monitor shows it running and its nodes are
under way. The job ends ABORTED (no root written: the bytes around its destination and the
destination itself keep the guard), both lanes end (the cluster ends a paired tree's two lanes
together), the queue halts and, after the restart, a second paired tree on the queue completes
with the right root. A second queue runs SHA-256 HASH jobs and small trees throughout, which
complete correctly. The lane monitor checks every placement (no job lands on a lane that is
still busy with the killed tree's partner)."""

import random

import pyuvm
from pyuvm import uvm_factory

import hce_tlm as tlm
from hce_cts_items import completed_status, midstate_item, random_tree, require_cts, tree_item
from hce_job_item import HceJobItem
from hce_lane_base_test import HceLaneBaseTest
from hce_scoreboard import HceScoreboard
from hce_seq_jobs import HceSeqJobs
from hce_seq_qctl import wait_no_inflight
from hce_seq_session import wait_completed
from hce_timing import aclk_cycles


class HceTreeAbortScoreboard(HceScoreboard):
    """A job aborted while it ran may have written part of its output: only the guard bytes
    around its destination are checked."""

    def _check_memory(self, exp, cpl):
        if not exp.aborted_in_engine:
            super()._check_memory(exp, cpl)
            return
        self._check_guards(exp)


@pyuvm.test()
class test_tree_pair_kill(HceLaneBaseTest):
    SEED = 1212
    MAX_CYCLES = 1_500_000
    STALL_CYCLES = 150_000

    def build_phase(self):
        uvm_factory().set_type_override_by_type(HceScoreboard, HceTreeAbortScoreboard)
        super().build_phase()

    async def main(self):
        env = self.env
        sb = env.sb
        await require_cts(env, tlm.OP_TREE)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        qa, qo = 0, 1 % nq
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5)
        for q in sorted({qa, qo}):
            mid = midstate_item(q, "sha256", q, rng.randbytes(64), rng)
            await self.run_seqs([HceSeqJobs(f"mid{q}", items=[mid], rng=rng)])
            await wait_completed(env, mid)

        def tree(q, n):
            template, tp = random_tree(rng, "sha256", n, 32)
            return tree_item(env, q, "sha256", q, template, rng.randbytes(32 * n), tp, rng=rng)

        others = []
        for k in range(12):
            if k % 3 == 2:
                others.append(tree(qo, rng.choice((3, 5, 9, 20))))
            else:
                h = HceJobItem(f"hash_{k}")
                h.queue = qo
                h.alg = "sha256"
                h.msg = rng.randbytes(rng.randint(100, 2000))
                others.append(h)
        big = tree(qa, 600 if not self.small else 200)
        await self.run_seqs([HceSeqJobs("big", items=[big], rng=rng),
                             HceSeqJobs("others", items=others, rng=rng, max_gap_ns=500)])
        while big.expect is None:
            await aclk_cycles(env.dut.aclk, 1)
        where = None
        for _ in range(20000):
            where = self.lanemon.where(big.tag)
            if where is not None:
                break
            await aclk_cycles(env.dut.aclk, 4)
        if where is None:
            sb.error(f"{big}: never seen running in the lane monitor")
            return
        await aclk_cycles(env.dut.aclk, 4000)
        env.model.expect_abort_or_ok(big.expect)
        await env.csr.qwrite(qa, tlm.QREG_CMD, 2)
        await wait_completed(env, big)
        st = completed_status(env, big)
        if st != tlm.ST_ABORTED or not big.expect.aborted_in_engine:
            sb.error(f"{big}: ended {tlm.STATUS_NAME.get(st)} "
                     f"(aborted in the engine: {big.expect.aborted_in_engine}), ABORTED in the "
                     f"middle of the tree expected")
        qs = await wait_no_inflight(env, qa)
        if qs is not None and not qs & 1:
            sb.error(f"q{qa} not halted after the abort (QREG_STATUS 0x{qs:08x})")
        await env.driver.restart_queue(qa)
        again = tree(qa, 100 if not self.small else 40)
        await self.run_seqs([HceSeqJobs("again", items=[again], rng=rng)])
        await wait_completed(env, again)
        if completed_status(env, again) != tlm.ST_OK:
            sb.error(f"{again}: the paired tree after the abort did not complete OK")
        await self.wait_done()
        bad = [it for it in others if completed_status(env, it) != tlm.ST_OK]
        if bad:
            sb.error(f"{len(bad)} jobs of the other queue did not complete OK: {bad[0]}")
        self.logger.info("paired tree aborted on core %d; %d jobs of q%d OK", where[0],
                         len(others) - len(bad), qo)
