"""test_cts_ctx_reads: context-store reads of CHAIN and TREE jobs, and SECDED errors in a context
that holds a CHAIN or TREE midstate.

Reads per job: for SHA-256, SHA-512, SHA3-256 and SHAKE256 a midstate of one block is saved,
then a CHAIN job of 2..9 steps and a TREE job of 3..12 leaves run alone on that slot. The
context-store READ requests of every cluster are counted over each job on the engine-side
request ports (hce_midstate.HceCtxReadMonitor): exactly one restore per job (one metadata, two
count and 8 SHA-2 or 25 Keccak state READs: 11 or 28), whatever the number of passes; every
later pass starts from the core's midstate store (cluster page, Midstate check).

Injection into a midstate context: the save of a SHAKE256 midstate, then of a SHA-256 one,
takes a RAM_CTX injection (the next word written: its first state word). Single: each CHAIN
and TREE job that restores it corrects the word on the read and counts one corrected RAM_CTX
event (the jobs save nothing, so the flip stays in the slot; one event per job, not per pass),
with outputs checked against the model. Double: the first job that restores it ends CTX_ECC
(detail = slot, no output, one error-log record naming the context store, one uncorrectable
event), the slot is invalid (REG_CTX_VALID), and a later CHAIN job on the slot ends
CTX_INVALID. Outputs and statuses are predicted by the model (dv/model).

Kept midstate (cluster page, Kept midstate; dispatcher page, Residency): for SHA-512, SHA3-256
and SHAKE256 a second CHAIN job on the slot, alone on the idle engine, runs on the core of the
first (lane monitor) and reads nothing from the context store; a TREE job on the slot and then
a new save of the slot (a HASH part on it) each make the next CHAIN job restore again (one
restore). A one-bit RAM_MIDSTATE flip taken by the restore of a one-step SHAKE256 and then a
one-step SHA-512 CHAIN job (one step: no later pass reads the store) stays in the kept store:
the next CHAIN job on the slot finds it at its first pass, reloads the midstate from the context
store (one restore, CORR_CNT[RAM_MIDSTATE] + 1) and completes with the model's output; a
two-group flip kept the same way ends the next job ST_STATE_PARITY (one uncorrectable event, no
restore)."""

import random

import pyuvm

import hce_tlm as tlm
from hce_ctx_check import check_ctx_valid
from hce_cts_items import chain_item, midstate_item, random_chain, random_tree, require_cts, \
    tree_item
from hce_lane_base_test import HceLaneBaseTest
from hce_midstate import HceCtxReadMonitor, mid_detail

ALGS = ("sha256", "sha512", "sha3_256", "shake256")


