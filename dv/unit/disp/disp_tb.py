"""Cycle-level testbench of tb_hce_disp: the queue manager's side (jobs and aborts into the job
FIFO port), the clusters' side (when and with which status each lane's job ends), the output
FIFO (STATUS words), a model of the context store's slot valid bits (set when a job that saves
its context ends ST_OK, cleared by an invalidation) and a scoreboard of the dispatcher's rules.
Inputs are written after the falling edge, outputs are sampled in the read-only phase of the
same cycle, so every handshake seen is the one that happens at the next rising edge."""

from __future__ import annotations

import os
import random
from dataclasses import dataclass, field
from typing import Dict, List, Optional

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLK_PS = 2500
ST_OK = 0x00
ST_DATA_BUS = 0x04
ST_ABORTED = 0x0F
ST_RETRY = 0x7F
RAM_STATE_BANK = 5
OP_HASH = 0
OP_CHAIN = 3
OP_TREE = 4
ALG = {"sha224": 0, "sha256": 1, "sha512": 3, "sha3_256": 9, "shake256": 13}
F_FIRST, F_LAST, F_SQUEEZE = 1, 2, 4

ROLE_NONE, ROLE_PRIMARY, ROLE_COPY = 0, 1, 2
MODE_DYNAMIC, MODE_RESERVED = 0, 1

CONFIGS = {
    "dc": dict(cores=4, queues=8, window=16),
    "sb": dict(cores=1, queues=2, window=4),
    "dcv": dict(cores=4, queues=8, window=16, verify=True),
}


@dataclass
class Job:
    seq: int
    queue: int
    alg: str
    flags: int = F_FIRST | F_LAST
    ctx: int = 0
    job_id: int = -1
    attempts: int = 0           # accepted attempts
    retry_planned: bool = False
    retry_lane: int = 0
    retry_core: int = -1
    pending_retry_evt: bool = False
    retry_seen: bool = False    # its ST_RETRY word passed the output arbiter
    end_status: Optional[int] = None
    aborted: bool = False       # its queue was aborted after it was submitted
    final: Optional[int] = None
    resident_hits: int = 0
    tgts: List[int] = field(default_factory=list)
    op: int = OP_HASH
    # Recomputation stamp (VERIFY build): verified, placement mode, reserved core
    vfy: bool = False
    mode: int = MODE_DYNAMIC
    rcore: int = 0
    prm_tgt: int = -1             # the current attempt's primary and copy lanes
    cpy_tgt: int = -1
    prm_take: int = -1            # cycle of the current attempt's primary take
    lane_sts: Dict[int, int] = field(default_factory=dict)  # lane -> status it ended with
    copies: int = 0

    @property
    def pairs(self):
        # job_pairs: a TREE job owns its core
        return self.alg in ("sha224", "sha256") and self.op != OP_TREE

    @property
    def reads_ctx_only(self):
        return self.op in (OP_CHAIN, OP_TREE)

    @property
    def saves_ctx(self):
        # job_saves_ctx for OP_HASH: not one-shot, not the last part of a fixed-output algorithm
        if self.reads_ctx_only:
            return False
        first, last, sqz = self.flags & F_FIRST, self.flags & F_LAST, self.flags & F_SQUEEZE
        xof = self.alg == "shake256"
        return not (first and last and not sqz) and not (last and not sqz and not xof)

    @property
    def uses_ctx(self):
        return self.reads_ctx_only or bool(self.flags & F_SQUEEZE) or \
            not (self.flags & F_FIRST and self.flags & F_LAST)


