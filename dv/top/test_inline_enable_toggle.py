"""test_inline_enable_toggle: INL_CTRL.enable cleared and set again while packets stream
(doc/registers.rst, inline stream registers: INL_CTRL[0] is a plain RW enable; doc/units/
inline.rst, Interfaces: the input is AXI4-Stream, the design's checkers hold on legal input).

Profile 2 is SHA-256 APPEND. 24 packets of 50 to 1,500 hashed bytes (random null bytes) are
offered back to back on s_axis (TVALID held until TREADY, no gaps); m_axis_tready is high on 50
to 100 % of the cycles (random low runs); meanwhile INL_CTRL is written 0 and then 1 again
every 1 to 12 aclk. Expected: every packet leaves whole, in order, with hashlib's SHA-256
digest as trailing beats and status OK, no error-log record, and no assertion of the design
fails (the handshake checkers bound on every skid buffer and FIFO and the AXI4-Stream checker
on both ports). The test counts the writes of 0 that met a beat held back on s_axis (TVALID
high, TREADY low on each of the three cycles before the write's response) and needs at least
one."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_inl_packet import ref_digest
from hce_inline_base_test import INL_APPEND, INL_CTRL_EN, HceInlineBaseTest, prf_ctrl
from hce_timing import aclk_cycles

TID = 2


@pyuvm.test()
class test_inline_enable_toggle(HceInlineBaseTest):
    SEED = 4601
    MAX_CYCLES = 1_500_000

    async def inline_body(self):
        env, sb = self.env, self.env.sb
        dut = env.dut
        rng = random.Random(self.SEED)
        await self.set_profile(TID, prf_ctrl(1, INL_APPEND, 0, tlm.ALG_CODE["sha256"]))
        await self.stream_enable(True)
        self.axis.set_backpressure(0.0, 0.25, burst=2)
        pkts = [self.new_packet(TID, rng.randint(50, 1500), rng) for _ in range(24)]
        for p in pkts:
            p.digest = ref_digest("sha256", 32, p.msg)
        self.hist = []           # (s_axis TVALID && !TREADY, m_axis_tready) per aclk
        self.met = 0             # writes of 0 that met a beat held back on s_axis
        self.zeros = 0
        self.stop = False
        mon = cocotb.start_soon(self._sample())
        tog = cocotb.start_soon(self._toggle(random.Random(rng.getrandbits(32))))
        sender = cocotb.start_soon(self.send_all(pkts))
        for k in range(0, len(pkts), 8):
            await self.recv_check(pkts[k:k + 8], f"packets {k}..{k + 7}")
        await sender
        self.stop = True
        await tog
        await self.stream_enable(True)
        mon.cancel()
        await self.wait_table_empty()
        await aclk_cycles(dut.aclk, 100)
        await self.drain_log()
        self.check_stream_records(pkts, "enable toggled")
        ready = sum(r for _, r in self.hist) / max(1, len(self.hist))
        self.logger.info("INL_CTRL written 0 %d times, %d of them with a beat held back on "
                         "s_axis; m_axis_tready high on %.0f %% of %d cycles", self.zeros,
                         self.met, 100 * ready, len(self.hist))
        if not 0.5 <= ready <= 1.0:
            sb.error(f"m_axis_tready high on {100 * ready:.0f} % of the cycles, 50 to 100 % "
                     f"intended")
        if self.met == 0:
            sb.error("no write of INL_CTRL = 0 met a beat held back on s_axis (case not "
                     "exercised)")

    async def _sample(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.aclk)
            try:
                held = int(dut.s_axis_tvalid.value) and not int(dut.s_axis_tready.value)
                self.hist.append((bool(held), int(dut.m_axis_tready.value)))
            except ValueError:
                self.hist.append((False, 0))

    async def _toggle(self, rng: random.Random):
        csr, dut = self.env.csr, self.env.dut
        while not self.stop:
            await csr.write(tlm.REG_INL_CTRL, 0)
            self.zeros += 1
            if len(self.hist) >= 3 and all(h for h, _ in self.hist[-3:]):
                self.met += 1
            await aclk_cycles(dut.aclk, rng.randint(1, 12))
            await csr.write(tlm.REG_INL_CTRL, INL_CTRL_EN)
            await aclk_cycles(dut.aclk, rng.randint(1, 12))
