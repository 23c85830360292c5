"""test_hmac_latency: a 64-byte HMAC-SHA-256 job on an idle engine with a fixed 20-cycle memory,
measured as test_latency measures the 64-byte SHA-256 job: aclk cycles from the doorbell's
AXI4-Lite write handshake to the completion record's BRESP handshake (the memory latencies are
measured on the port and checked), three runs, the worst is the figure. The job runs four
SHA-256 blocks in the core (ipad block and message, then the padded message block of the inner
pass; opad block and inner digest in the outer pass) against the two of the SHA-256 job. The
requirements give no HMAC latency target: the figure is INFO, with the per-step timeline beside
it; the MAC itself is checked as in every test. The key (32 bytes, slot 0) is loaded over the
CSRs before the runs."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

import hce_tlm as tlm
import test_latency as latency
from hce_job_item import HceJobItem
from hce_key_csr import HceKeyCsr
from hce_timing import aclk_cycles


@pyuvm.test()
class test_hmac_latency(latency.test_latency):
    SEED = 3701
    MAX_CYCLES = 60_000

    async def load_key(self, key: bytes):
        env = self.env
        model = env.model
        model.unsupported_ops = tuple(op for op in model.unsupported_ops if op != tlm.OP_HMAC)
        feat = await env.csr.read(tlm.REG_FEATURE)
        for bit, name in ((tlm.FEAT_KEY_STORE, "key store"), (tlm.FEAT_HMAC, "HMAC")):
            if not (feat >> bit) & 1:
                env.sb.error(f"FEATURE 0x{feat:08x}: bit {bit} ({name}) clear")
        await HceKeyCsr(env.csr, random.Random(self.SEED)).load(0, key, tlm.POL_HMAC_SHA256)
        model.keys.load(0, key, tlm.POL_HMAC_SHA256)
        for _ in range(100):
            if await env.csr.read(tlm.REG_KEY_STATUS) & 1:
                return
            await aclk_cycles(env.dut.aclk, 32)
        env.sb.error("the key load of slot 0 never showed in KEY_STATUS")

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(latency.MEM_LAT, latency.MEM_LAT),
                        wr=(latency.MEM_LAT, latency.MEM_LAT))
        mem.set_backpressure(0, 0, 0, 0, 0)
        drv = env.driver
        rng = random.Random(self.SEED)
        await self.load_key(rng.randbytes(32))
        await drv.setup_queue(0, sq_log2=3, cq_log2=3, irq_mode=False)
        drv.poll_interval = 64
        results = []
        to_w = []
        self.rd_lat = []
        self.wr_lat = []
        rec = {}
        self.timeline = ""
        drv.record_observers.append(lambda q, cpl, cyc: rec.setdefault(cpl.tag, cyc))
        for i in range(3):
            await ClockCycles(env.dut.aclk, 200)  # idle engine
            it = HceJobItem(f"hmac_lat{i}")
            it.queue = 0
            it.op = tlm.OP_HMAC
            it.alg = "sha256"
            it.key_slot = 0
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
                env.sb.error(f"HMAC latency run {i}: doorbell or record write not observed")
                continue
            results.append(self.record_b - self.doorbell_cycle)
            to_w.append(self.record_w - self.doorbell_cycle)
            t0 = self.doorbell_cycle
            steps = ", ".join(f"{name} +{c - t0}" for c, name in self.events)
            self.logger.info("HMAC latency run %d: %d cycles to the record's BRESP; timeline "
                             "from doorbell: %s", i, results[-1], steps)
            if i == 0:
                self.timeline = steps
        bad_lat = sorted(set(x for x in self.rd_lat + self.wr_lat if x != 20))
        if bad_lat or not self.rd_lat or not self.wr_lat:
            env.sb.error(f"memory latency is not 20 cycles: read {sorted(set(self.rd_lat))}, "
                         f"write {sorted(set(self.wr_lat))}")
        if env.sb.checked_macs != len(results) and results:
            env.sb.error(f"{env.sb.checked_macs} MACs checked for {len(results)} runs")
        if results:
            self.record_perf(f"latency_hmac_sha256_64B_aclk={max(results)} (doorbell to "
                             f"record BRESP) INFO (no HMAC target; the SHA-256 job's target is "
                             f"<={latency.LIMIT}) runs={results} to_record_W={max(to_w)} "
                             f"timeline=[{self.timeline}]")
