"""test_wrr_work_conserving: a queue with WRR credit that waits for its next descriptor, against
the queue manager's rules (Arbitration, Shares): a waiting queue keeps its credit and the round
stays open for it, but gives up its turn, and a requesting queue without credit launches ahead
into its next round (one weight of debt); the launch stage idles only while every requesting
queue has used its weight of this round and of the next one; every queue with descriptors
submitted throughout gets exactly its weight per round, so a window of consecutive launches
holds each queue's weight per round to within one weight at either end.

Descriptors the queue manager completes itself (DESC_INVALID) keep the engine out of the
measurement; a 5-cycle write latency keeps the completion writer fast, so the records (their
AW on the port) follow the launches in grant order per queue. Both queues are backlogged with
full SQs.

Phase 1 (waiting queue does not hold the launch stage): queue A (weight 4) has its descriptor
reads answered after 10 cycles, queue B (weight 8) after 100, so B runs dry after the four
descriptors of its prefetch, with credit left and a read in flight, twice per round. A wait of
B is a gap of at least 60 aclk between two B records inside the steady state (while A still has
descriptors). A must launch in some of B's waits (ahead into its next round), and between two
waits in which it launched nothing, A must have launched at least its weight (it idles only
after using its weight of this round and of the next one, and a reload takes the borrowed part
back).

Phase 2 (shares, supply-limited high weight): every read after 100 cycles; A (weight 1) alone,
then beside B (weight 32, which runs dry eight times per round). Over B's steady state A's
records number B's times 1/32 within 6 weights of A plus 2 (one weight at either end of each
queue's share, the window cutting rounds at both ends, the completion writer's order). Printed
as INFO (perf file): A's rate alone and beside B, B's rate, and the delay of A's descriptors
from their read's last R beat to their record's AW. The exact per-round shares are checked at
the queue manager's ports by its unit test (rounds are not visible at the top level)."""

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
        # ---- phase 1: B waits once per round, A has descriptors throughout -----------------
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
        # A launches in every wait of B until it has used its weight of this round and of the
        # next one; a round's reload takes back what it borrowed, so between two waits in which
        # the launch stage idled A has launched at least its weight
        short = [(p[1], q[0], sum(1 for c in a_aw if p[1] <= c <= q[0]))
                 for p, q in zip(idle, idle[1:])]
        short = [s for s in short if s[2] < wa1]
        self.record_perf(f"wrr_work_conserving phase 1 A(w={wa1}, fast reads) B(w={wb1}): "
                         f"{len(gaps)} waits of B (>= {GAP} aclk), A records per wait "
                         f"min {min(a_in) if a_in else '-'} max {max(a_in) if a_in else '-'}, "
                         f"waits without an A record {len(idle)} INFO")
        if not gaps:
            env.sb.error(f"phase 1: q{qb} never waited {GAP} aclk between two records: the "
                         f"case was not exercised")
        if len(idle) == len(gaps) and gaps:
            env.sb.error(f"phase 1: q{qa} launched in none of the {len(gaps)} waits of q{qb}: "
                         f"the waiting queue holds the launch stage (no launch ahead into the "
                         f"next round)")
        for x, y, k in short[:4]:
            env.sb.error(f"phase 1: q{qa} (weight {wa1}) launched only {k} between two waits "
                         f"of q{qb} in which the launch stage idled (cycles {x} to {y}): it had "
                         f"not used its weight of this round and the next")
        # ---- phase 2: shares with a supply-limited high weight -------------------------------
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
        want = n_b / wb
        tol = 6 + 2
        self.record_perf(f"wrr_work_conserving phase 2 A(w=1) alone {alone[qa]:.1f}/1000 aclk, "
                         f"beside B(w={wb}, supply-limited) {both[qa]:.1f}/1000 (ratio "
                         f"{both[qa] / alone[qa]:.2f}); B {both[qb]:.1f}/1000; in B's steady "
                         f"state A {n_a} records, B {n_b} (A expected {want:.1f} +- {tol}) INFO")
        if abs(n_a - want) > tol:
            env.sb.error(f"phase 2: q{qa} (weight 1) has {n_a} records against {n_b} of q{qb} "
                         f"(weight {wb}) in B's steady state: {want:.1f} +- {tol} expected "
                         f"(exact shares within one weight at either end)")
        d_both = self.delays
        if d_alone and d_both:
            self.record_perf(f"wrr_work_conserving phase 2 q{qa} descriptor arrival to record "
                             f"AW: alone mean {sum(d_alone) / len(d_alone):.1f} max "
                             f"{max(d_alone)}, beside q{qb} mean "
                             f"{sum(d_both) / len(d_both):.1f} max {max(d_both)} aclk INFO")
