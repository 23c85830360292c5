"""hce_csr doorbell latency: an SQ_TAIL write whose AW and W are accepted in the same cycle (the
handshake edge, cycle 0) puts the new tail on qcfg_o and pulses sq_tail_wr_o in cycle 2 (input
skid register, then the register write; the queue manager reads the tail from qcfg_o), and B is
valid in cycle 2 as well. Measured for every queue with its own cycle-level driver; the bound
checker watches the protocol. Together with the queue manager's 1 cycle from the new tail to
AR valid (test_qm_prefetch), the SQ_TAIL write handshake to the descriptor AR is 3 cycles."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from csr_tb import NQ, OKAY, CsrTb, qcfg, qreg

TAIL_LAT = 2  # AW/W handshake to the new tail on qcfg_o
B_LAT = 2  # AW/W handshake to BVALID


async def doorbell(d, q, tail):
    """Offers AW and W together; returns (tail cycle, pulse cycle, B cycle) counted from the
    handshake cycle."""
    await FallingEdge(d.clk_i)
    d.s_axil_awvalid.value = 1
    d.s_axil_awaddr.value = qreg(q, 0x14)
    d.s_axil_wvalid.value = 1
    d.s_axil_wdata.value = tail
    d.s_axil_wstrb.value = 0xF
    d.s_axil_bready.value = 1
    hs = None
    got = {}
    for cycle in range(40):
        await ReadOnly()
        if hs is None:
            assert int(d.s_axil_awready.value) and int(d.s_axil_wready.value), \
                "AW and W not accepted together by an idle subordinate"
            hs = cycle
        t = cycle - hs
        if "tail" not in got and qcfg(d, q)["sq_tail"] == tail:
            got["tail"] = t
        if "pulse" not in got and (int(d.sq_tail_wr_o.value) >> q) & 1:
            got["pulse"] = t
        if "b" not in got and int(d.s_axil_bvalid.value):
            assert int(d.s_axil_bresp.value) == OKAY, "doorbell answered with an error"
            got["b"] = t
        if len(got) == 3:
            await FallingEdge(d.clk_i)
            d.s_axil_bready.value = 0
            return got["tail"], got["pulse"], got["b"]
        await FallingEdge(d.clk_i)
        if cycle == hs:
            d.s_axil_awvalid.value = 0
            d.s_axil_wvalid.value = 0
    assert False, f"watchdog: doorbell of queue {q} ({got})"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_csr_doorbell(dut):
    rng = random.Random(0xC5_000A)
    tb = CsrTb(dut)
    await tb.start(master=False)
    for q in range(NQ):
        tail = rng.randrange(1, 1 << 12)
        t_tail, t_pulse, t_b = await doorbell(dut, q, tail)
        dut._log.info("queue %d: SQ_TAIL handshake to tail on qcfg_o %d, doorbell pulse %d,"
                      " BVALID %d cycles", q, t_tail, t_pulse, t_b)
        assert t_tail == TAIL_LAT, f"queue {q}: tail after {t_tail} cycles"
        assert t_pulse == t_tail, f"queue {q}: pulse after {t_pulse} cycles"
        assert t_b == B_LAT, f"queue {q}: B after {t_b} cycles"
