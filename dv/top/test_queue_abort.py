"""test_queue_abort: software aborts one busy queue (QREG_CMD bit 1) while the other queues run
random traffic, at several points: before any of its jobs launched, and with jobs of mixed
lengths running in the engine, prefetched and still in the SQ.

Rule (doc/registers.rst CMD, doc/units/qm.rst "HALT, restart, abort, disable", the
dispatcher's and the cluster's abort): every descriptor from the SQ head up to the tail seen at
the abort completes ABORTED (detail 0, no output, the CQ interrupt raised, the descriptor's
tag); a job that had left the queue manager before the abort ends ABORTED (it may have written
part of its output inside its destination) or completes normally if its STATUS word was
already on its way. To know which jobs had left, software freezes launches first (REG_CTRL
engine enable cleared: no queue launches; the abort runs regardless) and waits until SQ_HEAD
is stable; one abort is written without the freeze, where each job may end either way. When
the abort is done the queue is halted; a descriptor submitted after the abort does not run
while halted; after a restart (once no job is in flight) it completes. Every non-OK record
leaves one error-log record, read once the engine has taken the BRESP of every completion
record (a job's error record is written at its record's BRESP, which comes after software may
have taken the record). The other queues finish correctly throughout."""

import random

import pyuvm
from pyuvm import uvm_factory

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_scoreboard import HceScoreboard
from hce_seq_jobs import HceSeqJobs
from hce_seq_qctl import (HceSeqQctl, abs_pos, drain_error_log, head_abs, item_done,
                          mixed_item, stable_head, wait_doorbells, wait_no_inflight,
                          wait_until)
from hce_seq_random import HceSeqRandom
from hce_timing import aclk_cycles


class HceAbortScoreboard(HceScoreboard):
    """A job aborted while it ran may have written part of its output: only the guard bytes
    around its destination are checked."""

    def _check_memory(self, exp, cpl):
        if not exp.aborted_in_engine:
            super()._check_memory(exp, cpl)
            return
        self._check_guards(exp)


