"""test_tree_pair_ecc: node-stack SECDED on paired trees (REG_INJECT with RAM_NODE_STACK and
the core field; cts_tree page, "Node stack RAM and RAS", "Pairing").

The injection flips the next word written into the armed core's node stack.
1. Two bits armed before a paired SHA-256 tree of 16 leaves (HALT queue; every core armed in
   turn until it fires, one tree at a time on an idle engine): the first word written is leaf
   0's first word, in slot 0, read by lane 0's message builder for the first pass. The job
   ends STACK_ECC with the exact word address 0 as detail and in its error-log record; the
   queue halts and, after the restart, a job behind it completes.
2. Two bits armed in the middle of a paired tree of 300 leaves (CONTINUE queue, on the core
   the lane monitor shows it on, both lanes running nodes): the job ends STACK_ECC (every word
   written is read again by one of the two lanes' builders), one error-log record with the
   completion's detail, the word address below the stack's word count; both lanes end (the
   next paired tree on the queue completes with the right root).
3. One bit armed in the middle of a paired tree: corrected, the root right, CORR_CNT counts it.
The lane whose builder reads a flipped word is checked exactly in dv/unit/cts_tree
(test_tree_ecc: one word read by each lane)."""

import random

import pyuvm

import hce_tlm as tlm
from hce_ctx_check import check_error_log
from hce_cts_items import completed_status, midstate_item, random_tree, require_cts, tree_item
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed
from hce_timing import aclk_cycles


