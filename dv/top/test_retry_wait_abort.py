"""test_retry_wait_abort: a parity-retried job aborted while the dispatcher holds it waiting for
a core (dispatcher page, Ends and parity retry, Pair hold).

The wait is made real with the dispatcher's own rules. Three long SHA-512 jobs hold three cores
and a SHA-256 job P0 lane 0 of the fourth; a SHA-512 job X (another queue) then waits for an
idle core. The target T, a long SHA-256 job on a third queue (HALT policy), pairs beside P0;
short SHA-256 jobs on P0's queue refill lane 0 after it. X waits with its order satisfied and no
core idle, so every SHA-256 placement on a pair target is counted, and after PAIR_BYPASS_MAX (8)
the pair targets are withheld. Then one state-bank parity flip is armed into T's lane: T ends
its attempt ST_RETRY and goes back to wait; no pair target is offered, and the core that T's
lane frees goes to the oldest eligible job, X, which entered the window before T. T now waits
for a core that the long jobs hold for thousands of cycles. Its queue is aborted then: T ends
ABORTED once (STATUS words ST_RETRY, then ST_ABORTED; no second attempt runs), the first
attempt's upset is one corrected state-bank count, its queue halts and runs a job after the
restart, and every other job completes with the model's digest.

Datacenter-RoT only: with two queues (Secure-boot) X, the refill jobs and T cannot be on queues
of their own, and a queue starts its jobs in SQ order, so the case cannot be set up there (the
test says so in its INFO line and checks nothing else)."""

import random

import pyuvm

import hce_tlm as tlm
from hce_lane_base_test import HceLaneBaseTest
from hce_lane_monitor import ST_RETRY
from hce_seq_bulk import make_item

PAIR_BYPASS_MAX = 8


@pyuvm.test()
class test_retry_wait_abort(HceLaneBaseTest):
    SEED = 6113
    MAX_CYCLES = 900_000
    STALL_CYCLES = 200_000

    async def main(self):
        env = self.env
        sb = env.sb
        if self.cfg.num_queues < 4 or self.cfg.num_cores < 1:
            self.record_perf(f"retry wait abort: not applicable with {self.cfg.num_queues} "
                             f"queues (four needed) INFO")
            return
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 20), wr=(4, 20))
        rng = random.Random(self.SEED)
        qt, qx, qp, ql = 0, 1, 2, 3
        await env.driver.setup_queue(qt, sq_log2=3, cq_log2=3, halt_policy=True)
        await env.driver.setup_queue(qx, sq_log2=3, cq_log2=3)
        await env.driver.setup_queue(qp, sq_log2=5, cq_log2=5)
        await env.driver.setup_queue(ql, sq_log2=3, cq_log2=3)
        await self.clear_counters()
        drv = env.driver
        ncores = self.cfg.num_cores
        longs = [make_item(rng, ql, "sha512", 48 * 1024) for _ in range(ncores - 1)]
        for it in longs:
            await drv.submit(it)
        p0 = make_item(rng, qp, "sha256", 1500)
        await drv.submit(p0)
        if not await self.wait_until(
                lambda: all(self.lanemon.where(it.tag) for it in longs + [p0]), 20_000, step=8):
            sb.error("the long jobs and P0 did not all start")
            return
        x = make_item(rng, qx, "sha512", 8 * 1024)
        await drv.submit(x)
        t = make_item(rng, qt, "sha256", 12 * 1024)
        await drv.submit(t)
        loc = await self.wait_running(t, limit=20_000)
        if loc is None:
            return
        p0_loc = self.lanemon.where(p0.tag)
        if self.lanemon.where(x.tag) is not None:
            sb.error("X runs before T's retry: the cores were not all busy")
            return
        if p0_loc is None or p0_loc[0] != loc[0]:
            sb.error(f"T runs on {loc}, not beside P0 ({p0_loc}): the pairing did not happen")
            return
        refills = [make_item(rng, qp, "sha256", rng.randint(40, 200))
                   for _ in range(PAIR_BYPASS_MAX + 2)]
        for it in refills:
            await drv.submit(it)
        # T's placement and seven refills are the eight counted pair placements.
        need = refills[:PAIR_BYPASS_MAX - 1]
        if not await self.wait_until(lambda: all(self.lanemon.runs.get(it.tag) for it in need),
                                     40_000, step=8):
            sb.error("the refill jobs did not run beside T")
            return
        if self.lanemon.where(t.tag) is None:
            sb.error("T ended before the pair targets were withheld (make it longer)")
            return
        core, lane = self.lanemon.where(t.tag)
        await self.inject(tlm.RAM_STATE_BANK, rng.randrange(16, 23),
                          rng.randrange(32) + 32 * lane, dbl=False, core=core)
        if await self.wait_fired("retry flip"):
            self.ras.count(tlm.RAM_STATE_BANK, corr=1)
        if not await self.wait_until(
                lambda: ST_RETRY in self.lanemon.status_by_tag.get(t.tag, []), 40_000, step=4):
            sb.error("T did not end its attempt ST_RETRY after the flip")
            return
        # X takes the freed core; T waits for a core.
        if not await self.wait_until(lambda: self.lanemon.where(x.tag) is not None, 10_000,
                                     step=4):
            sb.error("X was not placed on the core T's retry freed")
        await self.wait_until(lambda: False, 400, step=8)
        waiting = self.lanemon.where(t.tag) is None and not self.done(t)
        busy = [it for it in longs if self.lanemon.where(it.tag) is not None]
        if not waiting:
            sb.error("T was placed again at once: the case did not make it wait for a core")
        self.logger.info("T waits for a core: %s; long jobs still running: %d", waiting,
                         len(busy))
        env.model.expect_abort_or_ok(t.expect)
        await env.csr.qwrite(qt, tlm.QREG_CMD, 2)
        if not await self.wait_until(lambda: self.done(t), 60_000):
            sb.error("T did not complete after the abort")
        st = list(self.lanemon.status_by_tag.get(t.tag, []))
        runs = len(self.lanemon.runs.get(t.tag, []))
        if st != [ST_RETRY, tlm.ST_ABORTED]:
            sb.error(f"T: STATUS words {[hex(s) for s in st]}; ST_RETRY then ABORTED expected")
        if runs != 1:
            sb.error(f"T ran {runs} times; one attempt expected (the retry never ran)")
        await self.wait_halted(qt, "retry wait abort")
        await drv.restart_queue(qt)
        after = make_item(rng, qt, "sha256", 300)
        await drv.submit(after)
        await self.wait_done()
        await self.check_counters("retry wait abort")
        await self.drain_log("retry wait abort", 0)
        self.record_perf(f"retry wait abort: T waited for a core after its ST_RETRY while "
                         f"{len(busy)} long jobs ran, aborted there: STATUS words "
                         f"{[hex(s) for s in st]} INFO")
