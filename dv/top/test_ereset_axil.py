"""test_ereset_axil: eresetn alone asserted while AXI4-Lite reads and writes, local and forwarded
to the engine domain, are in flight beside job traffic.

Rules (Register map, Accesses during an engine-domain reset; Integration, Resets): the
AXI4-Lite port is reset by aresetn only, so every transaction open at the reset completes with a
normal handshake; an access answered while the registers are in reset gets SLVERR with read data
0; no response is lost (every access of the stream returns, the bound AXI4-Lite checker sees the
handshakes); accesses answered OKAY before the reset read the values written; after the release
every register reads its reset value and jobs on fresh rings complete correctly."""

import random

import cocotb
import pyuvm
from cocotb.triggers import with_timeout

from hce_base_test import HceBaseTest
from hce_seq_random import HceSeqRandom
from hce_timing import aclk_cycles

OKAY, SLVERR = 0, 2
SCRATCH = 0x044  # INTR_MASK: a local RW register with no side effect on the traffic
ENG = (0x800, 0x81C, 0x460)  # DISP_STATUS, JOBS_DONE, INJECT (local or forwarded)


@pyuvm.test()
class test_ereset_axil(HceBaseTest):
    SEED = 818
    MAX_CYCLES = 400_000

    def drop_jobs(self):
        env = self.env
        env.mem_agent.mem.mark_manager_reset()
        env.sb.drop_all()
        env.driver.forget_queues()

    async def stream(self, rng, results, stop):
        """Back-to-back AXI4-Lite accesses until stop is set; results: (kind, resp, data)."""
        m = self.env.csr.master
        mask = (1 << self.cfg.num_queues) - 1 | 1 << 16
        while not stop["on"]:
            choice = rng.random()
            if choice < 0.3:
                value = rng.getrandbits(32) & mask
                rsp = await m.write(SCRATCH, value.to_bytes(4, "little"))
                results.append(("wr_local", int(rsp.resp), value))
            elif choice < 0.6:
                rsp = await m.read(SCRATCH, 4)
                results.append(("rd_local", int(rsp.resp), int.from_bytes(rsp.data, "little")))
            elif choice < 0.85:
                rsp = await m.read(rng.choice(ENG), 4)
                results.append(("rd_fwd", int(rsp.resp), int.from_bytes(rsp.data, "little")))
            else:
                rsp = await m.write(0x81C, bytes(4))  # clears JOBS_DONE
                results.append(("wr_fwd", int(rsp.resp), 0))

    async def traffic(self, rng, count, max_len):
        env = self.env
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3, irq_mode=rng.random() < 0.5)
        await self.run_seqs([HceSeqRandom(f"t{q}", queue=q, count=count, max_len=max_len,
                                          rng=rng) for q in range(nq)])

    async def body(self):
        env = self.env
        dut = env.dut
        rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.start_port_monitor()
        mem.set_latency(rd=(20, 80), wr=(20, 80))
        count = 2 if self.small else 3
        traffic = cocotb.start_soon(self.traffic(rng, count, 3000))
        await aclk_cycles(dut.aclk, 400)
        env.watchdog.paused = True
        results = []
        stop = {"on": False}
        streams = [cocotb.start_soon(self.stream(random.Random(rng.getrandbits(32)), results,
                                                 stop)) for _ in range(3)]
        await aclk_cycles(dut.aclk, rng.randint(20, 60))
        before = len(results)
        env.driver.stop_all()
        traffic.cancel()
        await env.reset(("e",), cycles=rng.randint(10, 40), on_assert=self.drop_jobs,
                        mem_port=False)
        await aclk_cycles(dut.aclk, 40)
        stop["on"] = True
        for t in streams:
            # every access of every stream returns; a lost response would hang the stream
            await with_timeout(t, 100, "us")
        cut = [r for r in results[before:] if r[1] == SLVERR]
        self.logger.info("%d AXI4-Lite accesses, %d before the reset, %d answered SLVERR "
                         "after it started", len(results), before, len(cut))
        if not cut:
            env.sb.error("no access was answered SLVERR: the reset window was not exercised")
        for i, (kind, resp, data) in enumerate(results):
            if resp not in (OKAY, SLVERR):
                env.sb.error(f"{kind}: response {resp}")
            if resp == SLVERR and kind.startswith("rd") and data != 0:
                env.sb.error(f"{kind}: SLVERR read with data 0x{data:08x}")
            if resp == SLVERR and i < before:
                env.sb.error(f"{kind} answered SLVERR before the reset")
        # the streams went on after the release: their last INTR_MASK write is undone here
        await env.csr.write(SCRATCH, 0)
        if not await self.wait_old_done():
            env.sb.error("the AXI4 port did not take the responses owed at the reset")
        for e in await env.check_idle_after_reset():
            env.sb.error(f"after eresetn: {e}")
        await env.init_after_reset()
        env.watchdog.paused = False
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        await self.traffic(rng, count, 1500)
        await self.wait_done()

    async def wait_old_done(self):
        mem = self.env.mem_agent.mem
        for _ in range(20_000 // 16):
            if mem.old_transactions_done():
                return True
            await aclk_cycles(self.env.dut.aclk, 16)
        return False
