"""test_tree_dual: two TREE jobs on one core at once, one per lane (cts_tree page, "Two jobs on
one core"; dispatcher page, TREE jobs). Runs on the build with two tree contexts per core
(make TREE_JOBS=2; not a shipped configuration) and fails on any other build.

Two queues, each with its own cached SHA-256 midstate; small SHA-256 trees (1 to 7 leaves,
below TREE_PAIR_LEAVES, so each runs on one lane and a second tree may take the other lane)
of node lengths 16 to 32 with random templates, offsets and one- or two-block nodes:
1. pairs: rounds of one tree per queue, one of the two at the on-chip limit 2 (it spills
   whenever its leaf count needs 3 live entries), SHA-256 HASH jobs between them; every root
   against the model, and at least a few rounds seen with both trees running on one core at
   once (the lane monitor checks every placement against the dispatcher's rule);
2. kill: a queue abort of one tree while the tree of the other queue runs beside it on the
   same core: the aborted one ends ABORTED or OK, the other one OK, both queues go on;
3. STACK_ECC: a two-bit node-stack injection armed while both trees run (after a random
   delay), repeated until each half has been hit: one job ends STACK_ECC, its word address in
   the half of the node stack of the lane it ran on (bank 1, word 256 and up, for lane 1), the
   other tree's root right.
Secure-boot has one core, so two trees running at once share it."""

import random

import pyuvm
from pyuvm import uvm_factory

import hce_tlm as tlm
from hce_cts_items import completed_status, midstate_item, random_tree, require_cts, tree_item
from hce_job_item import HceJobItem
from hce_lane_base_test import HceLaneBaseTest
from hce_lane_entry import TREE_JOBS
from hce_scoreboard import HceScoreboard
from hce_seq_jobs import HceSeqJobs
from hce_seq_qctl import wait_no_inflight
from hce_seq_session import wait_completed
from hce_timing import aclk_cycles
from test_tree_pair_kill import HceTreeAbortScoreboard

BANK_WORDS = 256  # words of one half of the 64-entry node stack (32 entries of 8 words)


