"""Base test of the Abacus-HCE top level: builds the environment, starts the clocks, resets
both domains, checks the reset state, enables the engine and interrupts, runs the test body
under the watchdog and fails on any scoreboard, protocol or model error."""

from __future__ import annotations

import os

import cocotb
from cocotb.triggers import ClockCycles, Timer
from pyuvm import ConfigDB, uvm_test

import hce_tlm as tlm
from hce_env import HceEnv
from hce_timing import aclk_cycles


class HceBaseTest(uvm_test):
    SEED = 1
    MAX_CYCLES = 400_000      # aclk cycles for the body (watchdog)
    STALL_CYCLES = 40_000     # aclk cycles without a completion while jobs are outstanding

    def build_phase(self):
        # TEST_SEED (make) overrides the test's fixed seed for extra random runs
        self.SEED = int(os.environ.get("HCE_TEST_SEED") or self.SEED)
        ConfigDB().set(None, "*", "seed", self.SEED)
        self.env = HceEnv("env", self)
        self.perf = []

    @property
    def cfg(self):
        return self.env.cfg

    @property
    def small(self) -> bool:
        return self.env.cfg.name == "secure_boot"

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        dut = env.dut
        # Registers start from random values: drive the resets high first so that the
        # assertion below is a real falling edge for every asynchronous reset.
        dut.aresetn.value = 1
        dut.eresetn.value = 1
        env.tie_inputs()
        await Timer(1, unit="ns")
        dut.aresetn.value = 0
        dut.eresetn.value = 0
        await Timer(1, unit="ns")
        env.start_clocks()
        await env.reset()
        errs = await env.check_idle_after_reset()
        for e in errs:
            env.sb.error(e)
        await env.init_after_reset()
        env.watchdog.start(self.MAX_CYCLES, self.STALL_CYCLES)
        await env.watchdog.guard(self.body())
        # Software may pop a record as soon as it is in memory, before its BRESP; the engine
        # moves CQ_TAIL and frees the job only after that response, so the end-of-test state
        # is read once every write response has been sent (up to 20,000 cycles), plus 50.
        mem = env.mem_agent.mem
        for _ in range(1250):
            if not mem.pending_b:
                break
            await aclk_cycles(dut.aclk, 16)
        if mem.pending_b:
            env.sb.error(f"{len(mem.pending_b)} write responses still pending at the end")
        await ClockCycles(dut.aclk, 50)
        for e in await env.check_quiescent():
            env.sb.error(e)
        n = env.sb.openssl_check()
        self.logger.info("openssl dgst cross-checked %d digests; hash model: %s", n,
                         tlm.hash_model_source())
        if tlm.hash_model_source() != "hce_hash_model":
            env.sb.error("the project's hash model (hce_hash_model) did not load: the model "
                         "digests would be hashlib's, and the independent check cannot run")
        self.write_perf()
        errs = env.collect_errors()
        sb = env.sb
        self.logger.info("%s: %d completions, %d digests checked, status %s", type(self).__name__,
                         sb.completions, sb.checked_digests, dict(sb.status_count))
        if errs:
            for e in errs[:60]:
                self.logger.error(e)
            raise AssertionError(f"{len(errs)} errors; first: {errs[0]}")
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def record_perf(self, line: str):
        self.perf.append(line)
        self.logger.info("PERF %s", line)

    def write_perf(self):
        path = os.environ.get("HCE_PERF_FILE")
        if not path or not self.perf:
            return
        with open(path, "a", encoding="utf-8") as f:
            for line in self.perf:
                f.write(f"{type(self).__name__} cfg={self.cfg.name} {line}\n")

    # -- helpers for test bodies ----------------------------------------------------------------
    async def setup_queues(self, queues, **kw):
        for q in queues:
            await self.env.driver.setup_queue(q, **kw)

    async def run_seqs(self, seqs):
        """Start the sequences concurrently on the sequencer and wait for all of them."""
        tasks = [cocotb.start_soon(s.start(self.env.seqr)) for s in seqs]
        for t in tasks:
            await t

    async def wait_done(self):
        await self.env.wait_all_done()
