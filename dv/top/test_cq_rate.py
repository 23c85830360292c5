"""test_cq_rate: completion rate of one queue. 64-byte SHA-256 jobs, all on queue 0 with the SQ
kept full, a fixed 100-cycle memory (read and write, no backpressure; the write latency is
measured on the port and checked to 100 +- 1 cycles). Prints the completions per 1,000 aclk
over the steady state (record BRESPs from the 16th to the 16th before the last) as INFO
(make perf). Then a batch of DESC_INVALID descriptors on the same queue (completed by the
queue manager at once, so the engine's job rate does not space the records): several records
of the queue in flight at once (a record AW issued before the BRESP of the queue's previous
record), at most CPL_PER_QUEUE (4). Over both: records written in CQ order (each record's
slot is the next one of the ring), and CQ_TAIL moving in order: sampled while the jobs run it
never goes back, never passes a record whose BRESP has not arrived, and ends after the last
record."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem
from hce_timing import aclk_cycles

MEM_LAT = 98  # 100 cycles handshake to handshake (see test_latency)
EDGE = 16
CPL_PER_QUEUE = 4   # completion records of one queue waiting for their BRESP (write DMA page)


@pyuvm.test()
class test_cq_rate(HceBaseTest):
    SEED = 2404
    MAX_CYCLES = 300_000

    async def _monitor(self):
        """Record AW and B handshakes of queue 0 (AWID class 1, index 0), and the data and
        record write latency (last W beat to B)."""
        dut = self.env.dut
        now = self.env.mem_agent.mem.now
        open_aw = []        # record AW cycles waiting for their B (one AWID: in order)
        w_done = {}         # AWID -> cycles of the last W beat of its bursts, in order
        wq = []             # AWIDs in AW order (W beats follow AW order)
        while True:
            await RisingEdge(dut.aclk)
            c = now()
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                awid = int(dut.m_axi_awid.value)
                wq.append(awid)
                if awid == 0x10:
                    open_aw.append(c)
                    self.rec_aw.append((c, int(dut.m_axi_awaddr.value)))
                    self.max_rec_open = max(self.max_rec_open, len(open_aw))
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value) and \
                    int(dut.m_axi_wlast.value):
                w_done.setdefault(wq.pop(0), []).append(c)
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                bid = int(dut.m_axi_bid.value)
                if w_done.get(bid):
                    self.wr_lat.add(c - w_done[bid].pop(0))
                if bid == 0x10 and open_aw:
                    open_aw.pop(0)
                    self.rec_b.append(c)

    async def _tail_sampler(self, qm):
        """CQ_TAIL read while the jobs run: (cycle the read was issued, cycle answered,
        value)."""
        while True:
            c0 = self.env.mem_agent.mem.now()
            v = await self.env.csr.qread(0, tlm.QREG_CQ_TAIL)
            self.tail_samples.append((c0, self.env.mem_agent.mem.now(), v))
            await aclk_cycles(self.env.dut.aclk, 7)

    async def run_batch(self, items, sq_log2):
        """Submit the items on queue 0 (the SQ filled before the first doorbell, so that the
        queue stays backlogged), sample CQ_TAIL while they run and wait for every record's
        BRESP."""
        env = self.env
        drv = env.driver
        qm = env.model.queues[0]
        n0 = len(self.rec_b)
        for it in items[:(1 << sq_log2) - 2]:
            await drv.submit(it, ring=False)
        sampler = cocotb.start_soon(self._tail_sampler(qm))
        drv.ring_doorbell(0)
        for it in items[(1 << sq_log2) - 2:]:
            await drv.submit(it)
        await self.wait_done()
        sampler.cancel()
        # software pops a record once it is in memory; its BRESP comes 100 cycles later
        for _ in range(100):
            if len(self.rec_b) - n0 >= len(items):
                break
            await aclk_cycles(env.dut.aclk, 16)
        await aclk_cycles(env.dut.aclk, 20)

    def _items(self, rng, n, invalid):
        items = []
        for i in range(n):
            it = HceJobItem(f"rate{i}")
            it.queue = 0
            it.alg = "sha256"
            it.msg = rng.randbytes(64)
            it.irq = False
            if invalid:
                it.desc_overrides = {"rsvd0": 1}   # DESC_INVALID, detail 1
            items.append(it)
        return items

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(MEM_LAT, MEM_LAT), wr=(MEM_LAT, MEM_LAT))
        mem.set_backpressure(0, 0, 0, 0, 0)
        drv = env.driver
        drv.poll_interval = 8
        sq_log2, cq_log2 = 6, 6
        await drv.setup_queue(0, sq_log2=sq_log2, cq_log2=cq_log2, irq_mode=False)
        qm = env.model.queues[0]
        rng = random.Random(self.SEED)
        n = 160 if not self.small else 60
        self.rec_aw, self.rec_b, self.wr_lat = [], [], set()
        self.max_rec_open = 0
        self.tail_samples = []
        mon = cocotb.start_soon(self._monitor())
        # the rate: 64-byte SHA-256 jobs
        await self.run_batch(self._items(rng, n, False), sq_log2)
        max_jobs = self.max_rec_open
        if len(self.rec_b) > 2 * EDGE + 2:
            b = self.rec_b[EDGE:-EDGE]
            rate = 1000.0 * (len(b) - 1) / (b[-1] - b[0])
            self.record_perf(f"cq_rate_sha256_64B_per_1000_aclk={rate:.1f} INFO "
                             f"(one queue, 100-cycle memory, {len(b)} records) "
                             f"max_records_in_flight={max_jobs}")
        else:
            env.sb.error(f"only {len(self.rec_b)} record BRESPs seen for {n} jobs")
        # records in flight: DESC_INVALID descriptors, completed by the queue manager at once
        # (the engine's job rate does not space them), up to CPL_PER_QUEUE records of the
        # queue waiting for their BRESP
        self.max_rec_open = 0
        b0 = len(self.rec_b)
        nd = 40
        await self.run_batch(self._items(rng, nd, True), sq_log2)
        b = self.rec_b[b0:]
        rate_d = 1000.0 * (len(b) - 1) / (b[-1] - b[0]) if len(b) > 1 else 0.0
        self.record_perf(f"cq_rate_desc_invalid_per_1000_aclk={rate_d:.1f} INFO "
                         f"max_records_in_flight={self.max_rec_open} (limit {CPL_PER_QUEUE})")
        if self.max_rec_open < 2:
            env.sb.error(f"direct completions: at most {self.max_rec_open} record of the "
                         f"queue in flight at a time; several (up to {CPL_PER_QUEUE}) "
                         f"expected")
        if self.max_rec_open > CPL_PER_QUEUE:
            env.sb.error(f"{self.max_rec_open} records of one queue in flight, at most "
                         f"{CPL_PER_QUEUE}")
        mon.cancel()
        self.check_records(qm, n + nd, cq_log2)
        # the memory model times a write response from its W receive loop, which sees the
        # last beat up to one cycle late: 100 +- 1 from the port's last W beat to B
        if not self.wr_lat or not self.wr_lat <= {99, 100, 101}:
            env.sb.error(f"memory write latency is not 100 cycles: {sorted(self.wr_lat)}")

    def check_records(self, qm, n, cq_log2):
        sb = self.env.sb
        size = 1 << cq_log2
        for k, (c, addr) in enumerate(self.rec_aw):
            want = qm.cq_base + (k % size) * tlm.CPL_BYTES
            if addr != want:
                sb.error(f"record {k} written at 0x{addr:x}, CQ slot {k % size} "
                         f"(0x{want:x}) expected: records leave in CQ order")
                break
        # CQ_TAIL samples: unwrap, monotonic, never past a record without BRESP
        last = 0
        for c0, c1, v in self.tail_samples:
            # absolute tail: the smallest value >= last with this ring position
            t = last + ((v - last) % size)
            if t - last >= size // 2 and (v - last) % size:
                sb.error(f"CQ_TAIL read {v} at cycle {c1} after {last % size}: moved back")
                break
            done_by_c1 = sum(1 for b in self.rec_b if b <= c1)
            if t > done_by_c1:
                sb.error(f"CQ_TAIL {v} (record {t}) read at cycle {c1}: only {done_by_c1} "
                         f"record BRESPs by then")
                break
            last = t
        if len(self.rec_b) != n:
            sb.error(f"{len(self.rec_b)} record BRESPs for {n} jobs")