class DispTb:

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        cfg = CONFIGS[os.environ.get("HCE_CONFIG", "dc")]
        self.ncores = cfg["cores"]
        self.nq = cfg["queues"]
        self.window = cfg["window"]
        self.verify = cfg.get("verify", False)
        self.vfy_accepts = 0
        self.vfy_pair_accepts = 0         # a copy placed beside another job on its core
        self.p_vfy_err = 0.0              # a verified job's run ends ST_DATA_BUS (one side)
        self.cycle = 0
        self.free_ids = list(range(self.window))
        self.to_send: List[object] = []   # Job or ("abort", mask) in launch order
        self.cur = None
        self.jobs: List[Job] = []
        self.by_id: Dict[int, Job] = {}
        self.lane_end_at: Dict[int, tuple] = {}
        self.p_retry = 0.0
        self.p_err = 0.0
        self.end_delay = (5, 60)
        self.p_out_ready = 1.0
        self.status_for = None             # optional hook: job -> status
        self.errors: List[str] = []
        self.pair_accepts = 0
        self.lane1_accepts = 0
        self.resident_accepts = 0
        self.retry_events = 0
        self.accepts: List[tuple] = []     # (cycle, job, tgt, resident)
        self.last_on: Dict[int, Job] = {}  # last job accepted on each target
        self.inval: Optional[int] = None
        self.slot_valid = 0                # context store's slot valid bits (model)
        self.abort_retry_events = 0        # retry events of jobs aborted before their retry
        self.trace = bool(os.environ.get("HCE_DISP_TRACE"))

    # -- setup -----------------------------------------------------------------------------------
    async def start(self):
        d = self.dut
        for n in ("cmd_valid_i", "cmd_abort_i", "cmd_abort_mask_i", "cmd_job_id_i", "cmd_queue_i",
                  "cmd_op_i", "cmd_alg_i", "cmd_flags_i", "cmd_ctx_slot_i", "cmd_src_len_i",
                  "cmd_vfy_i", "cmd_vfy_mode_i", "cmd_vfy_core_i",
                  "end_valid_i", "end_tgt_i", "end_status_i", "end_detail_i",
                  "ctx_inval_valid_i", "ctx_inval_slot_i", "ctx_slot_valid_i"):
            getattr(d, n).value = 0
        d.out_ready_i.value = 1
        d.rst_ni.value = 0
        cocotb.start_soon(Clock(d.clk_i, CLK_PS, unit="ps").start())
        for _ in range(5):
            await RisingEdge(d.clk_i)
        d.rst_ni.value = 1
        await RisingEdge(d.clk_i)

    def error(self, msg):
        self.errors.append(f"cycle {self.cycle}: {msg}")

    def submit(self, job: Job):
        job.seq = len(self.jobs)
        self.jobs.append(job)
        self.to_send.append(job)

    def abort(self, mask):
        self.to_send.append(("abort", mask))

    def all_final(self):
        return not self.to_send and self.cur is None and all(j.final is not None for j in self.jobs)

    # -- one cycle -------------------------------------------------------------------------------
    async def step(self):
        d = self.dut
        await FallingEdge(d.clk_i)
        self.cycle += 1
        # Job FIFO head: keep the offered command until it is taken.
        if self.cur is None and self.to_send:
            nxt = self.to_send[0]
            if isinstance(nxt, tuple) or self.free_ids:
                self.to_send.pop(0)
                if isinstance(nxt, Job):
                    nxt.job_id = self.free_ids.pop(self.rng.randrange(len(self.free_ids)))
                    self.by_id[nxt.job_id] = nxt
                self.cur = nxt
        c = self.cur
        d.cmd_valid_i.value = int(c is not None)
        if isinstance(c, Job):
            d.cmd_abort_i.value = 0
            d.cmd_job_id_i.value = c.job_id
            d.cmd_queue_i.value = c.queue
            d.cmd_op_i.value = c.op
            d.cmd_alg_i.value = ALG[c.alg]
            d.cmd_flags_i.value = c.flags
            d.cmd_ctx_slot_i.value = c.ctx
            d.cmd_src_len_i.value = 64
            d.cmd_vfy_i.value = int(c.vfy)
            d.cmd_vfy_mode_i.value = c.mode
            d.cmd_vfy_core_i.value = c.rcore
        elif c is not None:
            d.cmd_abort_i.value = 1
            d.cmd_abort_mask_i.value = c[1]
        # Lane ends: one request per cycle, for a lane whose time has come.
        busy = int(d.lane_busy_o.value)
        ending = int(d.lane_ending_o.value)
        ids = d.lane_job_id_o.value
        end_v = 0
        for t in range(2 * self.ncores):
            lid = (int(ids) >> (4 * t)) & 0xF
            if not (busy >> t) & 1 or (ending >> t) & 1:
                self.lane_end_at.pop(t, None)
                continue
            if t not in self.lane_end_at or self.lane_end_at[t][0] != lid:
                self.lane_end_at[t] = (lid, self.cycle + self.rng.randint(*self.end_delay))
            if not end_v and self.cycle >= self.lane_end_at[t][1]:
                job = self.by_id[lid]
                st, det = self.pick_status(job, t)
                d.end_tgt_i.value = t
                d.end_status_i.value = st
                d.end_detail_i.value = det
                job.end_status = st
                job.lane_sts[t] = st
                # The save's metadata write (slot valid) precedes the job's STATUS word.
                if st == ST_OK and job.saves_ctx:
                    self.slot_valid |= 1 << job.ctx
                end_v = 1
                del self.lane_end_at[t]
        d.end_valid_i.value = end_v
        out_ready = int(self.rng.random() < self.p_out_ready)
        d.out_ready_i.value = out_ready
        if self.inval is not None:
            d.ctx_inval_valid_i.value = 1
            d.ctx_inval_slot_i.value = self.inval
            self.slot_valid &= ~(1 << self.inval)
            if self.trace:
                self.dut._log.info("cycle %d: invalidate slot %d", self.cycle, self.inval)
            self.inval = None
        else:
            d.ctx_inval_valid_i.value = 0
        d.ctx_slot_valid_i.value = self.slot_valid
        await ReadOnly()
        self.sample(out_ready)

    def pick_status(self, job: Job, tgt: int):
        if job.vfy:
            return self.pick_vfy_status(job, tgt)
        if self.status_for is not None:
            st = self.status_for(job)
            if st is not None:
                return st, 0
        if job.attempts == 1 and not job.retry_planned and self.rng.random() < self.p_retry:
            job.retry_planned = True
            job.retry_lane = self.rng.randrange(25)
            job.retry_core = tgt // 2
            return ST_RETRY, (job.retry_lane << 8) | (1 << 15) | 1
        if self.rng.random() < self.p_err:
            return ST_DATA_BUS, 0
        return ST_OK, 0

    def pick_vfy_status(self, job: Job, tgt: int):
        """A verified job's run: ST_RETRY only on the primary's first attempt (the retry event
        names the first attempt's primary core, see the report in the test), ST_DATA_BUS on
        either side, else ST_OK."""
        if tgt == job.prm_tgt and job.attempts == 1 and not job.retry_planned and \
                self.rng.random() < self.p_retry:
            job.retry_planned = True
            job.retry_lane = self.rng.randrange(25)
            job.retry_core = tgt // 2
            return ST_RETRY, (job.retry_lane << 8) | (1 << 15) | 1
        if self.rng.random() < self.p_vfy_err:
            return ST_DATA_BUS, 0
        return ST_OK, 0

    def sample(self, out_ready):
        d = self.dut
        c = self.cur
        if c is not None and int(d.cmd_ready_o.value):
            if isinstance(c, tuple):
                for j in self.jobs:
                    if j.final is None and j.job_id >= 0 and (c[1] >> j.queue) & 1:
                        j.aborted = True
            self.cur = None
        if int(d.retry_evt_valid_o.value):
            self.retry_events += 1
            ev = int(d.retry_evt_o.value)
            addr = ev & 0xFFFF
            uncorr = (ev >> 16) & 1
            corr = (ev >> 17) & 1
            core = (ev >> 18) & 0x3
            ram = (ev >> 20) & 0xF
            job = self.by_id.get(int(d.acc_job_id_o.value))
            if job is None or not int(d.acc_retry_o.value) or not job.retry_planned or \
                    job.attempts != 1 or job.pending_retry_evt:
                # Not the offer of a retry: the event of a job aborted before its retry ran
                # (its ST_ABORTED word entered the dispatcher's status register).
                job = next((j for j in self.jobs if j.final is None and j.retry_seen and
                            j.aborted and j.attempts == 1 and not j.pending_retry_evt and
                            (core, addr) == (j.retry_core, j.retry_lane)), None)
                if job is not None:
                    self.abort_retry_events += 1
            if job is None:
                self.error(f"retry event {(ram, corr, uncorr, core, addr)} without a retry")
            else:
                if (ram, corr, uncorr, core, addr) != (RAM_STATE_BANK, 1, 0, job.retry_core,
                                                       job.retry_lane):
                    self.error(f"retry event {(ram, corr, uncorr, core, addr)} for job "
                               f"{job.job_id}, expected core {job.retry_core} lane "
                               f"{job.retry_lane}")
                job.pending_retry_evt = True
        if int(d.acc_valid_o.value):
            role = int(d.acc_role_o.value) if self.verify else ROLE_NONE
            if role == ROLE_COPY:
                self.on_copy_accept(int(d.acc_job_id_o.value), int(d.acc_tgt_o.value),
                                    int(d.acc_retry_o.value), int(d.acc_resident_o.value))
            else:
                self.on_accept(int(d.acc_job_id_o.value), int(d.acc_tgt_o.value),
                               int(d.acc_retry_o.value), int(d.acc_resident_o.value), role)
        if out_ready and int(d.out_valid_o.value):
            self.on_status(int(d.out_job_id_o.value), int(d.out_status_o.value))

    def on_copy_accept(self, jid, tgt, retry, resident):
        """The copy of a verified job (doc/units/verify.rst, Selection and placement)."""
        job = self.by_id.get(jid)
        if job is None or job.final is not None or not job.vfy:
            self.error(f"copy of job id {jid} accepted, which is no verified job in flight")
            return
        if job.prm_take < 0 or job.cpy_tgt >= 0:
            self.error(f"copy of job {jid} accepted without its primary, or twice")
        if self.cycle - job.prm_take < 2:
            self.error(f"copy of job {jid} taken {self.cycle - job.prm_take} cycles after its "
                       f"primary (VFY_LAG is 2)")
        if tgt // 2 == job.prm_tgt // 2:
            self.error(f"copy of job {jid} on its primary's core {tgt // 2}")
        if job.mode == MODE_RESERVED and tgt // 2 != job.rcore:
            self.error(f"copy of job {jid} (RESERVED, core {job.rcore}) on core {tgt // 2}")
        if resident:
            self.error(f"copy of job {jid} started from a resident context")
        if retry != (job.attempts == 2):
            self.error(f"copy of job {jid} with retry={retry} on attempt {job.attempts}")
        if not job.pairs and (tgt & 1):
            self.error(f"copy of job {jid} outside the pairing class on lane 1")
        busy = int(self.dut.lane_busy_o.value)
        partner = self.last_on.get(tgt ^ 1)
        if (busy >> (tgt ^ 1)) & 1:
            self.vfy_pair_accepts += 1
            if partner is not None and not (job.pairs and partner.pairs):
                self.error(f"copy of job {jid} beside job {partner.job_id}, which it may not "
                           f"share a core with")
        self.last_on[tgt] = job
        job.cpy_tgt = tgt
        job.copies += 1
        if self.trace:
            self.dut._log.info("cycle %d: accept copy of job %d tgt %d", self.cycle, jid, tgt)

    def on_accept(self, jid, tgt, retry, resident, role=ROLE_NONE):
        job = self.by_id.get(jid)
        if job is None or job.final is not None:
            self.error(f"job id {jid} accepted but not in flight")
            return
        if role != (ROLE_PRIMARY if job.vfy else ROLE_NONE):
            self.error(f"job {jid} (verified {job.vfy}) accepted with role {role}")
        if job.mode == MODE_RESERVED and self.verify and tgt // 2 == job.rcore:
            self.error(f"job {jid} stamped RESERVED placed on the reserved core {job.rcore}")
        if job.vfy:
            if resident:
                self.error(f"verified job {jid} started from a resident context")
            job.prm_tgt, job.cpy_tgt, job.prm_take = tgt, -1, self.cycle
            job.lane_sts = {}
            self.vfy_accepts += 1
        if retry != (job.attempts == 1):
            self.error(f"job {jid} accepted with retry={retry} on attempt {job.attempts + 1}")
        if retry and not job.pending_retry_evt:
            self.error(f"retried job {jid} accepted without its retry event")
        if job.attempts == 0:
            for o in self.jobs:
                # An older job whose queue was aborted before it started never starts (its
                # ST_ABORTED word may still be on its way).
                if o.seq < job.seq and o.queue == job.queue and o.attempts == 0 and \
                        o.final is None and not o.aborted:
                    self.error(f"job {jid} (queue {job.queue}) started before older job "
                               f"{o.job_id} of its queue (aborted {o.aborted}, verified "
                               f"{o.vfy}, attempts {o.attempts})")
        if job.uses_ctx:
            for o in self.jobs:
                if o.seq < job.seq and o.uses_ctx and o.ctx == job.ctx and o.final is None \
                        and not (o.reads_ctx_only and job.reads_ctx_only):
                    self.error(f"job {jid} on context {job.ctx} started before older job "
                               f"{o.job_id} on it ended")
        job.attempts += 1
        job.tgts.append(tgt)
        if tgt & 1:
            self.lane1_accepts += 1
        busy = int(self.dut.lane_busy_o.value)
        if job.pairs and (busy >> (tgt ^ 1)) & 1:
            self.pair_accepts += 1
        if not job.pairs and (tgt & 1):
            self.error(f"job {jid} outside the pairing class accepted on lane 1")
        partner = self.last_on.get(tgt ^ 1)
        if (busy >> (tgt ^ 1)) & 1 and partner is not None and \
                not (job.pairs and partner.pairs):
            self.error(f"job {jid} accepted beside job {partner.job_id}, which it may not "
                       f"share a core with")
        self.last_on[tgt] = job
        if resident:
            self.resident_accepts += 1
            job.resident_hits += 1
        self.accepts.append((self.cycle, job, tgt, resident))
        if self.trace:
            self.dut._log.info("cycle %d: accept job %d seq %d tgt %d retry %d resident %d",
                               self.cycle, jid, job.seq, tgt, retry, resident)

    def on_status(self, jid, st):
        job = self.by_id.get(jid)
        if job is None or job.final is not None:
            self.error(f"STATUS 0x{st:02x} for job id {jid}, which is not in flight")
            return
        if self.trace:
            self.dut._log.info("cycle %d: STATUS job %d 0x%02x", self.cycle, jid, st)
        if job.vfy and not self.vfy_final_ok(job, st):
            return
        if st == ST_RETRY:
            if not job.retry_planned or job.attempts != 1:
                self.error(f"ST_RETRY for job {jid} that was not retried")
            job.retry_seen = True
            return
        if st == ST_ABORTED:
            if not job.aborted:
                self.error(f"job {jid} ended ST_ABORTED but its queue was not aborted")
            if job.retry_seen and job.attempts == 1 and not job.pending_retry_evt:
                self.error(f"job {jid} aborted before its retry, the first attempt's "
                           f"upset was not reported (no retry event)")
        elif st != job.end_status and not job.vfy:
            self.error(f"job {jid} ended 0x{st:02x}, its lane ended 0x{job.end_status}")
        job.final = st
        del self.by_id[jid]
        self.free_ids.append(jid)

    def vfy_final_ok(self, job: Job, st):
        """A verified job's STATUS word from its compare channel: both runs ST_OK give ST_OK; a
        run's non-OK status ends the job with it, or ST_ABORTED when the kill of the other run
        arrives with it (the primary's status first); a queue abort gives ST_ABORTED. Returns
        whether the common checks of on_status apply (False: handled here)."""
        if st == ST_ABORTED and job.aborted:
            return True
        if job.attempts == 0 or job.cpy_tgt < 0:
            self.error(f"verified job {job.job_id} ended 0x{st:02x} before both runs were "
                       f"taken (copy lane {job.cpy_tgt})")
            return False
        non_ok = set(job.lane_sts.values()) - {ST_OK}
        want = (non_ok | {ST_ABORTED}) if non_ok else {ST_OK}
        if st not in want:
            self.error(f"verified job {job.job_id} ended 0x{st:02x}, its runs ended "
                       f"{job.lane_sts} (expected one of {sorted(want)})")
            return False
        if st == ST_ABORTED:
            job.final = st
            del self.by_id[job.job_id]
            self.free_ids.append(job.job_id)
            return False
        return True

    async def run_until(self, cond, limit, what):
        for _ in range(limit):
            await self.step()
            if cond():
                return
        raise AssertionError(f"{what} not reached in {limit} cycles; "
                             f"{sum(j.final is None for j in self.jobs)} jobs open")

    def check(self):
        for e in self.errors[:30]:
            self.dut._log.error(e)
        assert not self.errors, f"{len(self.errors)} errors; first: {self.errors[0]}"