@pyuvm.test()
class test_queue_abort(HceBaseTest):
    SEED = 606
    MAX_CYCLES = 700_000

    def build_phase(self):
        uvm_factory().set_type_override_by_type(HceScoreboard, HceAbortScoreboard)
        super().build_phase()

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 60), wr=(4, 60))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        mem.reorder = True
        # the error log is drained only after the BRESP of every record (drain_error_log)
        mem.start_b_tracking()
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        qa = rng.randrange(nq)
        self.qa = qa
        for q in range(nq):
            if q == qa:
                await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=True)
            else:
                await env.driver.setup_queue(q, sq_log2=3, cq_log2=3,
                                             irq_mode=rng.random() < 0.5)
        self.stats = {"aborted_direct": 0, "aborted_in_engine": 0, "ok_after_abort": 0}
        self.err_first = 0
        rounds = [("before launch", True), ("running", True), ("running", True),
                  ("no freeze", False)]
        if self.small:
            rounds = rounds[:2] + rounds[3:]
        for k, (name, freeze) in enumerate(rounds):
            await self.abort_round(k, name, freeze, rng)
        await self.wait_done()
        self.logger.info("abort rounds on q%d: %s", qa, self.stats)
        if not self.stats["aborted_direct"]:
            env.sb.error("no descriptor completed ABORTED without running: abort not exercised")
        if not self.stats["aborted_in_engine"] + self.stats["ok_after_abort"]:
            env.sb.error("no job was running in the engine at an abort: case not exercised")

    def _bg(self, rng, k):
        nq = self.cfg.num_queues
        count = 2 if self.small else 3
        return [HceSeqRandom(f"bg{k}_{q}", queue=q, count=count, max_len=3000, rng=rng)
                for q in range(nq) if q != self.qa]

    async def abort_round(self, k, name, freeze, rng):
        env = self.env
        drv = env.driver
        sb = env.sb
        qa = self.qa
        qm = env.model.queues[qa]
        sw = drv.qs[qa]
        what = f"abort round {k} ({name})"
        count = rng.randint(5, 8) if self.small else rng.randint(8, 13)
        seq = HceSeqQctl(f"abort{k}", queue=qa, count=count, rng=rng,
                         max_len=4096 if self.small else 8192)
        if name == "before launch":
            # nothing of the queue may launch: every descriptor ends ABORTED without running
            await drv.enable_engine(False)
            await self.run_seqs([seq])
        else:
            await self.run_seqs([seq] + self._bg(rng, k))
        items = seq.items
        if not await wait_doorbells(env, qa):
            sb.error(f"{what}: the jobs never reached the SQ")
            return
        if name == "before launch":
            await aclk_cycles(env.dut.aclk, 400)   # prefetch reads return
        else:
            # abort while some jobs are done, some run and some wait
            limit = rng.randint(800, 4000)
            await wait_until(env, lambda: sum(item_done(env, it) for it in items) >= 1,
                             limit)
        env.watchdog.paused = True
        if freeze and name != "before launch":
            await drv.enable_engine(False)
        tail_abs = sw.doorbell_written_abs
        first_abs = abs_pos(items[0].expect)
        if freeze:
            head = await stable_head(env, qa)
        else:
            head = await env.csr.qread(qa, tlm.QREG_SQ_HEAD)
        habs = head_abs(head, tail_abs, qm.sq_size)
        if name == "before launch" and habs != first_abs:
            sb.error(f"{what}: SQ_HEAD {head} with the engine disabled; {first_abs % qm.sq_size}"
                     f" expected (a job left while no queue may launch)")
        # expectations before the abort write: its records may come back at once
        direct = []
        ran = []
        for exp in list(qm.outstanding.values()):
            if freeze and abs_pos(exp) >= habs:
                env.model.expect_aborted(exp)
                direct.append(exp)
            else:
                env.model.expect_abort_or_ok(exp)
                ran.append(exp)
        await env.csr.qwrite(qa, tlm.QREG_CMD, 2)
        if freeze:
            await drv.enable_engine(True)
        self.logger.info("%s: abort with SQ head %d (pos %d), tail pos %d: %d must end ABORTED, "
                         "%d launched before it", what, head, habs, tail_abs, len(direct),
                         len(ran))
        if not await wait_until(env, lambda: all(item_done(env, it) for it in items), 80_000):
            left = [it.sq_idx for it in items if not item_done(env, it)]
            sb.error(f"{what}: jobs of the aborted queue never completed (sq_idx {left})")
            env.watchdog.paused = False
            return
        for exp in direct + ran:
            if exp.aborted_in_engine:
                self.stats["aborted_in_engine"] += 1
            elif exp.status == tlm.ST_ABORTED:
                self.stats["aborted_direct"] += 1
            else:
                self.stats["ok_after_abort"] += 1
        st = await wait_no_inflight(env, qa)
        if st is not None and not st & 1:
            sb.error(f"{what}: q{qa} not halted after the abort completed every job "
                     f"(QREG_STATUS 0x{st:08x})")
        h = await env.csr.qread(qa, tlm.QREG_SQ_HEAD)
        if h != tail_abs % qm.sq_size:
            sb.error(f"{what}: SQ_HEAD {h} after the abort; {tail_abs % qm.sq_size} expected "
                     f"(every descriptor up to the tail left)")
        # a descriptor submitted after the abort waits while the queue is halted
        late = [mixed_item(rng, qa, 600) for _ in range(2)]
        await self.run_seqs([HceSeqJobs(f"late{k}", items=late, rng=rng)])
        await wait_doorbells(env, qa)
        await aclk_cycles(env.dut.aclk, 2000)
        moved = [it.sq_idx for it in late if item_done(env, it)]
        if moved:
            sb.error(f"{what}: descriptors submitted after the abort completed while the queue "
                     f"was halted (sq_idx {moved})")
        st = await env.csr.qread(qa, tlm.QREG_STATUS)
        if not st & 1:
            sb.error(f"{what}: q{qa} left HALT without a restart (QREG_STATUS 0x{st:08x})")
        env.watchdog.paused = False
        await drv.restart_queue(qa)
        if not await wait_until(env, lambda: all(item_done(env, it) for it in late), 60_000):
            sb.error(f"{what}: jobs submitted after the abort did not complete after the "
                     f"restart")
        st = await env.csr.qread(qa, tlm.QREG_STATUS)
        if st & 1:
            sb.error(f"{what}: q{qa} still halted after the restart (QREG_STATUS 0x{st:08x})")
        await self.wait_done()
        self.err_first = await drain_error_log(env, self.err_first, what)
