"""hce_csr under an engine-domain reset (rst_ni low, port_rst_ni high): a forwarded read and a
forwarded write whose requests were taken and never answered complete with SLVERR (read data 0);
local reads and writes while the registers are in reset answer SLVERR with data 0 and no effect;
back-to-back accesses in flight across the reset assertion all complete; no request leaves on
csr_req during the reset; after the release the registers hold their reset values and local
and forwarded accesses answer normally."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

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
    # as hce_reset: the guard's acknowledge, then the register reset
    dut.rst_ack_i.value = 1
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
    dut.rst_ack_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    tb.engine = EngineModel(dut, rng)
    await ClockCycles(dut.clk_i, 4)
    for off, want in ((qreg(0, 0x00), 0), (0x020, 0), (0x000, 0x4843_4531)):
        value, resp = await tb.rd(off)
        assert (value, resp) == (want, OKAY), f"{off:#x} after the reset: {value:#x} {resp}"
    assert await tb.wr(0x900, 7) == OKAY, "forwarded write after the reset"
    assert tb.engine.log[-1]["addr"] == 0x900 and len(tb.engine.log) == 1, \
        "request of before the reset reached the crossing"
    value, resp = await tb.rd(0x460)
    assert (value, resp) == (0, OKAY), "INJECT after the reset"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_csr_ereset_busy(dut):
    """B and R registers held occupied (BREADY and RREADY low) across the whole engine-only
    reset, with a second write and a second read taken into the skid buffers before it: the
    first ones keep their OKAY responses, the second ones answer SLVERR (read data 0) after
    the release and never reach the registers (the written register keeps its reset value)."""
    tb = CsrTb(dut)
    await tb.start(master=False)
    d = dut
    reg = qreg(1, 0x04)

    # Signals are driven after a falling edge and sampled before the next rising edge, at
    # which the handshake happens.
    async def put(valid, ready, sigs):
        await FallingEdge(d.clk_i)
        for name, value in sigs.items():
            getattr(d, name).value = value
        getattr(d, valid).value = 1
        while True:
            await ReadOnly()
            hs = int(getattr(d, ready).value)
            await RisingEdge(d.clk_i)
            await FallingEdge(d.clk_i)
            if hs:
                break
        getattr(d, valid).value = 0

    async def write(addr, data):
        aw = cocotb.start_soon(put("s_axil_awvalid", "s_axil_awready", {"s_axil_awaddr": addr}))
        await put("s_axil_wvalid", "s_axil_wready", {"s_axil_wdata": data, "s_axil_wstrb": 0xF})
        await aw

    async def read(addr):
        await put("s_axil_arvalid", "s_axil_arready", {"s_axil_araddr": addr})

    async def take(valid, ready, fields):
        await FallingEdge(d.clk_i)
        getattr(d, ready).value = 1
        while True:
            await ReadOnly()
            got = None
            if int(getattr(d, valid).value):
                got = tuple(int(getattr(d, f).value) for f in fields)
            await RisingEdge(d.clk_i)
            await FallingEdge(d.clk_i)
            if got is not None:
                break
        getattr(d, ready).value = 0
        return got

    d.s_axil_bready.value = 0
    d.s_axil_rready.value = 0
    await write(reg, 0x1100)
    await write(reg, 0x2200)
    await read(0x000)
    await read(reg)
    await ClockCycles(d.clk_i, 5)
    assert int(d.s_axil_bvalid.value) and int(d.s_axil_rvalid.value), "B and R not occupied"
    assert int(d.s_axil_bresp.value) == OKAY and int(d.s_axil_rresp.value) == OKAY, \
        f"first responses before the reset: B {d.s_axil_bresp.value} R {d.s_axil_rresp.value}"
    # engine-only reset as hce_reset sequences it
    await FallingEdge(d.clk_i)
    d.rst_ack_i.value = 1
    d.rst_ni.value = 0
    await ClockCycles(d.clk_i, 12)
    await FallingEdge(d.clk_i)
    d.rst_ack_i.value = 0
    await ClockCycles(d.clk_i, 2)
    await FallingEdge(d.clk_i)
    d.rst_ni.value = 1
    await ClockCycles(d.clk_i, 20)
    assert (await take("s_axil_bvalid", "s_axil_bready", ("s_axil_bresp",))) == (OKAY,), \
        "write answered before the reset"
    assert (await take("s_axil_bvalid", "s_axil_bready", ("s_axil_bresp",))) == (SLVERR,), \
        "write held behind an occupied B register across the reset: SLVERR expected"
    r1 = await take("s_axil_rvalid", "s_axil_rready", ("s_axil_rresp", "s_axil_rdata"))
    assert r1 == (OKAY, 0x4843_4531), f"read answered before the reset: {r1}"
    r2 = await take("s_axil_rvalid", "s_axil_rready", ("s_axil_rresp", "s_axil_rdata"))
    assert r2 == (SLVERR, 0), f"read held behind an occupied R register: {r2}"
    await ClockCycles(d.clk_i, 4)
    assert not int(d.s_axil_bvalid.value) and not int(d.s_axil_rvalid.value)
    # the doomed write did not reach the register; the port runs normally again
    await read(reg)
    r3 = await take("s_axil_rvalid", "s_axil_rready", ("s_axil_rresp", "s_axil_rdata"))
    assert r3 == (OKAY, 0), f"register after the reset: {r3} (the doomed write reached it?)"
    await write(reg, 0x3300)
    assert (await take("s_axil_bvalid", "s_axil_bready", ("s_axil_bresp",))) == (OKAY,)
    await read(reg)
    r4 = await take("s_axil_rvalid", "s_axil_rready", ("s_axil_rresp", "s_axil_rdata"))
    assert r4 == (OKAY, 0x3300), f"write after the reset: {r4}"
