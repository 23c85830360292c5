"""Cycle watchdog of the Abacus-HCE top-level testbench.

Two limits, both counted in aclk cycles: a total budget for the test body, and a progress
limit (no completion popped for that many cycles while jobs are outstanding: a hang). Either
one ends the test as a failure; a time-out is never a pass."""

from __future__ import annotations

import cocotb
from cocotb.triggers import Event, First
from pyuvm import uvm_component

from hce_timing import aclk_cycles


class HceWatchdogExpired(AssertionError):
    pass


class HceWatchdog(uvm_component):

    def build_phase(self):
        self.clk = None
        self.sb = None
        self.max_cycles = 2_000_000
        self.stall_cycles = 50_000
        self.expired = Event()
        self.reason = ""
        self.cycles = 0
        self._task = None
        self.paused = False

    def attach(self, clk, sb):
        self.clk = clk
        self.sb = sb

    def start(self, max_cycles: int, stall_cycles: int = 50_000):
        self.max_cycles = max_cycles
        self.stall_cycles = stall_cycles
        self.cycles = 0
        self.expired.clear()
        if self._task is not None:
            self._task.cancel()
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        step = 256
        last_done = self.sb.completions
        idle = 0
        while True:
            await aclk_cycles(self.clk, step)
            self.cycles += step
            if self.cycles > self.max_cycles:
                self._expire(f"test body exceeded {self.max_cycles} aclk cycles "
                             f"({self.sb.outstanding()} jobs outstanding)")
                return
            if self.sb.completions != last_done or self.sb.outstanding() == 0 or self.paused:
                last_done = self.sb.completions
                idle = 0
            else:
                idle += step
                if idle >= self.stall_cycles:
                    self._expire(f"no completion for {idle} aclk cycles with "
                                 f"{self.sb.outstanding()} jobs outstanding (hang)")
                    return

    def _expire(self, why: str):
        self.reason = why
        self.logger.error("watchdog: %s", why)
        self.expired.set()

    async def guard(self, coro):
        """Run coro; fail if the watchdog expires first."""
        done = Event()

        async def wrapped():
            try:
                return await coro
            finally:
                done.set()

        task = cocotb.start_soon(wrapped())
        await First(done.wait(), self.expired.wait())
        if done.is_set():
            return await task
        task.cancel()
        raise HceWatchdogExpired(self.reason)
