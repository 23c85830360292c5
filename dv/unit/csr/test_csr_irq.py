"""hce_csr interrupts: cq_irq_i pulses set INTR_RAW bits, an error record sets bit 16;
INTR_STATUS is RAW & MASK and drives irq_cq_o / irq_err_o; writing 1 clears a RAW bit (0 leaves
it), a pulse in the same cycle as the clear wins, masked bits never raise a line."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from csr_tb import INTR_BITS, NQ, OKAY, CsrTb


async def pulse(dut, name, value):
    await FallingEdge(dut.clk_i)
    getattr(dut, name).value = value
    await FallingEdge(dut.clk_i)
    getattr(dut, name).value = 0


async def lines(dut):
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    await ReadOnly()
    return int(dut.irq_cq_o.value) | int(dut.irq_err_o.value) << 16


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_csr_irq(dut):
    rng = random.Random(0xC5_0003)
    tb = CsrTb(dut)
    await tb.start()
    raw = 0
    mask = 0
    for _ in range(40):
        action = rng.randrange(4)
        if action == 0:
            bits = rng.getrandbits(NQ)
            await pulse(dut, "cq_irq_i", bits)
            raw |= bits
        elif action == 1:
            await pulse(dut, "err_rec_valid_i", 1)
            raw |= 1 << 16
        elif action == 2:
            clear = rng.getrandbits(32)
            assert await tb.wr(0x040, clear) == OKAY
            raw &= ~clear
        else:
            mask = rng.getrandbits(32) & INTR_BITS
            assert await tb.wr(0x044, mask) == OKAY
        got, _ = await tb.rd(0x040)
        assert got == raw & INTR_BITS, f"INTR_RAW {got:#x}, expected {raw & INTR_BITS:#x}"
        got, _ = await tb.rd(0x048)
        assert got == raw & mask, f"INTR_STATUS {got:#x}, expected {raw & mask:#x}"
        assert await lines(dut) == raw & mask, "irq lines differ from INTR_STATUS"
    # a CQ pulse before, with or after the write-1-to-clear of the same bit
    assert await tb.wr(0x044, INTR_BITS) == OKAY
    assert await tb.wr(0x040, INTR_BITS) == OKAY
    seen = {"same": 0, "before": 0, "after": 0}
    for delay in range(8):
        cycle = {"n": 0, "apply": None, "pulse": None}

        async def watch():
            regs = dut.u_csr.u_regs
            while cycle["apply"] is None or cycle["pulse"] is None:
                await FallingEdge(dut.clk_i)
                await ReadOnly()
                cycle["n"] += 1
                if int(regs.wr_apply.value) and int(regs.wr_addr_i.value) == 0x040:
                    cycle["apply"] = cycle["n"]
                if int(dut.cq_irq_i.value) & 1:
                    cycle["pulse"] = cycle["n"]

        mon = cocotb.start_soon(watch())
        task = cocotb.start_soon(tb.wr(0x040, 1))
        for _ in range(delay):
            await FallingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.cq_irq_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.cq_irq_i.value = 0
        await task
        await mon
        got, _ = await tb.rd(0x040)
        if cycle["pulse"] < cycle["apply"]:
            seen["before"] += 1
            assert got == 0, "pulse before the clear survived it"
        else:
            seen["same" if cycle["pulse"] == cycle["apply"] else "after"] += 1
            assert got == 1, "pulse with or after the clear was lost"
            assert await tb.wr(0x040, 1) == OKAY
    dut._log.info("pulse versus clear: %s", seen)
    assert all(seen.values()), f"not every ordering exercised: {seen}"
