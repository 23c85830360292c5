"""One clocked loop that services every testbench component once per cycle.

Each component has drive(cycle) (called just after the rising edge: set inputs for this cycle)
and sample(cycle) (called in the read-only phase of the same cycle: a valid/ready pair seen
high here transfers at the next rising edge). reset() is called while rst_ni is low. One loop
instead of one coroutine per interface keeps the Python cost per cycle low.

Watchdog: the loop fails the test (an exception in its task ends the test as failed) when the
test's cycle budget is used up, when a component reports a hang with fatal(), or when
max_errors errors have been logged, so a hung or broken run never waits out a long timeout.
"""

import logging

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer


def reader(handle):
    """A fast integer read of a signal: the simulator's bit string, without building a
    LogicArray (per-cycle reads were most of the testbench's Python time). X or Z bits raise
    ValueError, which fails the test. Uses the simulator object of the cocotb handle (cocotb
    2.1, pinned in dv/requirements.txt) and falls back to the public value property."""
    sim_obj = getattr(handle, "_handle", None)
    get = getattr(sim_obj, "get_signal_val_binstr", None)
    if get is None:
        return lambda: int(handle.value)

    def read():
        return int(get(), 2)

    return read


class WatchdogError(AssertionError):
    pass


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
        self.stopped = None  # reason, once the watchdog fired
        self.log = logging.getLogger("cocotb.tb")

    def add(self, comp):
        self.components.append(comp)
        return comp

    def error(self, msg):
        self.errors.append(msg)
        if len(self.errors) <= self.max_errors:
            self.log.error("cycle %d: %s", self.cycle, msg)

    def fatal(self, msg):
        """A hang or a broken run: log it and end the test as failed at the end of the cycle."""
        self.error(msg)
        if self.stopped is None:
            self.stopped = msg

    async def start(self):
        """Hold rst_ni low with the clock low for a while, then start the clock."""
        import cocotb

        self.rst_n.value = 0
        self.clk.value = 0
        await Timer(self.period_ps, unit="ps")
        Clock(self.clk, self.period_ps, unit="ps").start(start_high=False)
        cocotb.start_soon(self._run())

    async def _run(self):
        comps = self.components
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1
            if self.in_reset:
                for comp in comps:
                    comp.reset()
            else:
                for comp in comps:
                    comp.drive(self.cycle)
            await ReadOnly()
            if not self.in_reset:
                for comp in comps:
                    comp.sample(self.cycle)
            if self.cycle >= self.watchdog_cycles and self.stopped is None:
                self.fatal(f"watchdog: the test's budget of {self.watchdog_cycles} cycles is "
                           f"used up")
            if len(self.errors) >= self.max_errors and self.stopped is None:
                self.stopped = f"{len(self.errors)} errors"
            if self.stopped is not None:
                raise WatchdogError(f"test stopped at cycle {self.cycle}: {self.stopped}; "
                                    f"{len(self.errors)} errors, first: {self.errors[0]}")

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
        """Wait until cond() holds (checked once per cycle); after max_cycles the test fails
        (a wait that times out is a hang)."""
        edge = RisingEdge(self.clk)
        for _ in range(max_cycles):
            if cond():
                return True
            await edge
        if not cond():
            self.fatal(f"timeout after {max_cycles} cycles waiting for {what}")
            return False
        return True

    async def cycles(self, n):
        edge = RisingEdge(self.clk)
        for _ in range(n):
            await edge

    def check(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
