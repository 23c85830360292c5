"""Environment of the hce_cluster unit test: clock and reset, the job driver (dispatcher), the
read-stream responder over a test memory, the output scoreboard, abort and parity-injection
strobes, and a progress watchdog."""

import os
import random

import hce_hash_model as model
from cluster_job import ClusterJob
from job_driver import JobDriver
from scoreboard import Scoreboard
from stream_responder import StreamResponder
from tb_cycle_loop import CycleLoop

MEM_BASE = 0x7A5_0000_0000  # exercises the upper address bits
MEM_SIZE = 1 << 21


class Strobes:
    """abort_i and par_inj_i: one-cycle pulses requested by the test."""

    def __init__(self, dut):
        self.dut = dut
        self.abort = 0
        self.inj = None
        self.abort_cycles = []
        self.on_abort = None
        self._on = False

    def reset(self):
        self.abort = 0
        self.inj = None
        self.dut.abort_i.value = 0
        self.dut.par_inj_arm_i.value = 0
        self._on = False

    def drive(self, cycle):
        if self._on:
            self.dut.abort_i.value = 0
            self.dut.par_inj_arm_i.value = 0
            self._on = False
        if self.abort:
            if self.on_abort:
                self.on_abort(cycle, self.abort)
            self.dut.abort_i.value = self.abort
            self.abort_cycles.append((cycle, self.abort))
            self.abort = 0
            self._on = True
        if self.inj is not None:
            dbl, bit_a, bit_b = self.inj
            self.dut.par_inj_dbl_i.value = dbl
            self.dut.par_inj_bit_a_i.value = bit_a
            self.dut.par_inj_bit_b_i.value = bit_b
            self.dut.par_inj_arm_i.value = 1
            self.inj = None
            self._on = True

    def sample(self, cycle):
        pass


class ProgressWatchdog:
    def __init__(self, env, limit):
        self.env = env
        self.limit = limit
        self.fired = False

    def reset(self):
        pass

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        env = self.env
        if not env.running or self.fired:
            return
        last = max(env.resp.last_activity, env.sb.last_activity, env.last_accept)
        if cycle - last > self.limit:
            self.fired = True
            env.loop.error(f"watchdog: no read beat, read command or output word for "
                           f"{self.limit} cycles with jobs running: "
                           + ", ".join(f"{j.label} (id {j.job_id} lane {j.lane}, beats "
                                       f"{j.beats_sent}/{j.beats_total}, out {len(j.out)})"
                                       for j in env.running.values()))


