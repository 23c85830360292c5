"""Core-lane occupancy monitor of the Abacus-HCE top level (passive, eclk).

It watches engine-side probes that hce_top_public.vlt makes readable (never driven): the job
FIFO head and its handshake into the dispatcher (hce_eng_top cmd_*), the core-job offers and
their handshakes (disp_cl_job_valid, cl_disp_job_ready, disp_cl_job), each cluster's
lane_busy_o (cl_disp_lane_busy), the output FIFO input (out_*: every STATUS word) and each
cluster's core-command channel (ctrl_core_cmd_*: CORE_BLOCK commands and their lane mask).

From the specification only (Unit interfaces, "Engine channels for pairing, retry, sessions
and the RAS paths"; Dispatcher, "Selection and assignment") it keeps its own model of the
dispatcher's window (arrival order, queue order, context order, WAIT or issued or running)
and of the lanes as the selection sees them (Dispatcher, "Placement and selection" and "Ends
and parity retry": a lane is assigned from the offer of its job until the job's entry ends,
one cycle after its STATUS word passes the output arbiter, so the selection sees the lane free
RELEASE_LAG cycles after the word enters the output FIFO; a lane is also occupied while
lane_busy_o is high; an ended entry keeps its context from younger entries for as long), and
checks on every offer:

* the target lane is free;
* a job of the SHA-224/256 class (SHA-224 or SHA-256, any operation but KMAC) takes the free
  lane of a core whose other lane runs a job of that class when there is one, otherwise lane 0
  of a core with both lanes idle;
* every other job takes lane 0 of a core with both lanes idle;
* no older eligible job waits that also had a legal target (oldest first);

and on every cycle that an eligible job with a legal target (a freed lane beside a running
SHA-224/256 partner included) does not wait longer than REFILL_LIMIT eclk cycles while no
offer is pending. Two refinements of the dispatcher page: the pair hold (while a job of the
other class has its order satisfied and no core is idle, the SHA-224/256 jobs placed on pair
targets are counted; from PAIR_BYPASS_MAX on, pair targets are withheld until a core is idle
or no such job waits), and a job on a context may take lane 1 of an idle core (its resident
core-lane). An ST_RETRY of a job whose queue was aborted while it ran ends it ST_ABORTED. The
selection decides one cycle before its offer appears, from flops that lag the probes, so an
offer is legal when it is legal against any of the last SNAPSHOTS cycle states.

Pairing rate: every CORE_BLOCK command on a core is counted; a command with both lanes in its
mask runs two SHA-224/256 blocks paired (two jobs of the class, or the two lanes of one paired
SHA-224/256 TREE job), one with one lane whose job is of the SHA-224/256 class or a paired
tree runs one unpaired block. The rate is the share of SHA-224/256 blocks run paired.
ST_RETRY STATUS words send the job back to WAIT (it keeps its age), as the specification says.
"""

from __future__ import annotations

import collections
from typing import Dict, List, Optional, Tuple

import cocotb
from cocotb.triggers import RisingEdge
from pyuvm import uvm_component

import hce_tlm as tlm
from hce_lane_entry import HceLaneEntry

CORE_BLOCK = 1
# Bit positions in the packed hce_out_word_t (kind, job_id, data[63:0], nbytes[3:0], burst_end,
# spill, spill_hdr, status[7:0], detail[15:0], from the top) and hce_core_cmd_t (op[2:0],
# lane_mask[1:0], alg[3:0], mid) of hce_pkg.
OUT_STATUS_LSB = 16
OUT_JOB_ID_LSB = 16 + 8 + 2 + 1 + 4 + 64
OUT_KIND_LSB = OUT_JOB_ID_LSB + 4
CMD_MASK_LSB = 1 + 4
CMD_OP_LSB = CMD_MASK_LSB + 2
# hce_eng_cmd_t (hce_disp_pkg): kind, abort_mask[7:0], job (hce_job_t: job_id[3:0], queue[2:0],
# sq_idx[15:0], desc[511:0], vfy: en, mode, core[1:0], tmo[23:0]); the first field is the most
# significant.
JOB_VFY_W = 1 + 1 + 2 + 24
JOB_DESC_LSB = JOB_VFY_W
JOB_SQ_IDX_LSB = JOB_DESC_LSB + 512
JOB_QUEUE_LSB = JOB_SQ_IDX_LSB + 16
JOB_ID_LSB = JOB_QUEUE_LSB + 3
CMD_MASK_LSB_ENG = JOB_ID_LSB + 4
CMD_KIND_LSB = CMD_MASK_LSB_ENG + 8
ST_RETRY = 0x7F
SNAPSHOTS = 4
REFILL_LIMIT = 16
PAIR_BYPASS_MAX = 8   # dispatcher page, pair hold
REFILL_AGE = 100   # a partner running this long: the offer refills a lane freed beside it
# The entry ends (and its lane is released) in the cycle after its STATUS word is taken from
# the output arbiter; the selection sees the lane free in the cycle after that.
RELEASE_LAG = 2


