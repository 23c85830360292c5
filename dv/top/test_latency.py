"""test_latency: a 64-byte SHA-256 job on an idle engine with a fixed 20-cycle memory (first
R beat handshake 20 aclk cycles after the AR handshake, B handshake 20 cycles after the last
W beat, no backpressure). Measures aclk cycles from the doorbell's AXI4-Lite write handshake
to the completion record's write handshake; reports it and fails above 320."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem

LIMIT = 320
# HceAxiMem answers two cycles after the due cycle it computes (queueing into the channel
# driver, then one registered drive): 18 gives a 20-cycle handshake-to-handshake latency.
MEM_LAT = 18


@pyuvm.test()
class test_latency(HceBaseTest):
    SEED = 606
    MAX_CYCLES = 40_000

    async def _doorbell_monitor(self, addr):
        dut = self.env.dut
        aw = w = None
        while True:
            await RisingEdge(dut.aclk)
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value) and \
                    int(dut.s_axil_awaddr.value) == addr:
                aw = self.env.mem_agent.mem.now()
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                w = self.env.mem_agent.mem.now()
            if aw is not None and w is not None:
                self.doorbell_cycle = max(aw, w)
                return

    async def _bus_monitor(self):
        """Handshake timeline of the m_axi port (for the latency breakdown)."""
        dut = self.env.dut
        now = self.env.mem_agent.mem.now
        wq = []
        while True:
            await RisingEdge(dut.aclk)
            c = now()
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                cls = int(dut.m_axi_arid.value) >> 4
                self.events.append((c, "desc AR" if cls == 1 else "data AR"))
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and \
                    int(dut.m_axi_rlast.value):
                cls = int(dut.m_axi_rid.value) >> 4
                self.events.append((c, "desc R last" if cls == 1 else "data R last"))
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                cls = int(dut.m_axi_awid.value) >> 4
                name = "record" if cls == 1 else "data"
                wq.append(name)
                self.events.append((c, f"{name} AW"))
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value) and \
                    int(dut.m_axi_wlast.value):
                self.events.append((c, f"{wq.pop(0) if wq else '?'} W last"))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                cls = int(dut.m_axi_bid.value) >> 4
                self.events.append((c, "record B" if cls == 1 else "data B"))

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(MEM_LAT, MEM_LAT), wr=(MEM_LAT, MEM_LAT))
        mem.set_backpressure(0, 0, 0, 0, 0)
        drv = env.driver
        await drv.setup_queue(0, sq_log2=3, cq_log2=3, irq_mode=False)
        drv.poll_interval = 64
        rng = random.Random(self.SEED)
        results = []
        rec = {}
        self.timeline = ""
        drv.record_observers.append(lambda q, cpl, cyc: rec.setdefault(cpl.tag, cyc))
        for i in range(3):
            await ClockCycles(env.dut.aclk, 200)  # idle engine
            it = HceJobItem(f"lat{i}")
            it.queue = 0
            it.alg = "sha256"
            it.msg = rng.randbytes(64)
            it.irq = False
            self.doorbell_cycle = None
            self.events = []
            mon = cocotb.start_soon(self._doorbell_monitor(tlm.qreg(0, tlm.QREG_SQ_TAIL)))
            bus = cocotb.start_soon(self._bus_monitor())
            await drv.submit(it)
            await self.wait_done()
            await ClockCycles(env.dut.aclk, 30)
            mon.cancel()
            bus.cancel()
            if self.doorbell_cycle is None or it.tag not in rec:
                env.sb.error(f"latency run {i}: doorbell or record write not observed")
                continue
            results.append(rec[it.tag] - self.doorbell_cycle)
            t0 = self.doorbell_cycle
            steps = ", ".join(f"{name} +{c - t0}" for c, name in self.events)
            self.logger.info("latency run %d: %d cycles; timeline from doorbell: %s", i,
                             results[-1], steps)
            if i == 0:
                self.timeline = steps
        if results:
            worst = max(results)
            self.record_perf(f"latency_sha256_64B_aclk_cycles={worst} runs={results} "
                             f"limit={LIMIT} {'PASS' if worst <= LIMIT else 'FAIL'} "
                             f"timeline=[{self.timeline}]")
            if worst > LIMIT:
                env.sb.error(f"latency {worst} aclk cycles > {LIMIT} (runs {results})")
