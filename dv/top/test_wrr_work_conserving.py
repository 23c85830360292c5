"""test_wrr_work_conserving: the queue manager's weighted round-robin is work-conserving (the
queue manager's rules, Arbitration): a queue without an eligible descriptor (or without a CQ
slot) never holds a round, its unused credit is dropped when the round ends, so a queue with a
descriptor is never kept waiting for one that has none, and a supply-limited queue keeps its
own rate beside a supply-limited queue of any weight.

Descriptors the queue manager completes itself (DESC_INVALID) keep the engine out of the
measurement; a 5-cycle write latency keeps the completion writer fast, so the records (their
AW on the port) follow the launches in grant order per queue. Both queues are backlogged with
full SQs.

Phase 1 (a waiting queue does not hold the launch stage): queue A (weight 4) has its descriptor
reads answered after 10 cycles, queue B (weight 8) after 100, so B runs dry after the four
descriptors of its prefetch, with credit left and a read in flight. A wait of B is a gap of at
least 60 aclk between two B records inside the steady state (while A still has descriptors);
A must launch in every one of them.

Phase 2 (supply-limited queues keep their rate): every read after 100 cycles; A (weight 1)
alone, then beside B (weight 32, which runs dry many times per round). Over B's steady state
A's record rate beside B must be at least 90 % of its rate alone (the figure of the test plan;
the launch stage is never the bottleneck here, so only the shared descriptor-read and record
ports may cost A anything). Printed as INFO (perf file): A's rate alone and beside B, their
ratio, B's rate, and the delay of A's descriptors from their read's last R beat to their
record's AW. Shares among backlogged queues are checked by test_wrr_share and, per round, by
the queue manager's unit test."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem
from hce_timing import aclk_cycles

RD_LAT = 98    # 100 cycles AR to first R beat (see test_latency)
FAST_LAT = 10  # phase 1: queue A's descriptor reads
WR_LAT = 3
EDGE = 12
GAP = 60       # aclk between two records of B that mark B waiting for its descriptors
MIN_RATIO = 0.90  # phase 2: A's rate beside B over its rate alone (test plan target)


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
        """Descriptors per descriptor read burst, per queue, in issue order; in phase 1 the
        descriptor reads of the fast queue are answered after FAST_LAT cycles (the memory model
        has just queued the burst: its due cycle is set here)."""
        if rid >> 4 == 1:
            n = beats * self.env.mem_agent.mem.beat_bytes // tlm.DESC_BYTES
            self.desc_ar.setdefault(rid & 0xF, []).append(n)
            if (rid & 0xF) in self.fast_queues:
                mem = self.env.mem_agent.mem
                burst = mem._rd_pending[-1]
                if burst.id == rid:
                    burst.due = cycle + FAST_LAT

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
        self.window = (lo, hi)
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
        drv = env.driver
        drv.poll_interval = 8
        n = 140 if not self.small else 90
        qa, qb = 0, 1
        # ---- phase 1: B runs dry with credit left, A has descriptors throughout -------------
        wa1, wb1 = 4, 8
        await drv.setup_queue(qa, sq_log2=6, cq_log2=6, weight=wa1, irq_mode=False)
        await drv.setup_queue(qb, sq_log2=6, cq_log2=6, weight=wb1, irq_mode=False)
        self.fast_queues = {qa}
        if await self._phase(rng, [qa, qb], n) is None:
            return
        self.fast_queues = set()
        b_aw = self.rec_aw[qb]
        a_aw = self.rec_aw[qa]
        steady = b_aw[EDGE:-EDGE]
        # B's waits while A still had descriptors to launch (before A's last records)
        a_end = a_aw[-EDGE] if len(a_aw) > EDGE else 0
        gaps = [(x, y) for x, y in zip(steady, steady[1:]) if y - x >= GAP and y < a_end]
        idle = [(x, y) for x, y in gaps if not any(x < c < y for c in a_aw)]
        a_in = [sum(1 for c in a_aw if x < c < y) for x, y in gaps]
        self.record_perf(f"wrr_work_conserving phase 1 A(w={wa1}, fast reads) B(w={wb1}): "
                         f"{len(gaps)} waits of B (>= {GAP} aclk), A records per wait "
                         f"min {min(a_in) if a_in else '-'} max {max(a_in) if a_in else '-'}, "
                         f"waits without an A record {len(idle)} INFO")
        if not gaps:
            env.sb.error(f"phase 1: q{qb} never waited {GAP} aclk between two records: the "
                         f"case was not exercised")
        for x, y in idle[:4]:
            env.sb.error(f"phase 1: q{qa} launched nothing while q{qb} waited for its "
                         f"descriptors (cycles {x} to {y}): the waiting queue held the round")
        # ---- phase 2: rate of a supply-limited queue beside a supply-limited high weight -----
        wb = 32
        await drv.setup_queue(qa, sq_log2=6, cq_log2=6, weight=1, irq_mode=False)
        alone = await self._phase(rng, [qa], n)
        d_alone = self.delays
        await drv.setup_queue(qb, sq_log2=6, cq_log2=6, weight=wb, irq_mode=False)
        both = await self._phase(rng, [qa, qb], n)
        if alone is None or both is None:
            return
        lo, hi = self.window
        n_a = sum(1 for c in self.rec_aw[qa] if lo <= c <= hi)
        n_b = sum(1 for c in self.rec_aw[qb] if lo <= c <= hi)
        ratio = both[qa] / alone[qa]
        self.record_perf(f"wrr_work_conserving phase 2 A(w=1) alone {alone[qa]:.1f}/1000 aclk, "
                         f"beside B(w={wb}, supply-limited) {both[qa]:.1f}/1000 (ratio "
                         f"{ratio:.2f}, target >= {MIN_RATIO:.2f}); B {both[qb]:.1f}/1000; in "
                         f"B's steady state A {n_a} records, B {n_b}")
        if ratio < MIN_RATIO:
            env.sb.error(f"phase 2: q{qa} (weight 1) completes {both[qa]:.1f} records per 1,000 "
                         f"aclk beside q{qb} (weight {wb}, supply-limited) against "
                         f"{alone[qa]:.1f} alone (ratio {ratio:.2f}, at least {MIN_RATIO:.2f} "
                         f"expected: a supply-limited queue keeps its own rate)")
        d_both = self.delays
        if d_alone and d_both:
            self.record_perf(f"wrr_work_conserving phase 2 q{qa} descriptor arrival to record "
                             f"AW: alone mean {sum(d_alone) / len(d_alone):.1f} max "
                             f"{max(d_alone)}, beside q{qb} mean "
                             f"{sum(d_both) / len(d_both):.1f} max {max(d_both)} aclk INFO")
