"""test_status_direct: the per-queue STATUS register counts completions that the queue manager
writes without running the job (DESC_INVALID here) until their records are written. A burst of
DESC_INVALID descriptors (mixed with a few valid jobs in a second round) on one queue, the
memory answering record writes after 300 cycles, and STATUS, SQ_HEAD and CQ_TAIL read back to
back while the records are outstanding. Each STATUS read is checked against the records whose
BRESP had not arrived when the read was answered: while any is outstanding the queue is not
idle (bit 1 clear), and once SQ_HEAD has reached the doorbell (every descriptor has left the
queue manager) its jobs-in-flight count (bits 15:8) is at least the number of records still
outstanding from before the read was issued; idle only with every record written; at the end
idle with a count of 0."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem
from hce_timing import aclk_cycles

WR_LAT = 300


@pyuvm.test()
class test_status_direct(HceBaseTest):
    SEED = 2505
    MAX_CYCLES = 200_000

    async def _monitor(self, q):
        dut = self.env.dut
        now = self.env.mem_agent.mem.now
        while True:
            await RisingEdge(dut.aclk)
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value) and \
                    int(dut.m_axi_bid.value) == (0x10 | q):
                self.rec_b.append(now())

    def _invalid(self, rng, q, k):
        it = HceJobItem(f"inv{k}")
        it.queue = q
        it.alg = "sha256"
        it.msg = rng.randbytes(16)
        it.irq = False
        it.desc_overrides = {"rsvd0": rng.randint(1, 255)}   # DESC_INVALID detail 1
        return it

    async def round(self, rng, q, items, name):
        env = self.env
        drv = env.driver
        sb = env.sb
        for it in items:
            await drv.submit(it, ring=False)
        base_b = len(self.rec_b)
        n = len(items)
        # the doorbell is written here, so that every read below comes after it
        sw = drv.qs[q]
        tail = sw.sq_tail_abs % env.model.queues[q].sq_size
        sw.doorbell_written_abs = sw.sq_tail_abs
        await env.csr.qwrite(q, tlm.QREG_SQ_TAIL, tail)
        checked = counted = 0
        saw_left = failed = False
        for _ in range(400):
            c0 = env.mem_agent.mem.now()
            head = await env.csr.qread(q, tlm.QREG_SQ_HEAD)
            st = await env.csr.qread(q, tlm.QREG_STATUS)
            c1 = env.mem_agent.mem.now()
            done_c0 = sum(1 for b in self.rec_b[base_b:] if b <= c0)
            done_c1 = len(self.rec_b) - base_b
            pending_through = n - done_c1      # outstanding over the whole read
            idle, inflight = (st >> 1) & 1, (st >> 8) & 0xFF
            left = head == tail
            if pending_through > 0:
                checked += 1
                if idle:
                    sb.error(f"{name}: q{q} STATUS 0x{st:08x} idle at cycle {c1} with "
                             f"{pending_through} records not yet written")
                    failed = True
                    break
                if left:
                    saw_left = True
                    counted += 1
                    # records outstanding from before the SQ_HEAD read until the answer
                    if inflight < pending_through:
                        sb.error(f"{name}: q{q} STATUS 0x{st:08x}: {inflight} jobs in flight "
                                 f"at cycle {c1}, {pending_through} records (of descriptors "
                                 f"that left the queue manager) not yet written")
                        failed = True
                        break
            elif done_c0 == n:
                break
            await aclk_cycles(env.dut.aclk, 3)
        await self.wait_done()
        # software pops a record once it is in memory; its BRESP comes WR_LAT cycles later
        while len(self.rec_b) - base_b < n:
            await aclk_cycles(env.dut.aclk, 16)
        await aclk_cycles(env.dut.aclk, 20)
        st = await env.csr.qread(q, tlm.QREG_STATUS)
        if (st >> 8) & 0xFF or not st & 2:
            sb.error(f"{name}: q{q} STATUS 0x{st:08x} after every record: idle with 0 jobs "
                     f"in flight expected")
        if not failed and (not saw_left or not checked):
            sb.error(f"{name}: the window with every descriptor left and records outstanding "
                     f"was not observed ({checked} reads with records outstanding)")
        self.logger.info("%s: %d STATUS reads with records outstanding, %d after every "
                         "descriptor left", name, checked, counted)

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(20, 20), wr=(WR_LAT, WR_LAT))
        mem.set_backpressure(0, 0, 0, 0, 0)
        rng = random.Random(self.SEED)
        q = self.cfg.num_queues - 1
        await env.driver.setup_queue(q, sq_log2=4, cq_log2=5, irq_mode=False)
        self.rec_b = []
        mon = cocotb.start_soon(self._monitor(q))
        await self.round(rng, q, [self._invalid(rng, q, k) for k in range(8)], "DESC_INVALID")
        mixed = []
        for k in range(8):
            if k % 3 == 1:
                it = HceJobItem(f"ok{k}")
                it.queue = q
                it.alg = "sha256"
                it.msg = rng.randbytes(40)
                it.irq = False
            else:
                it = self._invalid(rng, q, 10 + k)
            mixed.append(it)
        await self.round(rng, q, mixed, "mixed")
        mon.cancel()
