"""test_reset_under_traffic: with jobs in flight on every queue, assert eresetn alone, then
aresetn alone, then both (asynchronously, off the clock edge). After each reset the engine
must be idle with every queue disabled, must write nothing for the jobs it dropped (no record
and no data write after the reset: any such write is a stray write), and must then run fresh
traffic on freshly programmed rings correctly. The memory's port is reset with the engine's
bus side, as the SoC interconnect would be."""

import random

import cocotb
import pyuvm

from hce_base_test import HceBaseTest
from hce_seq_random import HceSeqRandom
from hce_timing import aclk_cycles


@pyuvm.test()
class test_reset_under_traffic(HceBaseTest):
    SEED = 505
    MAX_CYCLES = 800_000

    async def traffic(self, rng, count, max_len, sq_log2):
        env = self.env
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=sq_log2, cq_log2=sq_log2,
                                         irq_mode=rng.random() < 0.5)
        seqs = [HceSeqRandom(f"t{q}", queue=q, count=count, max_len=max_len, rng=rng)
                for q in range(nq)]
        await self.run_seqs(seqs)

    def drop_jobs(self):
        """At the internal reset: jobs in flight get no completion, and any later write into
        their rings or buffers is a stray write."""
        if self.e_only:
            # the port guard serves eresetn before the internal reset: what was granted before
            # the request still reaches memory, and the port rules apply from its acknowledge on
            cocotb.start_soon(self.drop_at_ack())
        else:
            self.env.sb.drop_all()
            self.env.driver.forget_queues()

    async def drop_at_ack(self):
        await self.env.mark_port_reset()
        self.env.sb.drop_all()
        self.env.driver.forget_queues()

    async def body(self):
        env = self.env
        rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.start_port_monitor()
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        count = 3 if self.small else 6
        for domains in (("e",), ("a",), ("a", "e")):
            await self.traffic(rng, count, 4000, 3)
            await aclk_cycles(env.dut.aclk, rng.randint(300, 1500))
            in_flight = env.sb.outstanding()
            self.logger.info("reset %s with %d jobs outstanding", "+".join(domains), in_flight)
            if in_flight == 0:
                env.sb.error(f"reset {domains}: no job in flight, the case was not exercised")
            env.driver.stop_all()
            for _ in range(100):
                if env.csr.master.idle():
                    break
                await aclk_cycles(env.dut.aclk, 4)
            env.watchdog.paused = True
            self.e_only = "a" not in domains
            await env.reset(domains, cycles=rng.randint(5, 40), on_assert=self.drop_jobs,
                            mem_port="a" in domains)
            await aclk_cycles(env.dut.aclk, 200)
            for e in await env.check_idle_after_reset():
                env.sb.error(f"after reset {'+'.join(domains)}: {e}")
            await env.init_after_reset()
            env.watchdog.paused = False
            # clean operation on fresh rings
            await self.traffic(rng, count, 1500, 3)
            await self.wait_done()
