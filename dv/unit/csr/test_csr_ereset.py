"""hce_csr under an engine-domain reset (rst_ni low, port_rst_ni high): a forwarded read and a
forwarded write whose requests were taken and never answered complete with SLVERR (read data 0);
local reads and writes while the registers are in reset answer SLVERR with data 0 and no effect;
back-to-back accesses in flight across the reset assertion all complete; no request leaves on
csr_req during the reset; after the release the registers hold their reset values and local
and forwarded accesses answer normally."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from csr_engine import EngineModel
from csr_tb import OKAY, SLVERR, CsrTb, qreg


class Sink:
    """Takes every CSR request and never answers (the engine domain is in reset)."""

    def __init__(self, dut):
        self.dut = dut
        self.taken = 0
        self.during_reset = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk_i)
            d.csr_req_ready_i.value = 1
            await ReadOnly()
            if int(d.csr_req_valid_o.value):
                self.taken += 1
                if not int(d.rst_ni.value):
                    self.during_reset += 1


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_csr_ereset(dut):
    rng = random.Random(0xC5_00E5)
    tb = CsrTb(dut)
    await tb.start(engine=False)
    sink = Sink(dut)
    assert await tb.wr(qreg(0, 0x00), 0x1234_5600) == OKAY
    assert await tb.wr(0x020, 1) == OKAY
    # forwarded accesses left unanswered, then the engine-only reset
    rd = cocotb.start_soon(tb.rd(0x800))
    wr = cocotb.start_soon(tb.wr(0x804, 5))
    await ClockCycles(dut.clk_i, 20)
    assert sink.taken == 1 and not rd.done() and not wr.done(), "forwarding not outstanding"
    # local traffic in flight across the assertion
    local = [cocotb.start_soon(tb.rd(0x000)) for _ in range(3)]
    local += [cocotb.start_soon(tb.wr(qreg(1, 0x04), i)) for i in range(3)]
    await ClockCycles(dut.clk_i, rng.randrange(1, 4))
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    value, resp = await rd
    assert (value, resp) == (0, SLVERR), f"forwarded read cut by the reset: {value:#x} {resp}"
    assert await wr == SLVERR, "forwarded write cut by the reset"
    for t in local:
        await t  # every access completes (OKAY before the reset, SLVERR in it)
    value, resp = await tb.rd(0x000)
    assert (value, resp) == (0, SLVERR), "local read in reset"
    assert await tb.wr(0x020, 1) == SLVERR, "local write in reset"
    assert await tb.wr(0x900, 1) == SLVERR, "forwarded write in reset"
    await ClockCycles(dut.clk_i, 10)
    assert sink.during_reset == 0, "request offered during the reset"
    sink.task.cancel()
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    tb.engine = EngineModel(dut, rng)
    await ClockCycles(dut.clk_i, 2)
    for off, want in ((qreg(0, 0x00), 0), (0x020, 0), (0x000, 0x4843_4531)):
        value, resp = await tb.rd(off)
        assert (value, resp) == (want, OKAY), f"{off:#x} after the reset: {value:#x} {resp}"
    assert await tb.wr(0x900, 7) == OKAY, "forwarded write after the reset"
    assert tb.engine.log[-1]["addr"] == 0x900 and len(tb.engine.log) == 1, \
        "request of before the reset reached the crossing"
    value, resp = await tb.rd(0x460)
    assert (value, resp) == (0, OKAY), "INJECT after the reset"
