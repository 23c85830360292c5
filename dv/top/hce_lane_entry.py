"""One window entry as the core-lane occupancy monitor (hce_lane_monitor) models it: arrival
order, queue, SQ index, tag, algorithm and operation, context use, SHA-224/256 class, state
(wait, issue, run, abort), the core-lane it runs on, retries and a pending abort."""

from __future__ import annotations

import hce_tlm as tlm


def is_sha256_class(alg: int, op: int) -> bool:
    """SHA-224/256 class of the placement rule: SHA-224 or SHA-256 with any operation but
    KMAC and TREE (a TREE job runs on lane 0 of a core with both lanes idle and is never
    paired)."""
    return alg in (0, 1) and op not in (tlm.OP_KMAC, tlm.OP_TREE)


class HceLaneEntry:
    """Built from the descriptor of a job as it enters the dispatcher's window."""

    __slots__ = ("job_id", "seq", "queue", "sq_idx", "tag", "alg", "op", "flags", "ctx",
                 "state", "core", "lane", "retries", "uses_ctx", "sha", "aborted",
                 "reads_ctx_only")

    def __init__(self, job_id, seq, queue, sq_idx, d: tlm.HceDescriptor):
        self.job_id = job_id
        self.seq = seq
        self.queue = queue
        self.sq_idx = sq_idx
        self.tag = d.tag
        self.alg = d.alg
        self.op = d.op
        self.flags = d.flags
        self.ctx = d.ctx_slot
        one_shot = (d.flags & (tlm.FLAG_FIRST | tlm.FLAG_LAST | tlm.FLAG_SQUEEZE)) == \
            (tlm.FLAG_FIRST | tlm.FLAG_LAST)
        self.uses_ctx = d.op in (tlm.OP_CHAIN, tlm.OP_TREE) or not one_shot
        # CHAIN and TREE jobs only read their midstate: two of them on one slot do not wait
        # for each other (dispatcher page, blk_ctx)
        self.reads_ctx_only = d.op in (tlm.OP_CHAIN, tlm.OP_TREE)
        self.sha = is_sha256_class(d.alg, d.op)
        self.state = "wait"   # wait, issue, run, abort
        self.core = None
        self.lane = None
        self.retries = 0
        self.aborted = False   # its queue was aborted while it was issued or running

    def __str__(self):
        return (f"job{self.job_id}(q{self.queue} sq{self.sq_idx} tag=0x{self.tag:08x} "
                f"{tlm.ALG_NAME.get(self.alg, self.alg)} {self.state})")
