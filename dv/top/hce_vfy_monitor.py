"""Passive monitor of verified jobs at the top level (recompute option, doc/units/verify.rst,
Selection and placement), eclk.

It reads the engine-side probes of hce_top_public.vlt (never drives them): the job FIFO head
into the dispatcher (each job's stamp hce_job_t.vfy: en, mode, core), the core-job handshakes
(disp_cl_job: vfy_role, vfy_peer, lane, job id), the output FIFO input (the job's final STATUS
word) and each cluster's core-command channel (CORE_BLOCK commands with their lane mask).

Checked from the specification on every job that ends (its STATUS word):
* a job stamped verified runs once as PRIMARY and once as COPY per attempt (ST_RETRY places
  both again); a job stamped unverified runs once per attempt with role NONE;
* the copy runs on another core than its primary, is taken at least VFY_LAG eclk after the
  primary's take and names the primary's stream (2 x core + lane) as vfy_peer, the primary
  the copy's;
* under a RESERVED stamp the copy runs on the stamped core and neither a primary nor an
  unverified job of that stamp does.
Counted for the tests: takes per job (tag) with role, core and lane; paired CORE_BLOCK commands
by the roles of the two lanes' jobs (copy with copy, copy with another job's primary, copy with
an unverified job, ...), and the block log per core for the rate figures."""

from __future__ import annotations

import collections
from typing import Dict, List, Optional, Tuple

import cocotb
from cocotb.triggers import RisingEdge

import hce_tlm as tlm

ROLE_NONE, ROLE_PRIMARY, ROLE_COPY = 0, 1, 2
ROLE_NAME = {ROLE_NONE: "plain", ROLE_PRIMARY: "primary", ROLE_COPY: "copy"}
VFY_LAG = 2
CORE_BLOCK = 1
ST_RETRY = 0x7F
# hce_core_job_t (hce_pkg; the first field is the most significant): vfy_role [365:364],
# vfy_peer [363:361], retry [360], ctx_resident [359], job_id [358:355], lane [354]
CJ_ROLE_LSB = 364
CJ_PEER_LSB = 361
CJ_ID_LSB = 355
CJ_LANE_LSB = 354
# hce_eng_cmd_t (hce_disp_pkg): kind, abort_mask[7:0], job (job_id[3:0], queue[2:0],
# sq_idx[15:0], desc[511:0], vfy: en, mode, core[1:0], tmo[23:0])
VFY_TMO_W = 24
JOB_VFY_W = 1 + 1 + 2 + VFY_TMO_W
JOB_DESC_LSB = JOB_VFY_W
JOB_SQ_IDX_LSB = JOB_DESC_LSB + 512
JOB_QUEUE_LSB = JOB_SQ_IDX_LSB + 16
JOB_ID_LSB = JOB_QUEUE_LSB + 3
CMD_KIND_LSB = JOB_ID_LSB + 4 + 8
# hce_out_word_t: kind, job_id, data[63:0], nbytes[3:0], burst_end, spill, spill_hdr,
# status[7:0], detail[15:0]
OUT_STATUS_LSB = 16
OUT_JOB_ID_LSB = 16 + 8 + 2 + 1 + 4 + 64
OUT_KIND_LSB = OUT_JOB_ID_LSB + 4
# hce_core_cmd_t: op[2:0], lane_mask[1:0], alg[3:0], mid
CMD_MASK_LSB = 1 + 4
CMD_OP_LSB = CMD_MASK_LSB + 2


class VfyJob:
    """One job as it entered the dispatcher's window, with its runs."""

    def __init__(self, job_id, tag, queue, sq_idx, alg, op, en, mode, core, tmo, cycle):
        self.job_id = job_id
        self.tag = tag
        self.queue = queue
        self.sq_idx = sq_idx
        self.alg = alg
        self.op = op
        self.en = en
        self.mode = mode
        self.core = core
        self.tmo = tmo
        self.enter = cycle
        self.takes: List[Tuple[int, int, int, int, int]] = []  # (cycle, core, lane, role, peer)
        self.checked_takes = 0    # takes of the attempts already ended (ST_RETRY)
        self.status: Optional[int] = None

    def __str__(self):
        return (f"job(id {self.job_id} q{self.queue} sq {self.sq_idx} tag 0x{self.tag:08x} "
                f"alg {self.alg} op {self.op} vfy {self.en} mode {self.mode} core {self.core})")


