"""One clocked loop that services every testbench component once per cycle.

Each component has drive(cycle) (called just after the rising edge: set inputs for this cycle)
and sample(cycle) (called in the read-only phase of the same cycle: a valid/ready pair seen
high here transfers at the next rising edge). reset() is called while rst_ni is low. One loop
instead of one coroutine per interface keeps the Python cost per cycle low.
"""

import logging

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer


class CycleLoop:
    def __init__(self, dut, clk, rst_n, period_ps=2500, watchdog_cycles=2_000_000,
                 max_errors=20):
        self.dut = dut
        self.clk = clk
        self.rst_n = rst_n
        self.period_ps = period_ps
        self.components = []
        self.cycle = 0
        self.in_reset = True
        self.errors = []
        self.max_errors = max_errors
        self.watchdog_cycles = watchdog_cycles
        self.log = logging.getLogger("cocotb.tb")

    def add(self, comp):
        self.components.append(comp)
        return comp

    def error(self, msg):
        self.errors.append(msg)
        if len(self.errors) <= self.max_errors:
            self.log.error("cycle %d: %s", self.cycle, msg)

    async def start(self):
        """Hold rst_ni low with the clock low for a while, then start the clock."""
        import cocotb

        self.rst_n.value = 0
        self.clk.value = 0
        await Timer(self.period_ps, unit="ps")
        Clock(self.clk, self.period_ps, unit="ps").start(start_high=False)
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1
            if self.in_reset:
                for comp in self.components:
                    comp.reset()
            else:
                for comp in self.components:
                    comp.drive(self.cycle)
            await ReadOnly()
            if not self.in_reset:
                for comp in self.components:
                    comp.sample(self.cycle)
            if self.cycle == self.watchdog_cycles:
                self.error(f"watchdog: {self.watchdog_cycles} cycles elapsed")

    async def reset(self, cycles=5, mid_cycle=False):
        """Assert rst_ni (asynchronously, between edges when mid_cycle) for `cycles` cycles."""
        if mid_cycle:
            await Timer(self.period_ps // 3, unit="ps")
        self.in_reset = True
        self.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.clk)
        await Timer(self.period_ps // 4, unit="ps")
        self.rst_n.value = 1
        await RisingEdge(self.clk)
        self.in_reset = False

    async def wait_for(self, cond, max_cycles, what):
        """Wait until cond() holds (checked once per cycle); an error after max_cycles."""
        for _ in range(max_cycles):
            if cond():
                return True
            if len(self.errors) >= self.max_errors:
                break
            await RisingEdge(self.clk)
        if not cond():
            self.error(f"timeout after {max_cycles} cycles waiting for {what}")
            return False
        return True

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.clk)

    def check(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
