"""test_queue_disable: software disables a busy queue (QREG_CTRL.enable cleared) while jobs of
mixed lengths of it run in the engine, wait in the prefetch buffer and sit in the SQ, and the
other queues run random traffic.

Rule (doc/registers.rst "Queue rules", doc/units/qm.rst "HALT, restart, abort, disable",
doc/units/wdma.rst): the queue stops fetching and launching; jobs that had left the queue
manager complete normally and their records are written at the CQ tail as usual; the others
never complete and nothing is written for them. Once the queue's STATUS shows no job in flight
its ring state is reset (SQ_HEAD reads 0, HALT clear) and the completion writer keeps its CQ
tail and phase (CQ_TAIL returns to 0, phase 1, when the queue is enabled again). The other
queues keep completing while it is disabled. Software then sets
SQ_TAIL and CQ_HEAD to 0 (rings cleared: the same rings once, fresh rings once) and enables
the queue again, and new jobs on it complete correctly.

To know which jobs had left, software freezes launches first (REG_CTRL engine enable cleared)
and waits until SQ_HEAD is stable; one disable is written without the freeze: the jobs before
the SQ head read just before it must complete, each later one may complete or not."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_seq_qctl import (HceSeqQctl, abs_pos, head_abs, item_done, stable_head,
                          wait_doorbells, wait_no_inflight, wait_until)
from hce_seq_random import HceSeqRandom
from hce_timing import aclk_cycles


@pyuvm.test()
class test_queue_disable(HceBaseTest):
    SEED = 707
    MAX_CYCLES = 700_000

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 60), wr=(4, 60))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        mem.reorder = True
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        qd = rng.randrange(nq)
        self.qd = qd
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4 if q == qd else 3,
                                         cq_log2=4 if q == qd else 3,
                                         irq_mode=rng.random() < 0.5)
        self.stats = {"completed_after_disable": 0, "dropped": 0}
        for k, (freeze, reuse) in enumerate(((True, True), (False, False), (True, False))):
            if self.small and k == 2:
                break
            await self.disable_round(k, freeze, reuse, rng)
        await self.wait_done()
        self.logger.info("disable rounds on q%d: %s", qd, self.stats)
        if not self.stats["completed_after_disable"]:
            env.sb.error("no job of the disabled queue was in flight at a disable: case not "
                         "exercised")

    def _bg(self, rng, tag):
        count = 2 if self.small else 3
        return [HceSeqRandom(f"bg{tag}_{q}", queue=q, count=count, max_len=3000, rng=rng)
                for q in range(self.cfg.num_queues) if q != self.qd]

    def _drop(self, exp):
        """The job never leaves: no record and no write may come for it."""
        env = self.env
        env.model.queues[exp.queue].outstanding.pop(exp.sq_idx, None)
        env.sb.live.pop((exp.queue, exp.sq_idx), None)
        self.stats["dropped"] += 1

    async def disable_round(self, k, freeze, reuse, rng):
        env = self.env
        drv = env.driver
        sb = env.sb
        qd = self.qd
        qm = env.model.queues[qd]
        sw = drv.qs[qd]
        what = f"disable round {k} ({'frozen' if freeze else 'no freeze'})"
        count = rng.randint(5, 8) if self.small else rng.randint(8, 13)
        seq = HceSeqQctl(f"dis{k}", queue=qd, count=count, rng=rng,
                         max_len=4096 if self.small else 8192)
        await self.run_seqs([seq] + self._bg(rng, f"{k}a"))
        items = seq.items
        if not await wait_doorbells(env, qd):
            sb.error(f"{what}: the jobs never reached the SQ")
            return
        limit = rng.randint(800, 4000)
        await wait_until(env, lambda: sum(item_done(env, it) for it in items) >= 1, limit)
        env.watchdog.paused = True
        if freeze:
            await drv.enable_engine(False)
            head = await stable_head(env, qd)
        else:
            head = await env.csr.qread(qd, tlm.QREG_SQ_HEAD)
        tail_abs = sw.doorbell_written_abs
        habs = head_abs(head, tail_abs, qm.sq_size)
        must = []       # left the queue manager before the disable: complete normally
        maybe = []      # no freeze: may have left between the SQ_HEAD read and the disable
        for exp in list(qm.outstanding.values()):
            if abs_pos(exp) < habs:
                must.append(exp)
            elif freeze:
                self._drop(exp)
            else:
                maybe.append(exp)
        await drv.enable_queue(qd, False)
        if freeze:
            await drv.enable_engine(True)
        self.logger.info("%s: disable with SQ head %d (pos %d), tail pos %d: %d in flight, %d "
                         "%s", what, head, habs, tail_abs, len(must),
                         len(maybe) if not freeze else tail_abs - habs,
                         "may still leave" if not freeze else "dropped")
        # the other queues keep completing while this one is disabled
        bg = self._bg(rng, f"{k}b")
        await self.run_seqs(bg)
        others = [it for s in bg for it in s.items]
        if not await wait_until(env, lambda: all(item_done(env, it) for it in others),
                                100_000):
            left = sum(not item_done(env, it) for it in others)
            sb.error(f"{what}: {left} jobs of the other queues did not complete while q{qd} "
                     f"was disabled (completions stopped)")
        done_must = await wait_until(
            env, lambda: all(qm.outstanding.get(e.sq_idx) is not e for e in must), 60_000)
        if not done_must:
            left = [e.sq_idx for e in must if qm.outstanding.get(e.sq_idx) is e]
            sb.error(f"{what}: jobs launched before the disable never completed (sq_idx {left})")
        self.stats["completed_after_disable"] += len(must)
        await wait_no_inflight(env, qd)
        await aclk_cycles(env.dut.aclk, 1000)   # the consumer pops the last records
        for exp in maybe:
            if qm.outstanding.get(exp.sq_idx) is exp:
                self._drop(exp)
            else:
                self.stats["completed_after_disable"] += 1
        # doc/registers.rst, queue rules: the ring state in the queue manager resets (SQ head
        # 0); the completion writer keeps CQ_TAIL and the phase while the queue is disabled, so
        # CQ_TAIL is where the last record went (software has taken every record by now).
        v = await env.csr.qread(qd, tlm.QREG_SQ_HEAD)
        if v:
            sb.error(f"{what}: SQ_HEAD reads {v} on the disabled queue with no job in flight; "
                     f"0 expected (ring state reset)")
        v = await env.csr.qread(qd, tlm.QREG_CQ_TAIL)
        exp_tail = qm.cq_head_abs % qm.cq_size
        if v != exp_tail:
            sb.error(f"{what}: CQ_TAIL reads {v} on the disabled queue with no job in flight; "
                     f"{exp_tail} expected (kept while disabled)")
        st = await env.csr.qread(qd, tlm.QREG_STATUS)
        if st & 1:
            sb.error(f"{what}: QREG_STATUS 0x{st:08x}: HALT not cleared by the disable")
        left = [e for e in qm.outstanding.values()]
        if left:
            sb.error(f"{what}: {len(left)} expectations of q{qd} left after the drain")
            for e in left:
                self._drop(e)
        env.watchdog.paused = False
        # software resets the indices and enables the queue again
        await drv.setup_queue(qd, sq_log2=4, cq_log2=4, irq_mode=rng.random() < 0.5,
                              reuse_rings=reuse)
        again = HceSeqQctl(f"again{k}", queue=qd, count=4, rng=rng, max_len=3000)
        await self.run_seqs([again])
        if not await wait_until(env, lambda: all(item_done(env, it) for it in again.items),
                                80_000):
            sb.error(f"{what}: jobs after re-enabling q{qd} did not complete")
        await self.wait_done()
