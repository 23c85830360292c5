"""test_vfy_perf: the rate figures of the recompute option (datacenter_rot_verify;
doc/units/verify.rst; the requirements' dual-lane SHA-256 and SHAKE256 targets), each measured
in the same build first with every queue unverified and then with every queue VERIFY.

Dual lane (as test_pair_perf measures): 40 queued 4 KiB SHA-256 jobs over the eight queues,
all in their SQs before the engine is enabled, 20-cycle memory, no back-pressure. From the
CORE_BLOCK command handshakes (engine side, eclk): the window runs from the first cycle in
which every lane is busy (lane_busy_o; or the first after 4,000 eclk with every core busy) to
the first cycle after it in which fewer than eight submitted jobs have not yet started; per
core the span from its first to its last CORE_BLOCK inside the window over the two-block units
issued after the first (a paired command one, a single-lane command a half); the figure is the
sum of the spans over the sum of the units. Unverified: target <= 72 eclk per two blocks per
core, a miss fails (the unverified figure unchanged). VERIFY: INFO, printed with the job rate
(eclk per two blocks of distinct jobs: each verified block runs twice).
SHAKE256: 16 queued 4 KiB SHAKE256 jobs, 100-cycle memory: eclk per 1088-bit block per core
inside a run (per core and run, the span from its first to its last CORE_BLOCK over the blocks
after the first) and over the window in which every core is busy (job changes and each job's
first read included), and the share of aclk cycles with RVALID && RREADY in that window (the
copies read the source a second time until the one read stream is built): all INFO in both
builds. The requirements' SHAKE256 figure (<= 28 eclk per block) is measured at the cluster
bench (make -C dv/unit/cluster perf); the top level has no pass/fail quantity for it, so none
is chosen here.
PERF lines: dual_lane_sha256_eclk_per_2_blocks_{plain,verify}=..., shake256_eclk_per_block_
{plain,verify}=..., read_valid_{plain,verify}=..."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs
from hce_vfy_base_test import HceVfyBaseTest

LIMIT_PAIR = 72
LIMIT_SHAKE = 28
MIN_QUEUED = 8


@pyuvm.test()
class test_vfy_perf(HceVfyBaseTest):
    SEED = 7575
    MAX_CYCLES = 2_000_000

    async def _busy_sampler(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.eclk)
            try:
                b = int(self.vmon.h_busy.value)
            except ValueError:
                b = 0
            self.busy_log.append((self.vmon.cycle, b))

    async def _r_sampler(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.aclk)
            try:
                v = int(dut.m_axi_rvalid.value) & int(dut.m_axi_rready.value)
            except ValueError:
                v = 0
            self.r_log.append((self.vmon.cycle, v))

    async def _run_batch(self, items, verify):
        env = self.env
        nq = self.cfg.num_queues
        for q in range(nq):
            await self.set_policy(q, verify)
        for it in items:
            self.mark(it, verify, False)
        await env.driver.enable_engine(False)
        c0 = len(self.busy_log)
        await self.run_seqs([HceSeqJobs(f"perf_q{q}", items=[i for i in items if i.queue == q])
                             for q in range(nq)])
        while env.driver.pending() or any(i.expect is None for i in items) or \
                any(sw.doorbell_written_abs != sw.sq_tail_abs for sw in env.driver.qs.values()):
            await RisingEdge(env.dut.aclk)
        await env.driver.enable_engine(True)
        await self.wait_done()
        self.note_submitted()
        return c0

    def _window(self, items, c0, full_mask, need_cores):
        """(t0, t1) in eclk: start when every lane (full_mask) is busy, or after 4,000 eclk
        the first cycle with every core busy; end at the first cycle after it with fewer than
        MIN_QUEUED jobs not yet started."""
        ncores = self.cfg.num_cores
        starts = sorted(min(t[0] for t in self.vmon.runs_of(it.tag)) for it in items
                        if self.vmon.runs_of(it.tag))
        t0 = None
        start = self.busy_log[c0][0] if c0 < len(self.busy_log) else 0
        for cyc, b in self.busy_log[c0:]:
            cores = sum(1 for c in range(ncores) if (b >> (2 * c)) & 3)
            if (b & full_mask) == full_mask or (need_cores and cores == ncores and
                                                cyc - start > 4000):
                t0 = cyc
                break
        if t0 is None or len(starts) < len(items):
            return None, None
        t1 = None
        for k, s in enumerate(starts):
            if s > t0 and len(items) - k < MIN_QUEUED:
                t1 = s
                break
        return t0, t1

    def _in_job_rate(self, tags):
        """eclk per block inside a run: per (core, run) of a single-lane job, the span from its
        first to its last CORE_BLOCK over the blocks after the first; the sum of the spans over
        the sum of the blocks (job changes and their first read excluded)."""
        spans = blocks = 0
        for c in range(self.cfg.num_cores):
            runs = {}
            for cyc, mask, r0, r1 in self.vmon.block_runs.get(c, []):
                r = r0 if mask == 1 else r1 if mask == 2 else None
                if r is not None and r[0] in tags:
                    runs.setdefault(r, []).append(cyc)
            for cycs in runs.values():
                if len(cycs) >= 2:
                    spans += cycs[-1] - cycs[0]
                    blocks += len(cycs) - 1
        return spans / blocks if blocks else None

    def _rate(self, t0, t1, block_units):
        spans, units = [], []
        for c in range(self.cfg.num_cores):
            log = [(cy, m) for cy, m in self.vmon.block_log.get(c, []) if t0 <= cy <= t1]
            if len(log) < 2:
                continue
            spans.append(log[-1][0] - log[0][0])
            units.append(sum(block_units(m) for _, m in log[1:]))
        if not units or not sum(units):
            return None
        return sum(spans) / sum(units)

    async def main(self):
        env = self.env
        sb = env.sb
        rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.set_backpressure(0, 0, 0, 0, 0)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, irq_mode=False)
        self.busy_log = []
        self.r_log = []
        cocotb.start_soon(self._busy_sampler())
        cocotb.start_soon(self._r_sampler())
        lanes = 2 * self.cfg.num_cores
        full = (1 << lanes) - 1
        # dual-lane SHA-256
        mem.set_latency(rd=(18, 18), wr=(18, 18))
        for verify in (False, True):
            name = "verify" if verify else "plain"
            items = []
            for k in range(4 * lanes + MIN_QUEUED):
                it = make_item(rng, k % nq, "sha256", 4096)
                it.out_len = 0
                it.src_offset = 0
                items.append(it)
            c0 = await self._run_batch(items, verify)
            t0, t1 = self._window(items, c0, full, True)
            fig = self._rate(t0, t1, lambda m: 1.0 if m == 3 else 0.5) if t1 else None
            if fig is None:
                sb.error(f"dual lane ({name}): no measurement window ({t0}, {t1})")
                continue
            span = t1 - t0
            started = [it for it in items
                       if t0 <= min(t[0] for t in self.vmon.runs_of(it.tag)) <= t1]
            if verify:
                self.record_perf(f"dual_lane_sha256_eclk_per_2_blocks_verify={fig:.2f} "
                                 f"target<={LIMIT_PAIR} INFO window_eclk=[{t0},{t1}] "
                                 f"jobs_started_in_window={len(started)} (every queue VERIFY: "
                                 f"each job runs twice; engine-side eclk count of CORE_BLOCK "
                                 f"handshakes)")
            else:
                met = fig <= LIMIT_PAIR
                self.record_perf(f"dual_lane_sha256_eclk_per_2_blocks_plain={fig:.2f} "
                                 f"target<={LIMIT_PAIR} {'PASS' if met else 'MISS'} "
                                 f"window_eclk=[{t0},{t1}] (unverified, same build)")
                if not met:
                    sb.error(f"dual lane (unverified): {fig:.2f} eclk per two blocks > "
                             f"{LIMIT_PAIR}: MISS")
            self.logger.info("dual lane (%s): window %d eclk, %d jobs started in it", name,
                             span, len(started))
        # SHAKE256
        mem.set_latency(rd=(98, 98), wr=(98, 98))
        for verify in (False, True):
            name = "verify" if verify else "plain"
            items = []
            for k in range(16):
                it = make_item(rng, k % nq, "shake256", 4096)
                it.out_len = 64
                it.src_offset = 0
                items.append(it)
            c0 = await self._run_batch(items, verify)
            ncores = self.cfg.num_cores
            every = [cyc for cyc, b in self.busy_log[c0:]
                     if all((b >> (2 * c)) & 3 for c in range(ncores))]
            if len(every) < 100:
                sb.error(f"SHAKE256 ({name}): every core busy in only {len(every)} eclk")
                continue
            t0, t1 = every[0], every[-1]
            win = self._rate(t0, t1, lambda m: 1.0)
            fig = self._in_job_rate({it.tag for it in items})
            rv = [v for cy, v in self.r_log if t0 <= cy <= t1]
            util = sum(rv) / len(rv) if rv else 0.0
            if fig is None or win is None:
                sb.error(f"SHAKE256 ({name}): no CORE_BLOCK in the window")
                continue
            if verify:
                self.record_perf(f"shake256_eclk_per_block_verify={fig:.2f} "
                                 f"target<={LIMIT_SHAKE} INFO with_job_changes={win:.2f} "
                                 f"read_valid_verify={100 * util:.1f}% window_eclk=[{t0},{t1}] "
                                 f"(every queue VERIFY, 100-cycle memory)")
            else:
                self.record_perf(f"shake256_eclk_per_block_plain={fig:.2f} INFO (cluster-bench "
                                 f"target<={LIMIT_SHAKE}) with_job_changes={win:.2f} INFO "
                                 f"read_valid_plain={100 * util:.1f}% INFO "
                                 f"window_eclk=[{t0},{t1}] (unverified, same build)")
