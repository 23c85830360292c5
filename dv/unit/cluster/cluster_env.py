"""Environment of the hce_cluster unit test: clock and reset, the job driver (dispatcher), the
read-stream responder over a test memory, the output scoreboard, abort and parity-injection
strobes, an optional probe of the core command channel, and two watchdogs: the test's cycle
budget (CycleLoop) and a progress watchdog that fails the test when jobs are running and no
read command, read beat, job or output word has moved for stall_limit cycles."""

import os
import random

import cluster_job
import hce_hash_model as model
from cluster_job import ClusterJob
from ctx_store import CtxStore
from job_driver import JobDriver
from key_store import KeyStore
from scoreboard import Scoreboard
from stream_responder import StreamResponder
from tb_cycle_loop import CycleLoop, reader
from tb_seed_source import SeedSource

MEM_BASE = 0x7A5_0000_0000  # exercises the upper address bits
MEM_SIZE = 1 << 21


class Strobes:
    """abort_i and par_inj_i: one-cycle pulses requested by the test."""

    def __init__(self, dut):
        self.dut = dut
        self.s_abort = dut.abort_i
        self.s_arm = dut.par_inj_arm_i
        self.abort = 0
        self.inj = None
        self.abort_cycles = []
        self.inj_cycles = []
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
            self.s_abort.value = 0
            self.s_arm.value = 0
            self._on = False
        if self.abort:
            if self.on_abort:
                self.on_abort(cycle, self.abort)
            self.s_abort.value = self.abort
            self.abort_cycles.append((cycle, self.abort))
            self.abort = 0
            self._on = True
        if self.inj is not None:
            dbl, bit_a, bit_b = self.inj
            self.dut.par_inj_dbl_i.value = dbl
            self.dut.par_inj_bit_a_i.value = bit_a
            self.dut.par_inj_bit_b_i.value = bit_b
            self.s_arm.value = 1
            self.inj_cycles.append(cycle)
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
        if self.fired or not (env.running or env.driver.cur is not None):
            if not env.running:
                env.last_accept = max(env.last_accept, cycle)
            return
        last = max(env.resp.last_activity, env.sb.last_activity, env.last_accept,
                   env.ctx.last_activity, env.keys.last_activity)
        if cycle - last > self.limit:
            self.fired = True
            cur = env.driver.cur
            env.loop.fatal(f"watchdog: no job accepted, read command, read beat or output "
                           f"word for {self.limit} cycles"
                           + (f"; {cur.label} presented on lane {cur.lane}" if cur else "")
                           + "; running: "
                           + ", ".join(f"{j.label} (id {j.job_id} lane {j.lane}, beats "
                                       f"{j.beats_sent}/{j.beats_total}, out {len(j.out)})"
                                       for j in env.running.values()))


class CoreProbe:
    """Watches the core command channel and bb_taken inside the cluster (the internal nets the
    cluster checker binds to): records every transferred core command as (cycle, op,
    lane_mask) and every bb_taken cycle. Observation only; expected values never come from
    here."""

    # hce_core_cmd_t packed: op [9:7], lane_mask [6:5], alg [4:1], mid [0]
    OP_LSB = 7
    MASK_LSB = 5
    def __init__(self, dut):
        top = dut.u_cluster
        self.r_valid = reader(top.ctrl_core_cmd_valid)
        self.r_ready = reader(top.core_ctrl_cmd_ready)
        self.r_cmd = reader(top.ctrl_core_cmd)
        self.r_taken = reader(top.core_ctrl_bb_taken)
        self.cmds = []
        self.taken = []

    def reset(self):
        pass

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if self.r_taken():
            self.taken.append(cycle)
        if self.r_valid() and self.r_ready():
            cmd = self.r_cmd()
            self.cmds.append((cycle, cmd >> self.OP_LSB & 7, cmd >> self.MASK_LSB & 3))

    def blocks_since(self, start_cycle):
        """(cycle, lane_mask) of the CORE_BLOCK commands issued from start_cycle on."""
        return [(c, m) for c, op, m in self.cmds if op == 1 and c >= start_cycle]


