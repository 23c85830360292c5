"""hce_csr throughput: a manager that keeps AW, W and AR valid every cycle and B and R ready
gets one write response and one read response per cycle (independent paths), 2 cycles from the
address handshake; then with random valid gaps and B/R back-pressure every access still
completes with the right data, in order (own cycle-level driver; the bound checker watches the
protocol)."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from csr_tb import OKAY, CsrTb, qreg

N = 200


async def raw_write(d, addr, data):
    await FallingEdge(d.clk_i)
    d.s_axil_awvalid.value = 1
    d.s_axil_awaddr.value = addr
    d.s_axil_wvalid.value = 1
    d.s_axil_wdata.value = data
    d.s_axil_wstrb.value = 0xF
    d.s_axil_bready.value = 1
    aw = w = False
    for _ in range(50):
        await ReadOnly()
        aw |= bool(int(d.s_axil_awready.value))
        w |= bool(int(d.s_axil_wready.value))
        if int(d.s_axil_bvalid.value):
            assert int(d.s_axil_bresp.value) == OKAY
            await FallingEdge(d.clk_i)
            d.s_axil_bready.value = 0
            return
        await FallingEdge(d.clk_i)
        d.s_axil_awvalid.value = int(not aw)
        d.s_axil_wvalid.value = int(not w)
    assert False, "watchdog: single write"


async def raw_read(d, addr):
    await FallingEdge(d.clk_i)
    d.s_axil_arvalid.value = 1
    d.s_axil_araddr.value = addr
    d.s_axil_rready.value = 1
    ar = False
    for _ in range(50):
        await ReadOnly()
        ar |= bool(int(d.s_axil_arready.value))
        if int(d.s_axil_rvalid.value):
            value = int(d.s_axil_rdata.value)
            await FallingEdge(d.clk_i)
            d.s_axil_rready.value = 0
            d.s_axil_arvalid.value = 0
            return value
        await FallingEdge(d.clk_i)
        d.s_axil_arvalid.value = int(not ar)
    assert False, "watchdog: single read"


async def burst(tb, rng, count, p_valid, p_ready):
    """Writes SQ_BASE_LO of queue 0 while reading the two HI registers on the other path;
    returns the cycles, the last value written and the read data in order."""
    d = tb.dut
    writes = [rng.getrandbits(26) << 6 for _ in range(count)]
    idx = {"aw": 0, "w": 0, "ar": 0}
    offer = {"aw": False, "w": False, "ar": False}
    b_i = 0
    last_written = None
    reads = []
    cycles = 0
    while b_i < count or len(reads) < count:
        await FallingEdge(d.clk_i)
        cycles += 1
        assert cycles < 20 * count + 100, "watchdog: back-to-back accesses"
        for ch in offer:
            if not offer[ch] and idx[ch] < count and rng.random() < p_valid:
                offer[ch] = True
        d.s_axil_awvalid.value = int(offer["aw"])
        d.s_axil_awaddr.value = qreg(0, 0)
        d.s_axil_wvalid.value = int(offer["w"])
        d.s_axil_wdata.value = writes[min(idx["w"], count - 1)]
        d.s_axil_wstrb.value = 0xF
        d.s_axil_arvalid.value = int(offer["ar"])
        d.s_axil_araddr.value = qreg(0, 0x0C if idx["ar"] % 2 else 0x04)
        d.s_axil_bready.value = int(rng.random() < p_ready)
        d.s_axil_rready.value = int(rng.random() < p_ready)
        await ReadOnly()
        for ch, ready in (("aw", d.s_axil_awready), ("w", d.s_axil_wready),
                          ("ar", d.s_axil_arready)):
            if offer[ch] and int(ready.value):
                idx[ch] += 1
                offer[ch] = False
        if int(d.s_axil_bvalid.value) and int(d.s_axil_bready.value):
            assert int(d.s_axil_bresp.value) == OKAY, "write response not OKAY"
            last_written = writes[b_i]
            b_i += 1
        if int(d.s_axil_rvalid.value) and int(d.s_axil_rready.value):
            assert int(d.s_axil_rresp.value) == OKAY, "read response not OKAY"
            reads.append(int(d.s_axil_rdata.value))
    await FallingEdge(d.clk_i)
    for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid"):
        getattr(d, name).value = 0
    return cycles, last_written, reads


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_csr_b2b(dut):
    rng = random.Random(0xC5_0002)
    tb = CsrTb(dut)
    await tb.start(master=False)
    # CQ_BASE_HI and SQ_BASE_HI of queue 0 hold known values for the read path
    await raw_write(dut, qreg(0, 0x04), 0x1234)
    await raw_write(dut, qreg(0, 0x0C), 0xBEEF)
    cycles, last, reads = await burst(tb, rng, N, 1.0, 1.0)
    dut._log.info("%d writes and %d reads in %d cycles", N, N, cycles)
    assert cycles <= N + 4, f"{N} back-to-back accesses took {cycles} cycles"
    assert reads == [0xBEEF if i % 2 else 0x1234 for i in range(N)], "read data or order"
    value = await raw_read(dut, qreg(0, 0))
    assert value == last, "last write not applied"
    cycles, last, reads = await burst(tb, rng, N, 0.6, 0.5)
    assert reads == [0xBEEF if i % 2 else 0x1234 for i in range(N)], "read data or order (stalls)"
    value = await raw_read(dut, qreg(0, 0))
    assert value == last, "last write not applied (stalls)"