@pyuvm.test()
class test_cts_ctx_reads(HceLaneBaseTest):
    SEED = 6117
    MAX_CYCLES = 600_000

    async def main(self):
        env = self.env
        await require_cts(env, tlm.OP_CHAIN)
        await require_cts(env, tlm.OP_TREE)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        mem.set_backpressure(0.05, 0.05, 0.05, 0.05, 0.05)
        self.rng = rng = random.Random(self.SEED)
        self.q = 0
        for q in range(self.cfg.num_queues):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4)
        await self.clear_counters()
        self.mon = HceCtxReadMonitor(env.dut, self.cfg)
        self.mon.start()
        self.err_first = 0
        self.slot = 0
        for alg in ALGS:
            slot = await self.make_midstate(alg)
            await self.run_counted(f"{alg} CHAIN", self.chain(alg, slot), 1, alg)
            await self.run_counted(f"{alg} TREE", self.tree(alg, slot), 1, alg)
        await self.flip_rows()
        await self.kept_rows()
        self.mon.stop()

    # -- jobs -----------------------------------------------------------------------------------
    async def make_midstate(self, alg, inject=None):
        """A midstate of one block on the next slot; with inject = double (bool) the save takes
        a RAM_CTX flip (reported to the model). Returns the slot."""
        env = self.env
        slot = self.slot % self.cfg.num_contexts
        self.slot += 1
        if inject is not None:
            await self.inject(tlm.RAM_CTX, self.rng.randrange(64), self.rng.randrange(64),
                              dbl=inject)
        mid = midstate_item(self.q, alg, slot, self.rng.randbytes(tlm.BLOCK_BYTES[alg]))
        await env.driver.submit(mid)
        if inject is not None and await self.wait_fired(f"{alg} midstate save"):
            # counted when a job reads the word, not by the save
            env.model.ctx.flip(slot, double=inject)
        await self.wait_done()
        return slot

    def chain(self, alg, slot, steps=None):
        template, cp, out_len = random_chain(self.rng, alg,
                                             steps=steps or self.rng.randint(2, 9))
        return chain_item(self.q, alg, slot, template, cp, out_len, rng=self.rng)

    def tree(self, alg, slot):
        node_len = min(32, tlm.DIGEST_BYTES[alg])
        leaves = self.rng.randint(3, 12)
        template, tp = random_tree(self.rng, alg, leaves, node_len)
        return tree_item(self.env, self.q, alg, slot, template,
                         self.rng.randbytes(leaves * node_len), tp, rng=self.rng)

    async def run_counted(self, what, item, restores, alg):
        """Run item alone; its context-store READs must be `restores` restores of 3 + state
        words each."""
        r0, n0 = self.mon.totals()
        await self.env.driver.submit(item)
        await self.wait_done()
        await self.settle_writes()
        r1, n1 = self.mon.totals()
        words = 3 + (8 if alg in tlm.SHA2_ALGS else 25)
        want = (restores, restores * words)
        got = (r1 - r0, n1 - n0)
        steps = getattr(item, "cts_params", None)
        self.record_perf(f"ctx_reads {what}: restores={got[0]} reads={got[1]} (want "
                         f"{want[0]} and {want[1]}; {steps}) INFO")
        if got != want:
            self.env.sb.error(f"{what}: {got[0]} restores and {got[1]} context-store READs, "
                              f"{want[0]} and {want[1]} expected ({steps})")

    # -- midstate kept on the core across CHAIN jobs ----------------------------------------
    def ran_on(self, item):
        runs = self.lanemon.runs.get(item.tag) or []
        return runs[-1]["core"] if runs else None

    async def kept_rows(self):
        env = self.env
        for alg in ("sha512", "sha3_256", "shake256"):
            slot = await self.make_midstate(alg)
            first = self.chain(alg, slot)
            await self.run_counted(f"{alg} CHAIN (restores)", first, 1, alg)
            second = self.chain(alg, slot)
            await self.run_counted(f"{alg} second CHAIN (midstate kept)", second, 0, alg)
            if self.ran_on(first) is None or self.ran_on(first) != self.ran_on(second):
                env.sb.error(f"{alg}: the second CHAIN job ran on core {self.ran_on(second)}, "
                             f"the midstate is kept on core {self.ran_on(first)}")
            await self.run_counted(f"{alg} TREE after it", self.tree(alg, slot), 1, alg)
            await self.run_counted(f"{alg} CHAIN after the TREE", self.chain(alg, slot), 1, alg)
            await self.run_counted(f"{alg} CHAIN kept again", self.chain(alg, slot), 0, alg)
            # a new save of the slot: the kept midstate is stale
            mid = midstate_item(self.q, alg, slot, self.rng.randbytes(tlm.BLOCK_BYTES[alg]))
            await env.driver.submit(mid)
            await self.wait_done()
            await self.run_counted(f"{alg} CHAIN after a new save", self.chain(alg, slot), 1,
                                   alg)
        await self.check_counters("kept midstate")
        for alg, dbl in (("shake256", False), ("sha512", False), ("shake256", True)):
            slot = await self.make_midstate(alg)
            word = self.rng.randrange(25 if alg == "shake256" else 8)
            core = 0  # an idle engine places a job that hits no record on core 0
            await self.inject(tlm.RAM_MIDSTATE, word, self.rng.randrange(64), dbl=dbl,
                              core=core)
            one = self.chain(alg, slot, steps=1)
            await env.driver.submit(one)
            fired = await self.wait_fired(f"{alg} flip into the kept midstate")
            await self.wait_done()
            if self.ran_on(one) != core:
                env.sb.error(f"{alg}: the one-step CHAIN job ran on core {self.ran_on(one)}, "
                             f"the injection was armed into core {core}")
                continue
            if not fired:
                continue
            nxt = self.chain(alg, slot)
            if dbl:
                self.ras.count(tlm.RAM_MIDSTATE, uncorr=1)
                await self.run_kept_double(alg, nxt, word)
            else:
                self.ras.count(tlm.RAM_MIDSTATE, corr=1)
                await self.run_counted(f"{alg} CHAIN on a kept midstate with a flip", nxt, 1,
                                       alg)
            await self.check_counters(f"{alg} flip in the kept midstate")

    async def run_kept_double(self, alg, item, word):
        env = self.env
        r0, n0 = self.mon.totals()
        await env.driver.submit(item)
        tlm.expect_poisoned(item.expect, tlm.ST_STATE_PARITY, mid_detail(0b11, word))
        await self.wait_done()
        await self.settle_writes()
        r1, _ = self.mon.totals()
        if r1 != r0:
            env.sb.error(f"{alg}: {r1 - r0} restores by a CHAIN job whose kept midstate has two "
                         f"groups in error, none expected")
        self.err_first = await self.drain_log(f"{alg} two groups in the kept midstate",
                                              self.err_first)

    # -- RAM_CTX flips in midstate contexts ----------------------------------------------------
    async def flip_rows(self):
        env = self.env
        for alg in ("shake256", "sha256"):
            slot = await self.make_midstate(alg, inject=False)
            for it in (self.chain(alg, slot), self.tree(alg, slot)):
                self.ras.count(tlm.RAM_CTX, corr=1)
                await self.run_counted(f"{alg} single flip in the midstate context",
                                       it, 1, alg)
            await self.check_counters(f"{alg} single flip in a midstate context")
        slot = await self.make_midstate("shake256", inject=True)
        target = self.chain("shake256", slot)
        self.ras.count(tlm.RAM_CTX, uncorr=1)
        await env.driver.submit(target)
        await self.wait_done()
        if target.expect is None or target.expect.status != tlm.ST_CTX_ECC:
            env.sb.error(f"double flip in a midstate context: the model predicted "
                         f"{None if target.expect is None else target.expect.status}, "
                         f"CTX_ECC expected")
        await check_ctx_valid(env, "double flip in a midstate context")
        await self.check_counters("double flip in a midstate context")
        self.err_first = await self.drain_log("double flip in a midstate context",
                                              self.err_first)
        await self.check_err_irq("double flip in a midstate context", expect_set=True)
        late = self.chain("shake256", slot, steps=3)
        await env.driver.submit(late)
        await self.wait_done()
        if late.expect is None or late.expect.status != tlm.ST_CTX_INVALID:
            env.sb.error("CHAIN job on the invalidated midstate slot not predicted CTX_INVALID")
        self.err_first = await self.drain_log("CHAIN job on the invalidated slot",
                                              self.err_first)
        await self.check_err_irq("CHAIN job on the invalidated slot", expect_set=True)
        # its restore issues the count and state READs before the metadata answer, so it may
        # read the flipped word of the invalidated slot again (one more uncorrectable event)
        w = await env.csr.read(tlm.REG_CORR_CNT_BASE + 4 * tlm.RAM_CTX)
        if (w >> 16) == self.ras.uncorr[tlm.RAM_CTX] + 1:
            self.ras.count(tlm.RAM_CTX, uncorr=1)
        await self.check_counters("after the double flip")