@pyuvm.test()
class test_tree_pair_ecc(HceLaneBaseTest):
    SEED = 9909
    MAX_CYCLES = 1_500_000
    STALL_CYCLES = 100_000

    async def main(self):
        env = self.env
        sb = env.sb
        await require_cts(env, tlm.OP_TREE)
        self.rng = rng = random.Random(self.SEED)
        self.hq, self.cq = 0, 1 % self.cfg.num_queues
        for q in range(self.cfg.num_queues):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, halt_policy=(q == self.hq))
        self.slot = {}
        for q in sorted({self.hq, self.cq}):
            self.slot[q] = q
            mid = midstate_item(q, "sha256", q, rng.randbytes(64), rng)
            await self.run_seqs([HceSeqJobs(f"mid{q}", items=[mid], rng=rng)])
            await wait_completed(env, mid)
        await self.clear_counters()
        errs = []

        # ---- 1. armed before the job: leaf 0, lane 0, word address 0 -------------------------
        victim = None
        for core in range(self.cfg.num_cores):
            await self.inject(tlm.RAM_NODE_STACK, 3, 40, dbl=True, core=core)
            it = self._tree(self.hq, 16)
            await self._run_one(it)
            v = await env.csr.read(tlm.REG_INJECT)
            if not v & tlm.INJ_ARM:
                victim = it
                break
            if completed_status(env, it) != tlm.ST_OK:
                sb.error(f"{it}: {tlm.STATUS_NAME.get(completed_status(env, it))} before the "
                         f"injection fired")
        if victim is None:
            sb.error("node-stack injection armed before a job never fired")
            await env.csr.write(tlm.REG_INJECT, 0)
        else:
            cpl = self._cpl(victim)
            if cpl is None or cpl.status != tlm.ST_STACK_ECC:
                sb.error(f"before: {victim} ended "
                         f"{tlm.STATUS_NAME.get(completed_status(env, victim))}, STACK_ECC "
                         f"expected")
            else:
                errs.append((victim.expect, cpl))
                if cpl.detail != 0:
                    sb.error(f"before: STACK_ECC detail 0x{cpl.detail:04x}, the flipped word "
                             f"is leaf 0's first word at address 0")
            st = await env.csr.qread(self.hq, tlm.QREG_STATUS)
            if not st & 1:
                sb.error(f"q{self.hq} (HALT) not halted after STACK_ECC (STATUS 0x{st:08x})")
            behind = self._tree(self.hq, 9)
            await self.run_seqs([HceSeqJobs("behind", items=[behind], rng=rng)])
            await aclk_cycles(env.dut.aclk, 2000)
            await env.driver.restart_queue(self.hq)
            await wait_completed(env, behind)
            if completed_status(env, behind) != tlm.ST_OK:
                sb.error(f"{behind} after the restart did not complete OK")

        # ---- 2. two bits in the middle of a paired tree ---------------------------------------
        big = self._tree(self.cq, 300 if not self.small else 120)
        fired = await self._arm_mid(big, dbl=True)
        await wait_completed(env, big)
        cpl = self._cpl(big)
        words = self.cfg.tree_stack_entries * tlm.SPILL_ENTRY_BYTES // 8
        if fired:
            if cpl is None or cpl.status != tlm.ST_STACK_ECC:
                sb.error(f"middle: {big} ended {tlm.STATUS_NAME.get(completed_status(env, big))}"
                         f", STACK_ECC expected")
            else:
                errs.append((big.expect, cpl))
                if cpl.detail >= words:
                    sb.error(f"middle: STACK_ECC detail 0x{cpl.detail:04x} is no node-stack "
                             f"word address ({words} words)")
        after = self._tree(self.cq, 40)
        await self._run_one(after)
        if completed_status(env, after) != tlm.ST_OK:
            sb.error(f"{after} after the killed paired tree did not complete OK")

        # ---- 3. one bit in the middle: corrected ----------------------------------------------
        await self.clear_counters()
        one = self._tree(self.cq, 100)
        fired = await self._arm_mid(one, dbl=False)
        await wait_completed(env, one)
        if completed_status(env, one) != tlm.ST_OK:
            sb.error(f"one bit: {one} ended {tlm.STATUS_NAME.get(completed_status(env, one))}")
        corr, unc = await self.read_counter(tlm.RAM_NODE_STACK)
        if fired and (corr < 1 or unc):
            sb.error(f"one bit: CORR_CNT[RAM_NODE_STACK] corrected {corr}, uncorrectable {unc}")
        await self.wait_done()
        got = [c.status for _, c in sb.error_completions]
        if got != [tlm.ST_STACK_ECC] * len(errs):
            sb.error(f"error completions {[tlm.STATUS_NAME.get(s) for s in got]}, "
                     f"{len(errs)} STACK_ECC expected")
        await check_error_log(env, list(sb.error_completions), "paired-tree STACK_ECC")

    def _tree(self, q, n):
        rng = self.rng
        template, tp = random_tree(rng, "sha256", n, 32)
        it = tree_item(self.env, q, "sha256", self.slot[q], template, rng.randbytes(n * 32), tp,
                       rng=rng)
        return it

    def _cpl(self, it):
        for e, c in self.env.sb.error_completions:
            if e is it.expect:
                return c
        return None

    async def _run_one(self, it):
        env = self.env
        await self.run_seqs([HceSeqJobs("ecc_tree", items=[it], rng=self.rng)])
        while it.expect is None:
            await aclk_cycles(env.dut.aclk, 1)
        tlm.allow_status(it.expect, tlm.ST_STACK_ECC)
        await wait_completed(env, it)

    async def _arm_mid(self, it, dbl):
        """Submit the tree, wait until it runs (lane monitor) and its nodes are under way, arm
        its core; True once the flip fired."""
        env = self.env
        await self.run_seqs([HceSeqJobs("mid_tree", items=[it], rng=self.rng)])
        while it.expect is None:
            await aclk_cycles(env.dut.aclk, 1)
        tlm.allow_status(it.expect, tlm.ST_STACK_ECC)
        where = None
        for _ in range(20000):
            where = self.lanemon.where(it.tag)
            if where is not None:
                break
            await aclk_cycles(env.dut.aclk, 4)
        if where is None:
            env.sb.error(f"{it}: never seen running in the lane monitor")
            return False
        await aclk_cycles(env.dut.aclk, 3000)
        await self.inject(tlm.RAM_NODE_STACK, 5, 61, dbl=dbl, core=where[0])
        if not await self.wait_fired(f"{it} middle"):
            env.sb.error(f"{it}: injection in the middle of the tree never fired")
            await env.csr.write(tlm.REG_INJECT, 0)
            return False
        return True
