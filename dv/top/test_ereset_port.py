"""test_ereset_port: eresetn alone asserted while read and write bursts are outstanding on the
AXI4 port, with the memory (an interconnect that is not reset) going on answering them.

Rules: doc/integration.rst (a reset of either domain clears the whole block: jobs in flight
are dropped without completion, the engine comes back idle with every queue disabled and every
register at its reset value), AXI4 (an offered AR, AW or W stays valid with a stable payload
until taken; R and B only for outstanding IDs), and the port guard of the write DMA and port
mux: eresetn is a request that the guard serves before the internal reset asserts (it stops
granting and acknowledges once everything granted is offered on the port), so the port rules
apply from the guard's acknowledge on: the AR and AW handshakes already offered complete, no W
beat of an accepted burst is left to be sent with strobes (WSTRB 0 otherwise), R and B of
every transaction outstanding at the acknowledge are taken and dropped, and no new AR (AW) is
granted before every R (B) of those has come in. The memory model checks all of that
on the port (HceAxiMem.start_port_monitor, mark_manager_reset) besides the bound protocol
checkers; then a batch of fresh jobs on fresh rings must complete correctly."""

import random

import cocotb
import pyuvm

from hce_base_test import HceBaseTest
from hce_seq_qctl import wait_until
from hce_seq_random import HceSeqRandom
from hce_timing import aclk_cycles


@pyuvm.test()
class test_ereset_port(HceBaseTest):
    SEED = 808
    MAX_CYCLES = 500_000

    def drop_jobs(self):
        cocotb.start_soon(self.drop_at_ack())

    async def drop_at_ack(self):
        """The jobs are dropped at the guard's acknowledge, where the internal reset asserts,
        and not at eresetn: until then the port takes what was granted before the request, so
        a write burst whose AW was taken before eresetn may complete with its data (doc/axi.rst,
        Reset, step 2) and is checked against its job's buffer. Writes reported after the
        acknowledge belong to transactions issued after it and must go to live buffers."""
        env = self.env
        await env.mark_port_reset()
        env.sb.drop_all()
        env.driver.forget_queues()

    async def traffic(self, rng, count, max_len, algs=None):
        env = self.env
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3, irq_mode=rng.random() < 0.5)
        kw = {"algs": algs} if algs else {}
        await self.run_seqs([HceSeqRandom(f"t{q}", queue=q, count=count, max_len=max_len,
                                          rng=rng, **kw) for q in range(nq)])

    async def body(self):
        env = self.env
        dut = env.dut
        mem = env.mem_agent.mem
        rng = random.Random(self.SEED)
        mem.start_port_monitor()
        # long responses and a slow W channel: reads, write bursts and W beats pending at once
        mem.set_latency(rd=(60, 200), wr=(60, 200))
        mem.set_backpressure(0.1, 0.2, 0.2, 0.5, 0.2)
        mem.reorder = True
        count = 2 if self.small else 3
        await self.traffic(rng, count, 4000, algs=("shake256", "shake128", "sha256", "sha512",
                                                   "sha3_256"))
        env.watchdog.paused = True
        # the reset point: reads outstanding and a write burst open (AW taken, W beats due)

        def busy():
            hs = mem.hs
            return hs["ar"] - hs["rlast"] >= 2 and hs["aw"] - hs["b"] >= 1 and \
                mem._offer["w"] is not None
        found = await wait_until(env, busy, 60_000, step=1)
        if not found:
            env.sb.error("no cycle with reads outstanding and a write burst open: the reset "
                         "case was not exercised")
        env.driver.stop_all()
        hs = dict(mem.hs)
        self.logger.info("eresetn with %d reads and %d writes outstanding (%d completions "
                         "so far)", hs["ar"] - hs["rlast"], hs["aw"] - hs["b"],
                         env.sb.completions)
        await env.reset(("e",), cycles=rng.randint(5, 30), on_assert=self.drop_jobs,
                        mem_port=False)
        if not await wait_until(env, lambda: mem.mgr_reset is not None, 2_000):
            env.sb.error("the port guard did not acknowledge the engine reset request")
            return
        mr = mem.mgr_reset
        self.logger.info("at the reset: %d AR and %d AW taken or offered, %d reads and %d "
                         "writes outstanding", mr["ar"], mr["aw"], mr["rd_out"], mr["wr_out"])
        if not await wait_until(env, mem.old_transactions_done, 20_000):
            env.sb.error(f"20,000 cycles after the reset the manager has not taken every "
                         f"response of the transactions outstanding at it: last R beats "
                         f"{mem.hs['rlast']} of {mr['ar']}, B {mem.hs['b']} of {mr['aw']}")
        await aclk_cycles(dut.aclk, 200)
        for e in await env.check_idle_after_reset():
            env.sb.error(f"after eresetn: {e}")
        if mem.post_reset_strobed:
            self.logger.error("strobed W beats of old bursts after the reset: %s",
                              mem.post_reset_strobed[:8])
        await env.init_after_reset()
        env.watchdog.paused = False
        # fresh jobs on fresh rings, the memory back to moderate latency
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        await self.traffic(rng, count, 2000)
        await self.wait_done()
        if mem._rd_pending:
            env.sb.error(f"{len(mem._rd_pending)} read bursts never fully answered (the "
                         f"manager did not take their R beats)")
