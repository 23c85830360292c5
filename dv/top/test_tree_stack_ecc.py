"""test_tree_stack_ecc: node-stack SECDED injection (REG_INJECT with RAM_NODE_STACK and the core
field; unit interfaces, "Chain, tree, key and MAC channels": Cluster ports added, Engine
registers added; registers page, INJECT and CORR_CNT).

The injection flips the next word written into the armed core's node stack. Trees run one at a
time on an otherwise idle engine, so the job that runs while the injection fires is known: after
each job, INJECT.arm tells whether it fired (a tree owns its core, so the job ran on the armed
core). Every core is armed in turn until the flip fires.

1. One bit (CONTINUE queue): the job completes OK with the right root (the word is corrected in
   the read path) and CORR_CNT[RAM_NODE_STACK] counts at least one corrected event, no
   uncorrectable one; no error-log record.
2. Two bits (HALT queue): the job ends STACK_ECC with no output, its error-log record names
   RAM_NODE_STACK with the stack word address as address (= the record's detail: exactly 0,
   leaf 0's first word in slot 0, the first word the job writes), the uncorrectable count goes up by one, the queue halts (a job behind
   it stays in the SQ) and completes after the restart. Jobs before the firing one, and after
   it, complete OK.
Secure-boot: one core, the same steps."""

import random

import pyuvm

import hce_tlm as tlm
from hce_ctx_check import check_error_log
from hce_cts_items import (completed_status, midstate_item, random_tree, require_cts,
                           tree_item)
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed
from hce_timing import aclk_cycles