class ClusterEnv:
    def __init__(self, dut, seed, out_ready_prob=0.8, rd_gap_prob=0.3, cmd_ready_prob=0.8,
                 job_gap_prob=0.2, early_prob=0.1, watchdog_cycles=6_000_000, stall_limit=30_000):
        self.dut = dut
        # Fixed seeds; HCE_SEED_OFFSET shifts every seed for extra regression runs.
        self.rng = random.Random(seed + int(os.environ.get("HCE_SEED_OFFSET", "0")))
        self.core_id = int(os.environ.get("HCE_CORE_ID", "0"))
        self.loop = CycleLoop(dut, dut.clk_i, dut.rst_ni, watchdog_cycles=watchdog_cycles)
        self.beat_bytes = len(dut.rd0_data_i) // 8
        self.mem = bytearray(self.rng.randbytes(MEM_SIZE))
        self.alloc = 0
        self.running = {}
        self.completed = []
        self.last_accept = 0
        self.driver = self.loop.add(JobDriver(self, self.rng, early_prob, gap_prob=job_gap_prob))
        self.resp = self.loop.add(StreamResponder(self, self.rng, self.beat_bytes, cmd_ready_prob,
                                                  rd_gap_prob))
        self.sb = self.loop.add(Scoreboard(self, self.rng, out_ready_prob))
        self.strobes = self.loop.add(Strobes(dut))
        self.wd = self.loop.add(ProgressWatchdog(self, stall_limit))
        self.driver.on_accept = self._accepted
        self.strobes.on_abort = self._aborting
        self.log = self.loop.log

    # ---- bring-up -----------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        for name in ("job_valid_i", "rd_cmd_ready_i", "rd_valid_i", "out_ready_i", "abort_i",
                     "par_inj_arm_i", "par_inj_dbl_i", "par_inj_bit_a_i", "par_inj_bit_b_i",
                     "rd0_nbytes_i", "rd0_last_i", "rd0_poison_i", "rd0_bus_err_i", "rd0_data_i",
                     "rd1_nbytes_i", "rd1_last_i", "rd1_poison_i", "rd1_bus_err_i",
                     "rd1_data_i") + JobDriver.FIELDS:
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        await self.loop.start()
        await self.reset()

    async def reset(self, cycles=5, mid_cycle=False):
        pending = list(self.driver.pending) + ([self.driver.cur] if self.driver.cur else [])
        await self.loop.reset(cycles, mid_cycle)
        for job in pending:
            job.status = "reset"
        for job in list(self.running.values()) + list(self.driver.pending):
            job.status = "reset"
        self.running = {}
        self.wd.fired = False
        await self.loop.cycles(2)
        if int(self.dut.out_valid_o.value) or int(self.dut.rd_cmd_valid_o.value):
            self.loop.error("out_valid_o or rd_cmd_valid_o high after reset")
        if int(self.dut.lane_busy_o.value):
            self.loop.error("lane_busy_o high after reset")

    def finish(self):
        self.loop.check()

    # ---- memory -------------------------------------------------------------------------------
    def _alloc(self, data):
        size = len(data)
        start = self.alloc + self.rng.randrange(0, 64)
        if start + size > MEM_SIZE:
            start = self.rng.randrange(0, 64)
        self.mem[start:start + size] = data
        self.alloc = start + size
        return MEM_BASE + start

    def mem_read(self, addr, length):
        off = addr - MEM_BASE
        if off < 0 or off + length > MEM_SIZE:
            self.loop.error(f"read outside the test memory: {addr:#x} len {length}")
            return bytes(length)
        return bytes(self.mem[off:off + length])

    def place(self, job):
        job.src_addr = self._alloc(job.msg) if job.msg else MEM_BASE + self.rng.randrange(4096)
        aux = job.aux()
        job.aux_addr = self._alloc(aux) if aux else 0
        job.segments = []
        if aux:
            job.segments.append((job.aux_addr, len(aux)))
        if job.msg:
            job.segments.append((job.src_addr, len(job.msg)))

    # ---- jobs ---------------------------------------------------------------------------------
    def _accepted(self, job, cycle):
        if job.job_id in self.running:
            self.loop.error(f"job id {job.job_id} accepted twice")
        self.running[job.job_id] = job
        self.last_accept = cycle
        if job.abort_cycle is not None and cycle > job.abort_cycle:
            # The abort reached the cluster before this job did: it does not apply to it.
            job.abort_ok = False
            job.abort_cycle = None

    def _aborting(self, cycle, mask):
        """Every job on an aborted lane (running, or being presented) may end ABORTED."""
        jobs = [(job, True) for job in self.running.values()]
        if self.driver.cur is not None:
            # Presented now: it may transfer at the same edge as the abort (a race).
            jobs.append((self.driver.cur, False))
        for job, running in jobs:
            if job.lane is not None and mask >> job.lane & 1:
                job.abort_ok = True
                if job.abort_cycle is None:
                    job.abort_cycle = cycle
                    job.abort_lane_busy = running and self.driver.busy[job.lane]
                    job.abort_out_bytes = len(job.out)

    def job_done(self, job):
        self.running.pop(job.job_id, None)
        self.driver.release_id(job.job_id)
        self.completed.append(job)

    def make_job(self, alg, length, out_len=None, n=b"", s=b"", **kw):
        return ClusterJob(alg, self.rng.randbytes(length), out_len, n, s, **kw)

    def submit(self, jobs):
        for job in jobs:
            self.driver.submit(job)

    def all_done(self):
        return self.driver.idle() and not self.running

    async def run(self, jobs, max_cycles=3_000_000, what="jobs"):
        self.submit(jobs)
        await self.loop.wait_for(self.all_done, max_cycles, what)
        await self.loop.wait_for(self.resp.idle, 50_000, "read streams drained")
        missing = [j.label for j in jobs if j.status is None]
        if missing:
            self.loop.error(f"{len(missing)} jobs without STATUS, first: {missing[0]}")

    def abort(self, lane):
        self.strobes.abort |= 1 << lane

    def summary(self, what):
        self.log.info("%s: %d jobs, %d output words, %d read commands, %d read beats, "
                      "%d cycles", what, len(self.completed), self.sb.words, self.resp.cmds,
                      self.resp.beats, self.loop.cycle)


def boundary_lengths(alg, max_blocks=2, dist=9, limit=None):
    """Every length within dist bytes of k * block (and, for SHA-2, of the last length whose
    length field still fits a block), k = 0..max_blocks."""
    bsz = model.block_bytes(alg)
    lens = set()
    points = [k * bsz for k in range(max_blocks + 1)]
    if model.is_sha2(alg):
        field = 8 if bsz == 64 else 16
        points += [k * bsz + bsz - field for k in range(max_blocks)]
    for p in points:
        for d in range(-dist, dist + 1):
            if p + d >= 0 and (limit is None or p + d <= limit):
                lens.add(p + d)
    return sorted(lens)
