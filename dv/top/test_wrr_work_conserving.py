"""test_wrr_work_conserving: a queue with WRR credit that waits for its next descriptor does not
hold the launch stage idle (queue manager, Arbitration: a grant is made in every cycle in which
a queue requests and the launch stage has a credit; a waiting queue does not hold the round
open and carries its unused credit).

Descriptors the queue manager completes itself (DESC_INVALID) keep the engine out of the
measurement, and a 100-cycle read latency with a 5-cycle write latency makes the descriptor
supply the bottleneck: each queue gets at most its four prefetch slots per descriptor read
round trip. Queue A (weight 1) and queue B (weight 32, more than its prefetch can supply in a
round, so it runs dry inside its round with credit left and a read in flight) are both
backlogged with full SQs. Measured from the port: each descriptor's arrival (last R beat of its
read) and its leaving the queue manager (its completion record's AW), and each queue's
completion rate while B completes. Phase 1 runs A alone, phase 2 A beside B. Checks:
A's rate beside the waiting B is at least 85 % of its rate alone (the cycles B cannot use go to
A), and the mean delay of A's descriptors from arrival to their record's AW is at most 16 aclk
above its value alone (an arrived descriptor of A waits for at most the four that B has
buffered, not for B's next read). Both are printed (perf file). The exact per-round shares,
and the bounds of a supply-limited queue, are checked at the queue manager's ports by its unit
test (rounds are not visible at the top level)."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem
from hce_timing import aclk_cycles

RD_LAT = 98    # 100 cycles AR to first R beat (see test_latency)
WR_LAT = 3
EDGE = 12
MIN_RATIO = 0.85
# A descriptor of A that has arrived is granted after at most the four descriptors B has
# buffered (B requests only while it has a head descriptor) and the round restart; the launch
# FIFO (four entries) and the completion writer add their own few cycles: 16 aclk of slack
# on the mean arrival-to-record delay against A alone.
DELAY_SLACK = 16


@pyuvm.test()
class test_wrr_work_conserving(HceBaseTest):
    SEED = 2707
    MAX_CYCLES = 300_000

    async def _monitor(self):
        dut = self.env.dut
        now = self.env.mem_agent.mem.now
        while True:
            await RisingEdge(dut.aclk)
            c = now()
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                awid = int(dut.m_axi_awid.value)
                if awid >> 4 == 1:
                    self.rec_aw.setdefault(awid & 0xF, []).append(c)
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and \
                    int(dut.m_axi_rlast.value):
                rid = int(dut.m_axi_rid.value)
                if rid >> 4 == 1:
                    self.desc_r.setdefault(rid & 0xF, []).append(c)

    def _on_ar(self, rid, addr, beats, cycle):
        """Descriptors per descriptor read burst, per queue, in issue order."""
        if rid >> 4 == 1:
            n = beats * self.env.mem_agent.mem.beat_bytes // tlm.DESC_BYTES
            self.desc_ar.setdefault(rid & 0xF, []).append(n)

    def _items(self, rng, q, n):
        items = []
        for k in range(n):
            it = HceJobItem(f"q{q}_{k}")
            it.queue = q
            it.alg = "sha256"
            it.msg = rng.randbytes(8)
            it.irq = False
            it.desc_overrides = {"rsvd0": 1}   # DESC_INVALID, detail 1
            items.append(it)
        return items

    async def _phase(self, rng, queues, n):
        env = self.env
        drv = env.driver
        self.rec_aw, self.desc_r, self.desc_ar = {}, {}, {}
        drv.mem.read_callbacks.append(self._on_ar)
        mon = cocotb.start_soon(self._monitor())
        lists = {q: self._items(rng, q, n) for q in queues}
        sq = 1 << 6
        for q in queues:
            for it in lists[q][:sq - 2]:
                await drv.submit(it, ring=False)
        for q in queues:
            drv.ring_doorbell(q)

        async def rest(q):
            for it in lists[q][sq - 2:]:
                await drv.submit(it)
        tasks = [cocotb.start_soon(rest(q)) for q in queues]
        for t in tasks:
            await t
        await self.wait_done()
        await aclk_cycles(env.dut.aclk, 50)
        mon.cancel()
        drv.mem.read_callbacks.remove(self._on_ar)
        rates = {}
        for q in queues:
            if len(self.rec_aw.get(q, [])) < 2 * EDGE + 4:
                env.sb.error(f"q{q}: only {len(self.rec_aw.get(q, []))} records seen")
                return None
        # the window: the steady state of the phase's last queue (A alone, or B beside A)
        lo = self.rec_aw[queues[-1]][EDGE]
        hi = self.rec_aw[queues[-1]][-EDGE]
        for q in queues:
            w = [c for c in self.rec_aw[q] if lo <= c <= hi]
            if hi - lo < 1000:
                env.sb.error(f"the queues' records overlap for {hi - lo} aclk only: no window "
                             f"to measure")
                return None
            # records per 1,000 aclk over the window (none: starved while the others ran)
            rates[q] = 1000.0 * len(w) / (hi - lo)
        # A's descriptors from the arrival of their read's last R beat to their record's AW
        arrivals = []
        for rl, nd in zip(self.desc_r.get(queues[0], []), self.desc_ar.get(queues[0], [])):
            arrivals += [rl] * nd
        self.delays = [aw - ar for aw, ar in zip(self.rec_aw[queues[0]], arrivals)
                       if lo <= aw <= hi]
        return rates

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(RD_LAT, RD_LAT), wr=(WR_LAT, WR_LAT))
        mem.set_backpressure(0, 0, 0, 0, 0)
        rng = random.Random(self.SEED)
        qa, qb, wb = 0, 1, 32
        n = 140 if not self.small else 90
        drv = env.driver
        drv.poll_interval = 8
        await drv.setup_queue(qa, sq_log2=6, cq_log2=6, weight=1, irq_mode=False)
        alone = await self._phase(rng, [qa], n)
        d_alone = self.delays
        await drv.setup_queue(qb, sq_log2=6, cq_log2=6, weight=wb, irq_mode=False)
        both = await self._phase(rng, [qa, qb], n)
        if alone is None or both is None:
            return
        ratio = both[qa] / alone[qa]
        verdict = "PASS" if ratio >= MIN_RATIO else "FAIL"
        self.record_perf(f"wrr_work_conserving A(w=1) alone {alone[qa]:.1f}/1000 aclk, beside "
                         f"waiting B(w={wb}) {both[qa]:.1f}/1000 (ratio {ratio:.2f}, "
                         f">= {MIN_RATIO} {verdict}); B {both[qb]:.1f}/1000")
        if ratio < MIN_RATIO:
            env.sb.error(f"q{qa} completes {both[qa]:.1f} per 1,000 aclk beside q{qb} waiting "
                         f"for descriptors with credit, {alone[qa]:.1f} alone: the waiting "
                         f"queue holds the launch stage (ratio {ratio:.2f} < {MIN_RATIO})")
        d_both = self.delays
        if not d_alone or not d_both:
            env.sb.error(f"q{qa}: no descriptor delay measured (alone {len(d_alone)}, beside "
                         f"q{qb} {len(d_both)} records in the window)")
            return
        mean_alone = sum(d_alone) / len(d_alone)
        mean_both = sum(d_both) / len(d_both)
        self.record_perf(f"wrr_work_conserving q{qa} descriptor arrival to record AW: alone "
                         f"mean {mean_alone:.1f} max {max(d_alone)}, beside q{qb} mean "
                         f"{mean_both:.1f} max {max(d_both)} aclk (limit mean alone + "
                         f"{DELAY_SLACK})")
        if mean_both > mean_alone + DELAY_SLACK:
            env.sb.error(f"q{qa}: its descriptors wait {mean_both:.1f} aclk on average from "
                         f"arrival to their record beside q{qb} waiting with credit, "
                         f"{mean_alone:.1f} alone (limit + {DELAY_SLACK})")