class HceLaneMonitor(uvm_component):
    """Passive monitor; attach(dut, cfg) then start(). Errors go to errors (the test adds
    them to the scoreboard's)."""

    def build_phase(self):
        self.errors: List[str] = []
        self.running = False
        self.cycle = 0
        self.reset_state()
        self.paired_blocks = 0      # CORE_BLOCK commands with both lanes (two blocks each)
        self.single_sha_blocks = 0  # CORE_BLOCK commands of one SHA-224/256 lane
        self.other_blocks = 0
        self.block_log: Dict[int, List[Tuple[int, int]]] = collections.defaultdict(list)
        self.runs: Dict[int, List[dict]] = collections.defaultdict(list)   # tag -> runs
        self.status_by_tag: Dict[int, List[int]] = collections.defaultdict(list)
        self.offers_checked = 0
        self.paired_offers = 0      # offers onto a core whose other lane ran SHA-224/256
        self.refills = 0            # of those, onto a partner that had run REFILL_AGE cycles
        self.holds = 0              # times the pair hold engaged
        self.max_eligible_sha = 0

    def reset_state(self):
        self.win: Dict[int, HceLaneEntry] = {}
        self.lane_job: Dict[Tuple[int, int], Optional[HceLaneEntry]] = {}
        self.seq = 0
        self.offer: Optional[Tuple[int, int, int]] = None   # (core, lane, job id) offered
        self.snaps = collections.deque(maxlen=SNAPSHOTS)
        self.idle_wait = 0
        self.busy_bits = 0
        self.hold_count = 0     # pair hold: SHA-224/256 jobs placed on pair targets
        self.hold = False
        # Ends not yet seen by the selection: (entry, (core, lane) or None, cycle of the STATUS
        # word, the entry left the window)
        self.ending: List[Tuple[HceLaneEntry, Optional[Tuple[int, int]], int, bool]] = []

    def attach(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        et = dut.u_eng_top
        self.h_cmd_v = et.cmd_valid_i
        self.h_cmd_r = et.cmd_ready_o
        self.h_cmd = et.cmd_i
        self.h_out_v = et.out_valid_o
        self.h_out_r = et.out_ready_i
        self.h_out = et.out_o
        self.h_job_v = et.disp_cl_job_valid
        self.h_job_r = et.cl_disp_job_ready
        self.h_job = et.disp_cl_job
        self.h_busy = et.cl_disp_lane_busy
        self.h_core = []
        for c in range(cfg.num_cores):
            cl = et.gen_cluster[c].u_cluster
            self.h_core.append((cl.ctrl_core_cmd_valid, cl.core_ctrl_cmd_ready,
                                cl.ctrl_core_cmd))
        for c in range(cfg.num_cores):
            for lane in range(2):
                self.lane_job[(c, lane)] = None

    def start(self):
        if not self.running:
            self.running = True
            cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    def error(self, msg):
        if len(self.errors) < 200:
            self.errors.append(f"lane monitor, eclk {self.cycle}: {msg}")

    # -- queries for the tests ----------------------------------------------------------------
    def where(self, tag: int) -> Optional[Tuple[int, int]]:
        """(core, lane) on which the job with this tag runs now, else None."""
        for e in self.win.values():
            if e.tag == tag and e.state == "run":
                return e.core, e.lane
        return None

    def pairing_rate(self) -> Optional[float]:
        tot = 2 * self.paired_blocks + self.single_sha_blocks
        return (2 * self.paired_blocks / tot) if tot else None

    def summary(self) -> str:
        rate = self.pairing_rate()
        rate_s = f"{100 * rate:.1f}%" if rate is not None else "n/a"
        return (f"pairing_rate={rate_s} (SHA-224/256 blocks run paired: "
                f"{2 * self.paired_blocks} of {2 * self.paired_blocks + self.single_sha_blocks}"
                f"; other blocks {self.other_blocks}; offers checked {self.offers_checked}, "
                f"onto a SHA-224/256 partner {self.paired_offers}, of them refills beside a "
                f"partner running {REFILL_AGE}+ eclk {self.refills}; pair hold engaged "
                f"{self.holds} times)")

    # -- sampling -----------------------------------------------------------------------------
    async def _run(self):
        dut = self.dut
        clk = dut.eclk
        ncores = self.cfg.num_cores
        while self.running:
            await RisingEdge(clk)
            self.cycle += 1
            try:
                if not int(dut.eresetn.value):
                    self.reset_state()
                    for c in range(ncores):
                        for lane in range(2):
                            self.lane_job[(c, lane)] = None
                    continue
                self._sample(ncores)
            except ValueError:
                # X or Z on a probe: only legal in reset
                continue

    def _assigned(self, c, lane) -> Optional[HceLaneEntry]:
        """The job the dispatcher has on the lane: running, offered, or ended less than
        RELEASE_LAG cycles ago (its assignment not yet released)."""
        e = self.lane_job[(c, lane)]
        if e is not None:
            return e
        if self.offer is not None and self.offer[:2] == (c, lane):
            return self.win.get(self.offer[2])
        for j, key, _, _ in self.ending:
            if key == (c, lane):
                return j
        return None

    def _occupied(self, c, lane, busy):
        return self._assigned(c, lane) is not None or (busy >> (2 * c + lane)) & 1

    def _snapshot(self, busy):
        """Per core: (lane 0 state, lane 1 state): None free, 'sha' a SHA-224/256 job, 'x'
        anything else occupying it."""
        snap = []
        for c in range(self.cfg.num_cores):
            st = []
            for lane in range(2):
                e = self._assigned(c, lane)
                if e is not None:
                    st.append("sha" if e.sha else "x")
                elif (busy >> (2 * c + lane)) & 1:
                    st.append("x")
                else:
                    st.append(None)
            snap.append(tuple(st))
        eligible = self._eligible()
        return snap, eligible, self.hold

    def _eligible(self) -> List[HceLaneEntry]:
        """WAIT entries that may start now: no older entry of their queue waits, and (on a
        context) no older entry on the same context is in the window at all, unless both only
        read it (CHAIN and TREE midstates); oldest first."""
        # a retried entry is back in WAIT once its entry has ended (its ST_RETRY word done)
        retrying = [j for j, _, _, left in self.ending if not left]
        waits = sorted((e for e in self.win.values() if e.state == "wait" and
                        all(e is not j for j in retrying)), key=lambda e: e.seq)
        held = list(self.win.values()) + [j for j, _, _, left in self.ending if left]
        out = []
        for e in waits:
            if any(o.seq < e.seq and o.queue == e.queue for o in waits):
                continue
            if e.uses_ctx and any(o.seq < e.seq and o.uses_ctx and o.ctx == e.ctx and
                                  not (o.reads_ctx_only and e.reads_ctx_only)
                                  for o in held):
                continue
            out.append(e)
        return out

    @staticmethod
    def _targets(sha: bool, snap, hold: bool = False, uses_ctx: bool = False,
                 lane0: bool = False) -> List[Tuple[int, int]]:
        """Legal (core, lane) targets of a job of the class in the snapshot. With the pair
        hold set, pair targets are withheld. A job on a context may take lane 1 of an idle core
        (its resident core-lane, dispatcher page, placement preference 3). A TREE job (lane0)
        takes lane 0 only."""
        idle = [c for c, (l0, l1) in enumerate(snap) if l0 is None and l1 is None]
        if sha and not hold:
            half = []
            for c, (l0, l1) in enumerate(snap):
                if l0 == "sha" and l1 is None and not lane0:
                    half.append((c, 1))
                elif l1 == "sha" and l0 is None:
                    half.append((c, 0))
            if half:
                return half
        if sha and uses_ctx and not lane0:
            return [(c, lane) for c in idle for lane in (0, 1)]
        return [(c, 0) for c in idle]

    def _check_offer(self, e: HceLaneEntry, core: int, lane: int) -> Optional[str]:
        """None when the offer is legal against one of the recent snapshots, else why not
        (against the latest)."""
        why = None
        for snap, eligible, hold in reversed(self.snaps):
            tg = self._targets(e.sha, snap, hold, e.uses_ctx, e.lane0)
            if (core, lane) not in tg:
                why = why or (f"{e} offered to core {core} lane {lane}; legal targets {tg} (lanes "
                       f"{snap})")
                continue
            older = [o for o in eligible if o.seq < e.seq and o is not e and
                     self._targets(o.sha, snap, hold, o.uses_ctx, o.lane0)]
            if older:
                why = why or (f"{e} offered to core {core} lane {lane} while the older eligible "
                       f"{older[0]} had a free target (lanes {snap})")
                continue
            return None
        return why or f"{e} offered before any snapshot"

    def _sample(self, ncores):
        busy = int(self.h_busy.value)
        self.busy_bits = busy
        self.ending = [x for x in self.ending if self.cycle < x[2] + RELEASE_LAG]
        # 1. a job (or an engine abort) enters the window
        if int(self.h_cmd_v.value) and int(self.h_cmd_r.value):
            w = int(self.h_cmd.value)
            kind = (w >> CMD_KIND_LSB) & 1
            if kind == 0:
                desc = tlm.HceDescriptor.unpack(((w >> JOB_DESC_LSB) & ((1 << 512) - 1))
                                                .to_bytes(64, "little"))
                sq_idx = (w >> JOB_SQ_IDX_LSB) & 0xFFFF
                queue = (w >> JOB_QUEUE_LSB) & 0x7
                job_id = (w >> JOB_ID_LSB) & 0xF
                if job_id < self.cfg.dispatch_window:
                    if job_id in self.win:
                        self.error(f"job id {job_id} enters the window while {self.win[job_id]} "
                                   f"holds it")
                    self.seq += 1
                    self.win[job_id] = HceLaneEntry(job_id, self.seq, queue, sq_idx, desc)
            else:
                mask = (w >> CMD_MASK_LSB_ENG) & 0xFF
                for e in self.win.values():
                    if (mask >> e.queue) & 1:
                        if e.state == "wait":
                            e.state = "abort"
                        else:
                            e.aborted = True
        # 2. core-job offers and handshakes
        vbits = int(self.h_job_v.value)
        if vbits:
            if vbits & (vbits - 1):
                self.error(f"job offered to more than one core (job_valid 0b{vbits:b})")
            core = vbits.bit_length() - 1
            jw = int(self.h_job.value)
            lane = (jw >> 354) & 1
            job_id = (jw >> 355) & 0xF
            e = self.win.get(job_id)
            if self.offer != (core, lane, job_id):
                self.offer = (core, lane, job_id)
                self.offers_checked += 1
                if e is None:
                    self.error(f"job id {job_id} offered to core {core} without a window entry")
                else:
                    why = self._check_offer(e, core, lane)
                    if why:
                        self.error(f"placement rule: {why}")
                    partner = self.lane_job[(core, 1 - lane)]
                    if partner is not None and partner.sha and e.sha:
                        self.paired_offers += 1
                        if self._hold_condition(busy):
                            self.hold_count += 1
                            if self.hold_count >= PAIR_BYPASS_MAX and not self.hold:
                                self.hold = True
                                self.holds += 1
                        runs = self.runs.get(partner.tag)
                        if runs and self.cycle - runs[-1]["start"] >= REFILL_AGE:
                            self.refills += 1
                    e.state = "issue"
            if (int(self.h_job_r.value) >> core) & 1:
                if self.lane_job[(core, lane)] is not None:
                    self.error(f"job id {job_id} taken on core {core} lane {lane}, which still "
                               f"runs {self.lane_job[(core, lane)]}")
                if e is not None:
                    e.state = "run"
                    e.core, e.lane = core, lane
                    self.lane_job[(core, lane)] = e
                    self.runs[e.tag].append({"core": core, "lane": lane, "start": self.cycle,
                                             "end": None, "status": None, "queue": e.queue,
                                             "retry": e.retries})
                self.offer = None
        else:
            self.offer = None
        # 3. STATUS words into the output FIFO
        if int(self.h_out_v.value) and int(self.h_out_r.value):
            ow = int(self.h_out.value)
            if (ow >> OUT_KIND_LSB) & 1:
                job_id = (ow >> OUT_JOB_ID_LSB) & 0xF
                status = (ow >> OUT_STATUS_LSB) & 0xFF
                e = self.win.get(job_id)
                if e is None:
                    self.error(f"STATUS word (0x{status:02x}) for job id {job_id}, which has no "
                               f"window entry")
                else:
                    key = None
                    if e.state == "run":
                        key = (e.core, e.lane)
                        self.lane_job[key] = None
                        if self.runs[e.tag]:
                            r = self.runs[e.tag][-1]
                            r["end"] = self.cycle
                            r["status"] = status
                    self.status_by_tag[e.tag].append(status)
                    if status == ST_RETRY:
                        if e.retries:
                            self.error(f"{e}: a second ST_RETRY (one retry per job)")
                        e.retries += 1
                        # a retry of an aborted queue ends ST_ABORTED from the dispatcher
                        e.state = "abort" if e.aborted else "wait"
                        e.core = e.lane = None
                    else:
                        del self.win[job_id]
                    self.ending.append((e, key, self.cycle, status != ST_RETRY))
        # 4. core commands: blocks and pairing
        for c in range(ncores):
            hv, hr, hc = self.h_core[c]
            if int(hv.value) and int(hr.value):
                cmd = int(hc.value)
                op = (cmd >> CMD_OP_LSB) & 0x7
                mask = (cmd >> CMD_MASK_LSB) & 0x3
                if op == CORE_BLOCK:
                    self.block_log[c].append((self.cycle, mask))
                    if mask == 3:
                        self.paired_blocks += 1
                        for lane in range(2):
                            j = self.lane_job[(c, lane)]
                            if j is not None and not (j.sha or j.tree_pair):
                                self.error(f"core {c}: paired CORE_BLOCK while lane {lane} runs "
                                           f"{j}")
                    else:
                        j = self.lane_job[(c, 1 if mask == 2 else 0)]
                        if j is not None and (j.sha or j.tree_pair):
                            self.single_sha_blocks += 1
                        else:
                            self.other_blocks += 1
        # 5. work conservation: an eligible job with a legal target and no offer pending
        if not self._hold_condition(busy):
            self.hold_count = 0
            self.hold = False
        snap = self._snapshot(busy)
        self.snaps.append(snap)
        lanes, eligible, hold = snap
        nsha = sum(1 for e in eligible if e.sha)
        self.max_eligible_sha = max(self.max_eligible_sha, nsha)
        placeable = [e for e in eligible
                     if self._targets(e.sha, lanes, hold, e.uses_ctx, e.lane0)]
        if placeable and self.offer is None:
            self.idle_wait += 1
            if self.idle_wait == REFILL_LIMIT:
                e = placeable[0]
                tg = self._targets(e.sha, lanes, hold, e.uses_ctx, e.lane0)
                self.error(f"{e} eligible with free targets {tg} for {REFILL_LIMIT} "
                           f"eclk cycles and nothing offered (lanes {lanes}, pair hold {hold})")
        else:
            self.idle_wait = 0

    def _hold_condition(self, busy) -> bool:
        """Pair hold counting runs while an entry of the other class has its order satisfied
        and no core is idle (dispatcher page, pair hold)."""
        if any(not self._occupied(c, 0, busy) and not self._occupied(c, 1, busy)
               for c in range(self.cfg.num_cores)):
            return False
        return any(not e.sha for e in self._eligible())

    # -- counts for the perf measurement --------------------------------------------------------
    def sha_jobs_waiting(self) -> int:
        return sum(1 for e in self.win.values() if e.state == "wait" and e.sha)

    def lanes_busy(self) -> int:
        return sum(1 for v in self.lane_job.values() if v is not None)
