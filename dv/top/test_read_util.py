"""test_read_util: four concurrent SHAKE256 jobs of 4 KiB with a fixed 100-cycle memory
latency and no backpressure. Measures the fraction of aclk cycles with RVALID && RREADY
during the data phase (first to last data-class R beat, ID class 0) and reports it (also over
the whole window from the first data AR); fails below 75% on Datacenter-RoT. On Secure-boot
(one core, two queues) the figure is reported only: the target is specified at
Datacenter-RoT."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem

LIMIT = 0.75
MEM_LAT = 98  # 100 cycles handshake to handshake (see test_latency)


@pyuvm.test()
class test_read_util(HceBaseTest):
    SEED = 707
    MAX_CYCLES = 100_000

    async def _r_monitor(self):
        dut = self.env.dut
        now = self.env.mem_agent.mem.now
        while True:
            await RisingEdge(dut.aclk)
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value) and \
                    (int(dut.m_axi_arid.value) >> 4) == 0 and self.first_ar is None:
                self.first_ar = now()
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                c = now()
                self.beats.append((c, int(dut.m_axi_rid.value) >> 4))

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(MEM_LAT, MEM_LAT), wr=(MEM_LAT, MEM_LAT))
        mem.set_backpressure(0, 0, 0, 0, 0)
        drv = env.driver
        nq = self.cfg.num_queues
        queues = [q % nq for q in range(4)]
        await drv.enable_engine(False)
        for q in sorted(set(queues)):
            await drv.setup_queue(q, sq_log2=2, cq_log2=2, irq_mode=False)
        rng = random.Random(self.SEED)
        for i, q in enumerate(queues):
            it = HceJobItem(f"shake{i}")
            it.queue = q
            it.alg = "shake256"
            it.msg = rng.randbytes(4096)
            it.irq = False
            await drv.submit(it)
        await ClockCycles(env.dut.aclk, 100)  # doorbells written
        self.beats = []
        self.first_ar = None
        mon = cocotb.start_soon(self._r_monitor())
        await drv.enable_engine(True)
        await self.wait_done()
        mon.cancel()
        data = [c for c, cls in self.beats if cls == 0]
        if not data:
            env.sb.error("no data-class R beats observed")
            return
        first, last = data[0], data[-1]
        window = last - first + 1
        util = len(self.beats_in(first, last)) / window
        whole = len(self.beats_in(self.first_ar, last)) / (last - self.first_ar + 1)
        ok = util >= LIMIT
        self.record_perf(f"read_util_data_phase={util:.3f} window_cycles={window} "
                         f"data_beats={len(data)} from_first_AR={whole:.3f} limit={LIMIT} "
                         f"{'PASS' if ok else ('FAIL' if not self.small else 'REPORT-ONLY')}")
        if not ok and not self.small:
            env.sb.error(f"read utilization {util:.3f} < {LIMIT} during the data phase")

    def beats_in(self, lo, hi):
        return [c for c, _ in self.beats if lo <= c <= hi]
