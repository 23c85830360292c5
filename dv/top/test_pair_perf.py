"""test_pair_perf: dual-lane SHA-256 rate at the top level (target: two 512-bit blocks per
72 eclk cycles or fewer per core whenever two eligible jobs are queued).

Many 4 KiB SHA-256 jobs on every queue (at least eight not yet started over the whole
measurement), 20-cycle memory, no backpressure. Measured on the engine side by the lane
monitor, in eclk cycles (it counts eclk rising edges): every CORE_BLOCK command handshake on
each cluster's core-command channel, with its lane mask. The measurement window runs from the
first cycle in which every lane of every core holds a job (or, if that never happens, from the
first cycle after 4,000 eclk in which every core holds one, so that a dispatcher that does not
pair gets its figure printed as a miss) to the first cycle after it in which fewer than eight
submitted jobs have not yet been taken by a core. Per core, the span from its
first to its last CORE_BLOCK handshake inside the window is divided by the two-block units
issued after the first (a paired command counts one, a single-lane command one half); the
figure is the sum of the spans over the sum of the units, and the worst core is printed too.
The core queues one command beyond the one it runs, so in a run of blocks a handshake marks the
start of the previous block: the interval between handshakes is the interval between block
starts, job changes and refills included.

Rule (Makefile header): at Datacenter-RoT a miss prints MISS and fails the test; on
Secure-boot (one core) the figure is printed with the Datacenter-RoT target and INFO."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from hce_lane_base_test import HceLaneBaseTest
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs

LIMIT = 72
LIMIT_2R = 40  # with two SHA-2 rounds per cycle (datacenter_rot_2r)
MIN_QUEUED = 8
MEM_LAT = 18   # 20 cycles handshake to handshake (see test_latency)


@pyuvm.test()
class test_pair_perf(HceLaneBaseTest):
    SEED = 855
    MAX_CYCLES = 400_000

    async def main(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(MEM_LAT, MEM_LAT), wr=(MEM_LAT, MEM_LAT))
        mem.set_backpressure(0, 0, 0, 0, 0)
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        lanes = 2 * self.cfg.num_cores
        njobs = 4 * lanes + MIN_QUEUED
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, irq_mode=False)
        items = []
        for k in range(njobs):
            it = make_item(rng, k % nq, "sha256", 4096)
            it.out_len = 0
            it.src_offset = 0
            items.append(it)
        mon = self.lanemon
        self.window = [None, None]
        watch = cocotb.start_soon(self.watch_window(items))
        # every job in its SQ before the engine may start, so the queues are full from the
        # first launch on
        await env.driver.enable_engine(False)
        await self.run_seqs([HceSeqJobs(f"perf{q}", items=[it for it in items if it.queue == q])
                             for q in range(nq)])
        await self.wait_until(lambda: env.driver.pending() == 0 and
                              all(it.expect is not None for it in items), 20_000)
        await self.wait_until(lambda: all(sw.doorbell_written_abs == sw.sq_tail_abs
                                          for sw in env.driver.qs.values()), 5_000)
        await env.driver.enable_engine(True)
        await self.wait_done()
        watch.cancel()
        t0, t1 = self.window
        if t0 is None or t1 is None:
            env.sb.error(f"dual-lane rate: no measurement window (every lane busy from eclk "
                         f"{t0}, fewer than {MIN_QUEUED} waiting from eclk {t1})")
            return
        spans = []
        units = []
        per_core = []
        unpaired = 0
        for c in range(self.cfg.num_cores):
            log = [(cy, m) for cy, m in mon.block_log.get(c, []) if t0 <= cy <= t1]
            if len(log) < 2:
                continue
            span = log[-1][0] - log[0][0]
            u = sum(1.0 if m == 3 else 0.5 for _, m in log[1:])
            unpaired += sum(1 for _, m in log if m != 3)
            spans.append(span)
            units.append(u)
            per_core.append(span / u if u else float("inf"))
        if not units or not sum(units):
            env.sb.error("dual-lane rate: no CORE_BLOCK command inside the window")
            return
        fig = sum(spans) / sum(units)
        worst = max(per_core)
        limit = LIMIT_2R if getattr(self.cfg, "sha2_rounds_per_cycle", 1) == 2 else LIMIT
        met = fig <= limit
        verdict = "PASS" if met else "MISS"
        if self.small:
            verdict = f"INFO ({verdict} against the Datacenter-RoT target)"
        self.record_perf(f"dual_lane_sha256_eclk_per_2_blocks={fig:.2f} target<={limit} "
                         f"{verdict} worst_core={worst:.2f} window_eclk=[{t0},{t1}] "
                         f"two_block_units={sum(units):.1f} single_lane_blocks={unpaired} "
                         f"jobs={njobs} (engine-side eclk count of CORE_BLOCK handshakes)")
        if not met and not self.small:
            env.sb.error(f"dual-lane SHA-256: {fig:.2f} eclk per two blocks per core > "
                         f"{limit}: MISS")

    async def watch_window(self, items):
        """Start of the window: every lane busy; end: fewer than MIN_QUEUED submitted jobs not
        yet taken by a core."""
        mon = self.lanemon
        lanes = 2 * self.cfg.num_cores
        while True:
            await RisingEdge(self.env.dut.eclk)
            if self.window[0] is None:
                cores = {c for (c, _l), e in mon.lane_job.items() if e is not None}
                if mon.lanes_busy() == lanes or (mon.cycle > 4000 and
                                                 len(cores) == self.cfg.num_cores):
                    self.window[0] = mon.cycle
                continue
            started = sum(1 for it in items if mon.runs.get(it.tag))
            if len(items) - started < MIN_QUEUED:
                self.window[1] = mon.cycle
                return