class HceVfyMonitor:

    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.errors: List[str] = []
        self.cycle = 0
        self.running = False
        self.win: Dict[int, VfyJob] = {}
        self.jobs: List[VfyJob] = []           # every job that entered, in order
        self.by_tag: Dict[int, List[VfyJob]] = collections.defaultdict(list)
        self.lane_run: Dict[Tuple[int, int], Optional[Tuple[VfyJob, int]]] = {}
        self.block_log: Dict[int, List[Tuple[int, int]]] = collections.defaultdict(list)
        # per core: (cycle, lane mask, (tag, role) of lane 0's run, of lane 1's run)
        self.block_runs: Dict[int, List[tuple]] = collections.defaultdict(list)
        # paired CORE_BLOCK commands by the (sorted) role names of the two lanes' jobs
        self.pair_roles: Dict[Tuple[str, str], int] = collections.Counter()
        self.pair_roles_core: Dict[Tuple[int, str, str], int] = collections.Counter()
        self.single_blocks = 0
        et = dut.u_eng_top
        self.h_cmd = (et.cmd_valid_i, et.cmd_ready_o, et.cmd_i)
        self.h_out = (et.out_valid_o, et.out_ready_i, et.out_o)
        self.h_job = (et.disp_cl_job_valid, et.cl_disp_job_ready, et.disp_cl_job)
        self.h_busy = et.cl_disp_lane_busy
        self.h_core = []
        for c in range(cfg.num_cores):
            cl = et.gen_cluster[c].u_cluster
            self.h_core.append((cl.ctrl_core_cmd_valid, cl.core_ctrl_cmd_ready,
                                cl.ctrl_core_cmd))
            for lane in range(2):
                self.lane_run[(c, lane)] = None

    def start(self):
        if not self.running:
            self.running = True
            cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    def error(self, msg):
        if len(self.errors) < 200:
            self.errors.append(f"verify monitor, eclk {self.cycle}: {msg}")

    # -- queries --------------------------------------------------------------------------------
    def lanes_busy(self) -> int:
        try:
            return bin(int(self.h_busy.value)).count("1")
        except ValueError:
            return 0

    def runs_of(self, tag: int) -> List[Tuple[int, int, int, int, int]]:
        return [t for j in self.by_tag.get(tag, []) for t in j.takes]

    def started(self, tag: int) -> bool:
        return bool(self.runs_of(tag))

    def paired_total(self) -> int:
        return sum(self.pair_roles.values())

    def summary(self) -> str:
        pr = ", ".join(f"{a}+{b} {n}" for (a, b), n in sorted(self.pair_roles.items()))
        nv = sum(1 for j in self.jobs if j.en)
        return (f"jobs {len(self.jobs)} ({nv} verified); paired CORE_BLOCK commands "
                f"{self.paired_total()} ({pr or 'none'}); single-lane CORE_BLOCK "
                f"{self.single_blocks}")

    # -- sampling -------------------------------------------------------------------------------
    async def _run(self):
        clk = self.dut.eclk
        while self.running:
            await RisingEdge(clk)
            self.cycle += 1
            try:
                if not int(self.dut.eresetn.value):
                    self.win.clear()
                    continue
                self._sample()
            except ValueError:
                continue

    def _sample(self):
        v, r, d = self.h_cmd
        if int(v.value) and int(r.value):
            w = int(d.value)
            if not (w >> CMD_KIND_LSB) & 1:
                desc = tlm.HceDescriptor.unpack(((w >> JOB_DESC_LSB) & ((1 << 512) - 1))
                                                .to_bytes(64, "little"))
                vf = w & ((1 << JOB_VFY_W) - 1)
                job = VfyJob((w >> JOB_ID_LSB) & 0xF, desc.tag, (w >> JOB_QUEUE_LSB) & 7,
                             (w >> JOB_SQ_IDX_LSB) & 0xFFFF, desc.alg, desc.op,
                             (vf >> 27) & 1, (vf >> 26) & 1, (vf >> 24) & 3,
                             vf & ((1 << VFY_TMO_W) - 1), self.cycle)
                if job.job_id in self.win:
                    self.error(f"job id {job.job_id} enters while {self.win[job.job_id]} holds it")
                self.win[job.job_id] = job
                self.jobs.append(job)
                self.by_tag[job.tag].append(job)
                if not job.en and job.tmo:
                    self.error(f"{job}: unverified job stamped with time-out {job.tmo}")
        v, r, d = self.h_job
        vb = int(v.value)
        if vb and (int(r.value) & vb):
            core = vb.bit_length() - 1
            jw = int(d.value)
            role = (jw >> CJ_ROLE_LSB) & 3
            peer = (jw >> CJ_PEER_LSB) & 7
            lane = (jw >> CJ_LANE_LSB) & 1
            jid = (jw >> CJ_ID_LSB) & 0xF
            job = self.win.get(jid)
            if job is None:
                self.error(f"core-job take of job id {jid} on core {core} without a window "
                           f"entry")
            else:
                job.takes.append((self.cycle, core, lane, role, peer))
                self.lane_run[(core, lane)] = (job, role)
        v, r, d = self.h_out
        if int(v.value) and int(r.value):
            ow = int(d.value)
            if (ow >> OUT_KIND_LSB) & 1:
                jid = (ow >> OUT_JOB_ID_LSB) & 0xF
                st = (ow >> OUT_STATUS_LSB) & 0xFF
                job = self.win.get(jid)
                if job is None:
                    self.error(f"STATUS 0x{st:02x} for job id {jid} without a window entry")
                else:
                    self._check_attempt(job)
                    if st != ST_RETRY:
                        job.status = st
                        del self.win[jid]
        for c in range(self.cfg.num_cores):
            hv, hr, hc = self.h_core[c]
            if int(hv.value) and int(hr.value):
                cmd = int(hc.value)
                if (cmd >> CMD_OP_LSB) & 7 != CORE_BLOCK:
                    continue
                mask = (cmd >> CMD_MASK_LSB) & 3
                self.block_log[c].append((self.cycle, mask))
                self.block_runs[c].append((self.cycle, mask) + tuple(
                    (lr[0].tag, lr[1]) if lr else None
                    for lr in (self.lane_run[(c, 0)], self.lane_run[(c, 1)])))
                if mask == 3:
                    names = []
                    for lane in range(2):
                        lr = self.lane_run[(c, lane)]
                        names.append(ROLE_NAME[lr[1]] if lr else "?")
                    # two roles of one job on one core would break the core rule
                    l0, l1 = self.lane_run[(c, 0)], self.lane_run[(c, 1)]
                    if l0 and l1 and l0[0] is l1[0] and l0[1] != l1[1]:
                        self.error(f"core {c}: primary and copy of {l0[0]} paired on one core")
                    self.pair_roles[tuple(sorted(names))] += 1
                    self.pair_roles_core[(c,) + tuple(sorted(names))] += 1
                else:
                    self.single_blocks += 1

    def _check_attempt(self, job: VfyJob):
        """The takes of the attempt that ends now (those since the last ST_RETRY)."""
        takes = job.takes[job.checked_takes:]
        job.checked_takes = len(job.takes)
        prim = [t for t in takes if t[3] == ROLE_PRIMARY]
        copy = [t for t in takes if t[3] == ROLE_COPY]
        plain = [t for t in takes if t[3] == ROLE_NONE]
        bad = [t for t in takes if t[3] not in (ROLE_NONE, ROLE_PRIMARY, ROLE_COPY)]
        if bad:
            self.error(f"{job}: core job with role {bad[0][3]}")
        if not takes:
            # ended without running (an abort that met the entry in the window)
            return
        if not job.en:
            if prim or copy or len(plain) != 1:
                self.error(f"{job}: unverified job ran as {takes}")
            elif job.mode == 1 and plain[0][1] == job.core:
                self.error(f"{job}: unverified job on the reserved core {job.core}")
            return
        if len(prim) != 1 or len(copy) != 1 or plain:
            self.error(f"{job}: verified attempt ran as {takes} (one primary and one copy "
                       f"expected)")
            return
        pc, pcore, plane, _, ppeer = prim[0]
        cc, ccore, clane, _, cpeer = copy[0]
        if ccore == pcore:
            self.error(f"{job}: copy on its primary's core {pcore}")
        if cc - pc < VFY_LAG:
            self.error(f"{job}: copy taken {cc - pc} eclk after its primary (at least "
                       f"{VFY_LAG})")
        if ppeer != 2 * ccore + clane or cpeer != 2 * pcore + plane:
            self.error(f"{job}: primary core {pcore} lane {plane} peer {ppeer}, copy core "
                       f"{ccore} lane {clane} peer {cpeer}: each names the other's stream")
        if job.mode == 1:
            if ccore != job.core:
                self.error(f"{job}: RESERVED copy on core {ccore}, not the reserved core")
            if pcore == job.core:
                self.error(f"{job}: RESERVED primary on the reserved core {pcore}")

    def check_end(self, tags_verified: Dict[int, bool]):
        """End of a test: every job the test submitted carried the stamp the test expects
        (verified by policy or descriptor flag, else not), and nothing is left in the window."""
        for tag, want in tags_verified.items():
            js = self.by_tag.get(tag, [])
            for j in js:
                if bool(j.en) != want:
                    self.error(f"{j}: stamped vfy {j.en}, {int(want)} expected (policy or "
                               f"descriptor flag)")
        if self.win:
            self.error(f"jobs left in the window at the end: "
                       f"{[str(j) for j in self.win.values()]}")
