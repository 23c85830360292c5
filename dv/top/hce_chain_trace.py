"""Cycle trace of CHAIN job heads at the top level (passive, eclk).

It reads engine-side probes that hce_top_public.vlt makes readable (never driven) and logs, per
core, the eclk cycle of each event of a job's head: the job handshake into the cluster, the
context-store requests taken from the cluster, the save/restore
engine's lane request and done pulse, each pass take, the read command and the first read beat
of each lane, the padding start, the first and last message word into the padding unit, the
block-ready of the padding unit and every core command handshake (CORE_INIT, CORE_BLOCK,
CORE_DIGEST). head_report() gives, for every job, each event's first cycle relative to the job
handshake; budget() the medians over the jobs. The trace is a measurement aid (INFO figures);
it checks nothing.
"""

from __future__ import annotations

import collections
from typing import Dict, List, Tuple

import cocotb
from cocotb.triggers import RisingEdge

CMD_MASK_LSB = 1 + 4
CMD_OP_LSB = CMD_MASK_LSB + 2
OPS = {0: "init", 1: "block", 2: "permute", 3: "digest", 4: "clear"}

# Events of a head, in the order they are reported.
HEAD_EVENTS = ("job", "rst_req", "ctx_first", "ctx_last", "ctx_reqs", "rst_done", "pass0",
               "rd_cmd", "rd_beat", "pad_start", "msg_first", "msg_last", "blk_ready", "init",
               "block")


class HceChainTrace:
    """Per-core event log; start() then read heads() once the jobs are done."""

    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.running = False
        self.cycle = 0
        self.log: Dict[int, List[Tuple[int, str]]] = collections.defaultdict(list)

    def start(self):
        if not self.running:
            self.running = True
            cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    async def _run(self):
        et = self.dut.u_eng_top
        cls = [et.gen_cluster[c].u_cluster for c in range(self.cfg.num_cores)]
        prev_blk = [0] * len(cls)
        prev_msg = [0] * len(cls)
        while self.running:
            await RisingEdge(self.dut.eclk)
            self.cycle += 1
            for c, cl in enumerate(cls):
                try:
                    self._sample(c, cl, prev_blk, prev_msg)
                except ValueError:
                    continue

    def _ev(self, c, name):
        self.log[c].append((self.cycle, name))

    def _sample(self, c, cl, prev_blk, prev_msg):
        if int(cl.job_valid_i.value) & int(cl.job_ready_o.value):
            self._ev(c, "job")
        if int(cl.ctx_req_valid_o.value) & int(cl.ctx_req_ready_i.value):
            self._ev(c, "ctx")
        # The lane control's restore requests and done pulses are inside the cluster
        # controller (hce_cluster_lanes).
        if int(cl.u_lanes.lane_rst_req.value):
            self._ev(c, "rst_req")
        if int(cl.u_lanes.ctx_lane_done.value):
            self._ev(c, "rst_done")
        if int(cl.cts_ctrl_pass_valid.value) & int(cl.ctrl_cts_pass_ready.value):
            self._ev(c, "pass")
        if int(cl.rd_cmd_valid_o.value) & int(cl.rd_cmd_ready_i.value):
            self._ev(c, "rd_cmd")
        if int(cl.rd_valid_i.value) & int(cl.rd_ready_o.value):
            self._ev(c, "rd_beat")
        if int(cl.ctrl_pad_start.value):
            self._ev(c, "pad_start")
        msg = int(cl.cts_pad_valid.value) & int(cl.cts_pad_ready.value)
        if msg:
            self._ev(c, "msg")
        if not msg and prev_msg[c]:
            self._ev(c, "msg_end")
        prev_msg[c] = msg
        blk = int(cl.pad_ctrl_blk_ready.value)
        if blk and not prev_blk[c]:
            self._ev(c, "blk_ready")
        prev_blk[c] = blk
        if int(cl.ctrl_core_cmd_valid.value) & int(cl.core_ctrl_cmd_ready.value):
            op = (int(cl.ctrl_core_cmd.value) >> CMD_OP_LSB) & 0x7
            self._ev(c, OPS.get(op, "op?"))

    def heads(self) -> List[Dict[str, int]]:
        """For every job: the first cycle of each head event after its handshake, relative to
        it (events up to the first CORE_BLOCK). A burst of context-store requests is
        ctx_first .. ctx_last (the first and last request taken by the store before the first
        CORE_BLOCK), ctx_reqs their number."""
        out = []
        for c, evs in self.log.items():
            starts = [i for i, (_, n) in enumerate(evs) if n == "job"]
            for k, i in enumerate(starts):
                t0 = evs[i][0]
                end = starts[k + 1] if k + 1 < len(starts) else len(evs)
                h = {"core": c, "t0": t0}
                for cy, n in evs[i + 1:end]:
                    key = {"pass": "pass0", "msg": "msg_first", "msg_end": "msg_last",
                           "ctx": "ctx_first"}.get(n, n)
                    if n == "ctx":
                        h["ctx_last"] = cy - t0
                        h["ctx_reqs"] = h.get("ctx_reqs", 0) + 1
                    if key == "msg_last":
                        h.setdefault(key, cy - 1 - t0)
                        continue
                    if key not in h:
                        h[key] = cy - t0
                    if key == "block":
                        break
                out.append(h)
        return out

    def budget(self) -> str:
        """Medians over all jobs of each head event, eclk after the job handshake."""
        hs = self.heads()

        def med(v):
            return sorted(v)[len(v) // 2] if v else "n/a"
        parts = []
        for n in HEAD_EVENTS[1:]:
            v = [h[n] for h in hs if n in h]
            parts.append(f"{n}={med(v)}")
        return f"jobs={len(hs)} " + " ".join(parts) + " (eclk after the job handshake, medians)"

    def by_order(self) -> str:
        """The same medians split by the job's order on its core (first job, second job...)."""
        hs = self.heads()
        groups = collections.defaultdict(list)
        per_core = collections.defaultdict(int)
        for h in sorted(hs, key=lambda h: h["t0"]):
            groups[per_core[h["core"]]].append(h)
            per_core[h["core"]] += 1

        def med(v):
            return sorted(v)[len(v) // 2] if v else "n/a"
        lines = []
        for k in sorted(groups):
            g = groups[k]
            parts = [f"{n}={med([h[n] for h in g if n in h])}" for n in HEAD_EVENTS[1:]]
            lines.append(f"job{k} (n={len(g)}): " + " ".join(parts))
        return "; ".join(lines)
