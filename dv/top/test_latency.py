"""test_latency: a 64-byte SHA-256 job on an idle engine with a fixed 20-cycle memory (first
R beat handshake 20 aclk cycles after the AR handshake, B handshake 20 cycles after the last
W beat, no backpressure; both are measured on the port and checked). Measures aclk cycles from
the doorbell's AXI4-Lite write handshake (the later of AW and W) to the completion record's
BRESP handshake: the record is written when the memory acknowledges it, which is also when
the engine moves the CQ tail (the specification's latency budget counts the record write with
its response). The cycle of the record's last W handshake is printed as well. Three runs; the
worst is the figure, target <= 320 aclk. Rule (Makefile header, test plan): at Datacenter-RoT
a miss prints MISS and fails the test; on Secure-boot the figure is printed as INFO."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem

LIMIT = 320
# The specification's latency budget per step (aclk cycles), printed beside the measured steps.
# Its remaining 45 cycles (doorbell, decode, dispatch and four crossings) fall inside the first
# three measured steps, which run from port event to port event.
BUDGET = (("desc", 26), ("data_read", 26), ("core", 175), ("data_write", 23),
          ("record_write", 22))
STEP_ENDS = ("desc R last", "data R last", "data AW", "data B", "record B")
# HceAxiMem answers two cycles after the due cycle it computes (queueing into the channel
# driver, then one registered drive): 18 gives a 20-cycle handshake-to-handshake latency.
MEM_LAT = 18


@pyuvm.test()
class test_latency(HceBaseTest):
    SEED = 606
    MAX_CYCLES = 40_000
    LIMIT = LIMIT  # the figure's target (test_vfy_latency: the verified job's)
    PERF_NAME = "latency_sha256_64B_aclk"

    async def setup_latency_queue(self):
        await self.env.driver.setup_queue(0, sq_log2=3, cq_log2=3, irq_mode=False)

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
        """Handshake timeline of the m_axi port (for the latency breakdown), the measured
        memory latencies (AR to first R beat, last W beat to B) and the record's W and B
        handshakes."""
        dut = self.env.dut
        now = self.env.mem_agent.mem.now
        wq = []
        ar_open = {}    # ARID -> cycle of its AR handshake, until the first R beat
        r_first = set()
        w_done = []     # cycles of the last W beat of each burst, in AW order
        while True:
            await RisingEdge(dut.aclk)
            c = now()
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                rid = int(dut.m_axi_arid.value)
                self.events.append((c, "desc AR" if rid >> 4 == 1 else "data AR"))
                ar_open.setdefault(rid, []).append(c)
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                rid = int(dut.m_axi_rid.value)
                if rid not in r_first and ar_open.get(rid):
                    self.rd_lat.append(c - ar_open[rid].pop(0))
                    r_first.add(rid)
                if int(dut.m_axi_rlast.value):
                    self.events.append((c, "desc R last" if rid >> 4 == 1 else "data R last"))
                    r_first.discard(rid)
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                cls = int(dut.m_axi_awid.value) >> 4
                name = "record" if cls == 1 else "data"
                wq.append(name)
                self.events.append((c, f"{name} AW"))
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value) and \
                    int(dut.m_axi_wlast.value):
                name = wq.pop(0) if wq else "?"
                self.events.append((c, f"{name} W last"))
                w_done.append(c)
                if name == "record" and self.record_w is None:
                    self.record_w = c
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                cls = int(dut.m_axi_bid.value) >> 4
                self.events.append((c, "record B" if cls == 1 else "data B"))
                if w_done:
                    self.wr_lat.append(c - w_done.pop(0))
                if cls == 1 and self.record_b is None:
                    self.record_b = c

    def steps_vs_budget(self) -> str:
        """Measured cycles of each step of the budget: descriptor fetch (to its last R beat),
        data read (to the last data R beat), core (to the data AW), data write (to its BRESP),
        record write (to its BRESP)."""
        t0 = self.doorbell_cycle
        first = {}
        for c, name in self.events:
            first.setdefault(name, c)
        if any(n not in first for n in STEP_ENDS):
            return "incomplete timeline"
        ends = [first[n] - t0 for n in STEP_ENDS]
        steps = [ends[0]] + [b - a for a, b in zip(ends, ends[1:])]
        return ", ".join(f"{name} {m}/{b}" for (name, b), m in zip(BUDGET, steps))

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(MEM_LAT, MEM_LAT), wr=(MEM_LAT, MEM_LAT))
        mem.set_backpressure(0, 0, 0, 0, 0)
        drv = env.driver
        await self.setup_latency_queue()
        drv.poll_interval = 64
        rng = random.Random(self.SEED)
        results = []
        to_w = []
        self.rd_lat = []
        self.wr_lat = []
        rec = {}
        self.timeline = ""
        self.breakdown = ""
        drv.record_observers.append(lambda q, cpl, cyc: rec.setdefault(cpl.tag, cyc))
        for i in range(3):
            await ClockCycles(env.dut.aclk, 200)  # idle engine
            it = HceJobItem(f"lat{i}")
            it.queue = 0
            it.alg = "sha256"
            it.msg = rng.randbytes(64)
            it.irq = False
            self.doorbell_cycle = None
            self.record_w = None
            self.record_b = None
            self.events = []
            mon = cocotb.start_soon(self._doorbell_monitor(tlm.qreg(0, tlm.QREG_SQ_TAIL)))
            bus = cocotb.start_soon(self._bus_monitor())
            await drv.submit(it)
            await self.wait_done()
            await ClockCycles(env.dut.aclk, 30)
            mon.cancel()
            bus.cancel()
            if self.doorbell_cycle is None or self.record_b is None or it.tag not in rec:
                env.sb.error(f"latency run {i}: doorbell or record write not observed")
                continue
            results.append(self.record_b - self.doorbell_cycle)
            to_w.append(self.record_w - self.doorbell_cycle)
            t0 = self.doorbell_cycle
            steps = ", ".join(f"{name} +{c - t0}" for c, name in self.events)
            self.logger.info("latency run %d: %d cycles to the record's BRESP (%d to its last W "
                             "beat); timeline from doorbell: %s", i, results[-1], to_w[-1],
                             steps)
            if i == 0:
                self.timeline = steps
                self.breakdown = self.steps_vs_budget()
        bad_lat = sorted(set(x for x in self.rd_lat + self.wr_lat if x != 20))
        if bad_lat or not self.rd_lat or not self.wr_lat:
            env.sb.error(f"memory latency is not 20 cycles: read {sorted(set(self.rd_lat))}, "
                         f"write {sorted(set(self.wr_lat))}")
        if results:
            worst = max(results)
            met = worst <= self.LIMIT
            verdict = "PASS" if met else "MISS"
            if self.small:
                verdict = f"INFO ({verdict} against the Datacenter-RoT target)"
            self.record_perf(f"{self.PERF_NAME}={worst} (doorbell to record BRESP) "
                             f"target<={self.LIMIT} {verdict} runs={results} "
                             f"to_record_W={max(to_w)} "
                             f"steps(measured/budget)=[{self.breakdown}] "
                             f"timeline=[{self.timeline}]")
            if not met and not self.small:
                env.sb.error(f"latency {worst} aclk cycles > {self.LIMIT} (runs {results}): "
                             f"MISS")