class ClusterEnv:
    def __init__(self, dut, seed, out_ready_prob=0.8, rd_gap_prob=0.3, cmd_ready_prob=0.8,
                 job_gap_prob=0.2, early_prob=0.1, watchdog_cycles=6_000_000, stall_limit=20_000,
                 stall_prob=0.0, probe=False, ctx_ready_prob=0.8, ctx_max_delay=6,
                 key_ready_prob=0.8):
        self.dut = dut
        # Fixed seeds; HCE_SEED_OFFSET shifts every seed for extra regression runs.
        self.rng = random.Random(seed + int(os.environ.get("HCE_SEED_OFFSET", "0")))
        self.core_id = int(os.environ.get("HCE_CORE_ID", "0"))
        # HCE_TRACE=1 logs every job acceptance and STATUS.
        self.trace = os.environ.get("HCE_TRACE", "0") not in ("", "0")
        self.loop = CycleLoop(dut, dut.clk_i, dut.rst_ni, watchdog_cycles=watchdog_cycles)
        self.beat_bytes = len(dut.rd0_data_i) // 8
        self.mem = bytearray(self.rng.randbytes(MEM_SIZE))
        self.alloc = 0
        self.running = {}
        self.completed = []
        self.last_accept = 0
        self.driver = self.loop.add(JobDriver(self, self.rng, early_prob, gap_prob=job_gap_prob))
        self.resp = self.loop.add(StreamResponder(self, self.rng, self.beat_bytes, cmd_ready_prob,
                                                  rd_gap_prob, stall_prob))
        self.sb = self.loop.add(Scoreboard(self, self.rng, out_ready_prob))
        self.strobes = self.loop.add(Strobes(dut))
        self.ctx = self.loop.add(CtxStore(self, self.rng, ctx_ready_prob, ctx_max_delay))
        self.keys = self.loop.add(KeyStore(self, self.rng, key_ready_prob))
        self.wd = self.loop.add(ProgressWatchdog(self, stall_limit))
        self.probe = self.loop.add(CoreProbe(dut)) if probe else None
        # Masked build: PRNG seed words whenever the core takes them (the entropy crossing's
        # part); tests may starve it or set a reseed interval and a time-out.
        self.masked_build = os.environ.get("HCE_MASKED", "0") not in ("", "0")
        self.seeds = self.loop.add(SeedSource(self.loop, dut, self.rng)) \
            if self.masked_build else None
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
                     "rd1_data_i", "ctx_req_ready_i", "ctx_rsp_valid_i", "ctx_rsp_rdata_i",
                     "ctx_rsp_slot_valid_i", "ctx_rsp_corr_i", "ctx_rsp_uncorr_i",
                     "key_req_ready_i", "key_rsp_valid_i", "key_rsp_lane_i", "key_rsp_status_i",
                     "key_rsp_len_i", "key_rsp_gen_i", "key_beat_valid_i", "key_beat_lane_i",
                     "key_beat_data_i", "key_beat_nbytes_i", "key_beat_last_i",
                     "key_beat_err_i", "key_kill_i", "tree_limit_i", "stack_inj_arm_i",
                     "stack_inj_dbl_i", "stack_inj_bit_a_i", "stack_inj_bit_b_i",
                     "mid_inj_arm_i", "mid_inj_dbl_i", "mid_inj_bit_a_i",
                     "mid_inj_bit_b_i", "cg_disable_i", "seed_valid_i", "seed_i",
                     "reseed_perms_i", "ent_timeout_i") + JobDriver.FIELDS:
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        await self.loop.start()
        await self.reset()
        cluster_job.FEATURES = int(dut.features_o.value)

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

    def scratch(self, entries):
        """A 64-byte aligned scratch buffer of entries node-stack entries (TREE spill)."""
        addr = self._alloc(bytes(64 * entries + 64))
        return (addr + 63) & ~63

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
        if not job.supported or job.squeeze:
            return  # an unsupported job or a squeeze part reads nothing
        if aux:
            job.segments.append((job.aux_addr, len(aux)))
        if job.msg:
            job.segments.append((job.src_addr, len(job.msg)))

    # ---- jobs ---------------------------------------------------------------------------------
    def _accepted(self, job, cycle):
        if self.trace:
            self.log.info("cycle %d: accept %s, id %d, lane %d", cycle, job.label, job.job_id,
                          job.lane)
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
        if self.trace:
            self.log.info("cycle %d: STATUS %s of %s, id %d, lane %d, %d DATA words",
                          job.status_cycle, job.status, job.label, job.job_id, job.lane,
                          job.data_words)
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


def boundary_points(alg, limit=8192):
    """Block or rate boundaries k * block from 0 up to limit (and, for SHA-2, the points
    k * block + block - length field where the length field spills into an extra block)."""
    bsz = model.block_bytes(alg)
    points = list(range(0, limit + 1, bsz))
    if model.is_sha2(alg):
        field = 8 if bsz == 64 else 16
        points += list(range(bsz - field, limit + 1, bsz))
    return sorted(points)


def sampled_far_lengths(alg, salt, count=6, first_k=3, dist=9, limit=8192):
    """A deterministic sample of the lengths within dist bytes of the boundaries beyond the
    first first_k blocks (the complete set is boundary_lengths up to limit, run by the sweep):
    count boundaries spread evenly up to limit, each with one offset; the offsets rotate with
    the boundary and with salt (one value per mode), so that over all modes every offset
    -dist..dist is taken several times. Always includes limit itself."""
    bsz = model.block_bytes(alg)
    far = [p for p in boundary_points(alg, limit) if p >= first_k * bsz]
    lens = {limit}
    if not far:
        return sorted(lens)
    step = max(1, len(far) // count)
    for i, p in enumerate(far[salt % step::step][:count]):
        d = (salt * 7 + i * 11) % (2 * dist + 1) - dist
        if 0 <= p + d <= limit:
            lens.add(p + d)
    return sorted(lens)
