"""test_read_util: doorbells rung while the engine is disabled must start no read. Then four
concurrent SHAKE256 jobs of 4 KiB with a fixed 100-cycle memory latency (AR handshake to first
R beat, measured on the port and checked) and no backpressure. Measures the fraction of aclk
cycles with RVALID && RREADY during the data phase (first to last data-class R beat, ID class
0) and prints it with the target >= 75 % (also over the whole window from the first data AR).
Rule (Makefile header, test plan): at Datacenter-RoT a miss prints MISS and fails the test; on
Secure-boot (one core, two queues) the figure is printed as INFO, as the target is specified
at Datacenter-RoT."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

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
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.ar_open.setdefault(int(dut.m_axi_arid.value), []).append(now())
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                c = now()
                rid = int(dut.m_axi_rid.value)
                self.beats.append((c, rid >> 4))
                if rid not in self.r_open and self.ar_open.get(rid):
                    ar = self.ar_open[rid].pop(0)
                    self.rd_lat.append(c - ar)
                    self.rd_lat_at.append((ar, c - ar))
                    self.r_open.add(rid)
                if int(dut.m_axi_rlast.value):
                    self.r_open.discard(rid)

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
        reads_before = mem.rd_bursts
        for i, q in enumerate(queues):
            it = HceJobItem(f"shake{i}")
            it.queue = q
            it.alg = "shake256"
            it.msg = rng.randbytes(4096)
            it.irq = False
            await drv.submit(it)
        await ClockCycles(env.dut.aclk, 200)  # doorbells written
        # queues fetch and launch only while the engine is enabled
        if mem.rd_bursts != reads_before:
            env.sb.error(f"{mem.rd_bursts - reads_before} read bursts issued while the engine "
                         f"was disabled")
        self.beats = []
        self.first_ar = None
        self.ar_open = {}
        self.r_open = set()
        self.rd_lat = []
        self.rd_lat_at = []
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
        verdict = "PASS" if ok else "MISS"
        if self.small:
            verdict = f"INFO ({verdict} against the Datacenter-RoT target)"
        self.record_perf(f"read_util_data_phase={util:.3f} target>={LIMIT} {verdict} "
                         f"window_cycles={window} data_beats={len(data)} "
                         f"from_first_AR={whole:.3f}")
        # The memory answers each burst 100 cycles after its AR unless the R channel is still
        # busy with earlier bursts then: the shortest latency must be 100, and every longer
        # one must have found R busy in the cycle it fell due.
        busy = {c for c, _ in self.beats}
        late = [(ar, lat) for ar, lat in self.rd_lat_at
                if lat != 100 and not {ar + 100, ar + 101} & busy]
        if not self.rd_lat or min(self.rd_lat) != 100 or late:
            env.sb.error(f"memory read latency is not 100 cycles: shortest "
                         f"{min(self.rd_lat) if self.rd_lat else None}, longer with R idle "
                         f"{late[:5]}")
        if not ok and not self.small:
            env.sb.error(f"read utilization {util:.3f} < {LIMIT} during the data phase: MISS")

    def beats_in(self, lo, hi):
        return [c for c, _ in self.beats if lo <= c <= hi]