@pyuvm.test()
class test_tree_stack_ecc(HceLaneBaseTest):
    SEED = 6601
    MAX_CYCLES = 1_000_000
    STALL_CYCLES = 60_000

    async def main(self):
        env = self.env
        sb = env.sb
        await require_cts(env, tlm.OP_TREE)
        self.rng = rng = random.Random(self.SEED)
        self.hq, self.cq = 0, 1 % self.cfg.num_queues
        for q in range(self.cfg.num_queues):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, halt_policy=(q == self.hq))
        self.slot = {}
        for q in (self.hq, self.cq):
            self.slot[q] = q
            mid = midstate_item(q, "sha256", q, rng.randbytes(64), rng)
            await self.run_seqs([HceSeqJobs(f"mid{q}", items=[mid], rng=rng)])
            await wait_completed(env, mid)
        await self.clear_counters()

        # ---- 1. one bit: corrected and counted -----------------------------------------------
        victim = await self._fire(self.cq, dbl=False)
        if victim is not None:
            if completed_status(env, victim) != tlm.ST_OK:
                sb.error(f"single-bit: {victim} ended "
                         f"{tlm.STATUS_NAME.get(completed_status(env, victim))}, OK expected")
            corr, unc = await self.read_counter(tlm.RAM_NODE_STACK)
            if corr < 1 or unc:
                sb.error(f"single-bit: CORR_CNT[RAM_NODE_STACK] corrected {corr}, "
                         f"uncorrectable {unc}; at least one corrected and no uncorrectable "
                         f"event expected")
        if sb.error_completions:
            sb.error("single-bit: an error completion was written")
        await self.clear_counters()

        # ---- 2. two bits: STACK_ECC, record, HALT and restart --------------------------------
        victim = await self._fire(self.hq, dbl=True)
        if victim is None:
            await self.wait_done()
        else:
            if completed_status(env, victim) != tlm.ST_STACK_ECC:
                sb.error(f"double-bit: {victim} ended "
                         f"{tlm.STATUS_NAME.get(completed_status(env, victim))}, STACK_ECC "
                         f"expected")
            corr, unc = await self.read_counter(tlm.RAM_NODE_STACK)
            if unc != 1:
                sb.error(f"double-bit: CORR_CNT[RAM_NODE_STACK] uncorrectable {unc}, 1 "
                         f"expected")
            st = await env.csr.qread(self.hq, tlm.QREG_STATUS)
            if not st & 1:
                sb.error(f"q{self.hq} (HALT) not halted after STACK_ECC (STATUS 0x{st:08x})")
            behind = self._tree(self.hq, 5)
            await self.run_seqs([HceSeqJobs("behind", items=[behind], rng=rng)])
            await aclk_cycles(env.dut.aclk, 3000)
            if (self.hq, behind.sq_idx) not in sb.live:
                sb.error(f"q{self.hq}: a job submitted after the STACK_ECC halt completed "
                         f"before the restart")
            await env.driver.restart_queue(self.hq)
            await wait_completed(env, behind)
        await self.wait_done()
        errs = list(sb.error_completions)
        if [c.status for _, c in errs] != [tlm.ST_STACK_ECC]:
            sb.error(f"error completions {[tlm.STATUS_NAME.get(c.status) for _, c in errs]}, "
                     f"one STACK_ECC expected")
        words = self.cfg.tree_stack_entries * tlm.SPILL_ENTRY_BYTES // 8
        # The flip lands on the first word the job writes into the node stack: leaf 0's first
        # word, in slot 0 (the lowest free slot), word address 0.
        for _, c in errs:
            if c.status == tlm.ST_STACK_ECC and c.detail >= words:
                sb.error(f"STACK_ECC detail 0x{c.detail:04x} is no node-stack word address "
                         f"(the stack has {words} words)")
            elif c.status == tlm.ST_STACK_ECC and c.detail != 0:
                sb.error(f"STACK_ECC detail 0x{c.detail:04x}: the flipped word is leaf 0's "
                         f"first word at address 0")
        await check_error_log(env, errs, "node-stack double-bit")

    def _tree(self, q, n=None):
        rng = self.rng
        n = n or rng.choice((4, 9, 16, 23))
        template, tp = random_tree(rng, "sha256", n, 32)
        it = tree_item(self.env, q, "sha256", self.slot[q], template, rng.randbytes(n * 32), tp,
                       rng=rng)
        return it

    async def _fire(self, q, dbl):
        """Arm each core in turn and run trees one at a time until the flip fires; returns the
        job that ran while it fired (None, reported, when it never fires)."""
        env = self.env
        sb = env.sb
        a, b = self.rng.randrange(72), self.rng.randrange(72)
        while b == a:
            b = self.rng.randrange(72)
        for core in range(self.cfg.num_cores):
            await self.inject(tlm.RAM_NODE_STACK, a, b, dbl=dbl, core=core)
            for _ in range(2):
                it = self._tree(q)
                pending = [it]
                await self.run_seqs([HceSeqJobs("ecc_tree", items=pending, rng=self.rng)])
                while it.expect is None:
                    await aclk_cycles(env.dut.aclk, 1)
                tlm.allow_status(it.expect, tlm.ST_STACK_ECC)
                await wait_completed(env, it)
                v = await env.csr.read(tlm.REG_INJECT)
                if not v & tlm.INJ_ARM:
                    if not dbl and completed_status(env, it) != tlm.ST_OK:
                        sb.error(f"single-bit flip: {it} ended "
                                 f"{tlm.STATUS_NAME.get(completed_status(env, it))}")
                    return it
                if completed_status(env, it) != tlm.ST_OK:
                    sb.error(f"{it}: {tlm.STATUS_NAME.get(completed_status(env, it))} while the "
                             f"injection had not fired")
                    await env.csr.write(tlm.REG_INJECT, 0)
                    if (await env.csr.qread(q, tlm.QREG_STATUS)) & 1:
                        await env.driver.restart_queue(q)
                    return None
        sb.error(f"node-stack injection ({'double' if dbl else 'single'}) never fired on any "
                 f"core (INJECT 0x{v:08x})")
        await env.csr.write(tlm.REG_INJECT, 0)
        return None
