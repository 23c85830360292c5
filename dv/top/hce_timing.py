"""Cycle waits of the Abacus-HCE top-level testbench.

cocotb's ClockCycles resumes its task on every clock edge, so a task that waits long stretches
costs one callback per cycle. aclk_cycles waits with one timer to the middle of the last cycle
and the rising edge after it: two callbacks, the same end point (the n-th rising edge)."""

from __future__ import annotations

from cocotb.triggers import ClockCycles, RisingEdge, Timer

ACLK_PS = 2000  # 500 MHz
ECLK_PS = 2500  # 400 MHz


async def aclk_cycles(clk, n: int) -> None:
    """Wait for the n-th rising edge of aclk (clk) from now."""
    if n <= 2:
        await ClockCycles(clk, n)
        return
    await Timer(n * ACLK_PS - ACLK_PS // 2, unit="ps")
    await RisingEdge(clk)