@pyuvm.test()
class test_tree_dual(HceLaneBaseTest):
    SEED = 4242
    MAX_CYCLES = 2_000_000
    STALL_CYCLES = 150_000

    def build_phase(self):
        uvm_factory().set_type_override_by_type(HceScoreboard, HceTreeAbortScoreboard)
        super().build_phase()

    async def main(self):
        env = self.env
        sb = env.sb
        if TREE_JOBS != 2:
            sb.error("test_tree_dual needs the build with two tree contexts per core "
                     "(make TREE_JOBS=2)")
            return
        await require_cts(env, tlm.OP_TREE)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        self.rng = rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        self.qs = (0, 1 % nq)
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5)
        for q in sorted(set(self.qs)):
            mid = midstate_item(q, "sha256", q, rng.randbytes(64), rng)
            await self.run_seqs([HceSeqJobs(f"mid{q}", items=[mid], rng=rng)])
            await wait_completed(env, mid)

        # ---- 1. pairs ------------------------------------------------------------------------
        together = 0
        rounds = 10 if self.small else 16
        for r in range(rounds):
            spill = r % 2
            a = self._tree(self.qs[0], rng.randint(1, 7), limit=2 if spill == 0 else 0)
            b = self._tree(self.qs[1], rng.randint(1, 7), limit=2 if spill == 1 else 0)
            extra = []
            if rng.random() < 0.5:
                h = HceJobItem(f"hash_{r}")
                h.queue = self.qs[rng.randint(0, 1)]
                h.alg = "sha256"
                h.msg = rng.randbytes(rng.randint(0, 500))
                extra.append(h)
            await self.run_seqs([HceSeqJobs(f"a{r}", items=[a], rng=rng),
                                 HceSeqJobs(f"b{r}", items=[b] + extra, rng=rng)])
            if await self._both_running(a, b):
                together += 1
            for it in (a, b):
                await wait_completed(env, it)
                if completed_status(env, it) != tlm.ST_OK:
                    sb.error(f"pairs: {it} ended {tlm.STATUS_NAME.get(completed_status(env, it))}")
        self.logger.info("pairs: %d of %d rounds seen with both trees on one core at once",
                         together, rounds)
        if together < 2:
            sb.error(f"pairs: only {together} of {rounds} rounds ran two trees at once")

        # ---- 2. kill of one beside the other --------------------------------------------------
        aborted = 0
        for r in range(3):
            qa, qo = self.qs[r % 2], self.qs[1 - r % 2]
            victim = self._tree(qa, 7, limit=2, node_len=32, two_blocks=True)
            other = self._tree(qo, 7, limit=0, node_len=32, two_blocks=True)
            await self.run_seqs([HceSeqJobs(f"victim{r}", items=[victim], rng=rng),
                                 HceSeqJobs(f"other{r}", items=[other], rng=rng)])
            while victim.expect is None or other.expect is None:
                await aclk_cycles(env.dut.aclk, 1)
            env.model.expect_abort_or_ok(victim.expect)
            both = await self._both_running(victim, other)
            await env.csr.qwrite(qa, tlm.QREG_CMD, 2)
            await wait_completed(env, victim)
            await wait_completed(env, other)
            st = completed_status(env, victim)
            if st == tlm.ST_ABORTED and both:
                aborted += 1
            elif st not in (tlm.ST_ABORTED, tlm.ST_OK):
                sb.error(f"kill: {victim} ended {tlm.STATUS_NAME.get(st)}")
            if completed_status(env, other) != tlm.ST_OK:
                sb.error(f"kill: {other} beside the aborted tree ended "
                         f"{tlm.STATUS_NAME.get(completed_status(env, other))}")
            await wait_no_inflight(env, qa)
            await env.driver.restart_queue(qa)
        self.logger.info("kill: %d of 3 trees aborted while the other tree ran beside them",
                         aborted)
        if not aborted:
            sb.error("kill: no tree was aborted while another one ran beside it")

        # ---- 3. STACK_ECC in one job's half --------------------------------------------------
        hits = {}
        for r in range(10):
            a = self._tree(self.qs[0], 7, node_len=32, two_blocks=True)
            b = self._tree(self.qs[1], 7, node_len=32, two_blocks=True)
            await self.run_seqs([HceSeqJobs(f"ecc_a{r}", items=[a], rng=rng),
                                 HceSeqJobs(f"ecc_b{r}", items=[b], rng=rng)])
            while a.expect is None or b.expect is None:
                await aclk_cycles(env.dut.aclk, 1)
            tlm.allow_status(a.expect, tlm.ST_STACK_ECC)
            tlm.allow_status(b.expect, tlm.ST_STACK_ECC)
            where = {}
            if not await self._both_running(a, b, where):
                for it in (a, b):
                    await wait_completed(env, it)
                continue
            # A random delay: the next word written goes to either half.
            await aclk_cycles(env.dut.aclk, rng.randint(0, 120))
            await self.inject(tlm.RAM_NODE_STACK, 7, 33, dbl=True, core=where[a.tag][0])
            fired = await self.wait_fired("node stack beside a second tree")
            for it in (a, b):
                await wait_completed(env, it)
            if not fired:
                break
            sts = {it.tag: completed_status(env, it) for it in (a, b)}
            bad = [it for it in (a, b) if sts[it.tag] == tlm.ST_STACK_ECC]
            good = [it for it in (a, b) if sts[it.tag] == tlm.ST_OK]
            if len(bad) != 1 or len(good) != 1:
                sb.error(f"STACK_ECC: statuses {[tlm.STATUS_NAME.get(s) for s in sts.values()]}"
                         f", one STACK_ECC and one OK expected")
                break
            cpl = None
            for e, c in sb.error_completions:
                if e is bad[0].expect:
                    cpl = c
            lane = where[bad[0].tag][1]
            if cpl is None or (cpl.detail >= BANK_WORDS) != (lane == 1) or \
                    cpl.detail >= 2 * BANK_WORDS:
                sb.error(f"STACK_ECC: {bad[0]} ran on lane {lane}, detail "
                         f"{None if cpl is None else hex(cpl.detail)} is not in that lane's "
                         f"half of the node stack")
            hits.setdefault(lane, cpl.detail if cpl is not None else None)
            self.logger.info("STACK_ECC round %d: %s on lane %d, word %s; the other tree "
                             "completed", r, bad[0], lane,
                             None if cpl is None else hex(cpl.detail))
            if len(hits) == 2:
                break
        if sorted(hits) != [0, 1]:
            sb.error(f"STACK_ECC: the injection hit the trees of lanes {sorted(hits)} only, both "
                     f"halves expected")
        await self.wait_done()

    def _tree(self, q, n, limit=0, node_len=None, two_blocks=None):
        rng = self.rng
        alg = "sha256"  # the queue's cached midstate is a SHA-256 one
        nl = node_len or rng.choice((16, 24, 32))
        template, tp = random_tree(rng, alg, n, nl)
        if two_blocks:
            template = template + rng.randbytes(max(0, 65 - len(template)))
        tp.stack_limit = limit
        return tree_item(self.env, q, alg, q, template, rng.randbytes(n * nl), tp, rng=rng)

    async def _both_running(self, a, b, where=None, limit=40_000) -> bool:
        """True once the lane monitor shows both items running on one core, on two lanes."""
        step = 4
        for _ in range(limit // step):
            if a.expect is not None and b.expect is not None:
                wa = self.lanemon.where(a.tag)
                wb = self.lanemon.where(b.tag)
                if wa is not None and wb is not None and wa[0] == wb[0] and wa[1] != wb[1]:
                    if where is not None:
                        where[a.tag] = wa
                        where[b.tag] = wb
                    return True
                if self.done(a) or self.done(b):
                    return False
            await aclk_cycles(self.env.dut.aclk, step)
        return False
