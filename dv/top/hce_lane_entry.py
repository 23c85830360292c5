"""One window entry as the core-lane occupancy monitor (hce_lane_monitor) models it: arrival
order, queue, SQ index, tag, algorithm and operation, context use, SHA-224/256 class, state
(wait, issue, run, abort), the core-lane it runs on, retries and a pending abort."""

from __future__ import annotations

import os

import hce_tlm as tlm


# A SHA-224/256 TREE job of fewer leaves is of the pairing class (lane 0 only); a larger one
# takes a whole core and runs on both lanes (dispatcher page, "TREE jobs").
TREE_PAIR_LEAVES = 8
# Tree contexts per core of the build (dv/top Makefile TREE_JOBS; 1 in both shipped
# configurations).
TREE_JOBS = int(os.environ.get("HCE_TREE_JOBS", "1") or 1)


def is_sha256_class(alg: int, op: int, leaf_count: int = 0) -> bool:
    """SHA-224/256 class of the placement rule: SHA-224 or SHA-256 with any operation but
    KMAC, and TREE only below TREE_PAIR_LEAVES leaves (such a tree runs on lane 0 and may be
    paired; a larger TREE job takes lane 0 of a core with both lanes idle)."""
    if op == tlm.OP_TREE:
        return alg in (0, 1) and leaf_count < TREE_PAIR_LEAVES
    return alg in (0, 1) and op != tlm.OP_KMAC


class HceLaneEntry:
    """Built from the descriptor of a job as it enters the dispatcher's window."""

    __slots__ = ("job_id", "seq", "queue", "sq_idx", "tag", "alg", "op", "flags", "ctx",
                 "state", "core", "lane", "retries", "uses_ctx", "sha", "aborted",
                 "reads_ctx_only", "lane0", "tree_pair")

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
        leaves = tlm.HceTreeParams.unpack(d.params).leaf_count if d.op == tlm.OP_TREE else 0
        self.sha = is_sha256_class(d.alg, d.op, leaves)
        # A TREE job runs on lane 0 only; with two tree contexts per core (HCE_TREE_JOBS=2) a
        # SHA-224/256 tree of the pairing class takes either lane, as its class does.
        self.lane0 = d.op == tlm.OP_TREE and not (TREE_JOBS == 2 and self.sha)
        # a SHA-224/256 TREE of TREE_PAIR_LEAVES or more runs on both lanes of its core
        self.tree_pair = d.op == tlm.OP_TREE and d.alg in (0, 1) and \
            leaves >= TREE_PAIR_LEAVES
        self.state = "wait"   # wait, issue, run, abort
        self.core = None
        self.lane = None
        self.retries = 0
        self.aborted = False   # its queue was aborted while it was issued or running

    def __str__(self):
        return (f"job{self.job_id}(q{self.queue} sq{self.sq_idx} tag=0x{self.tag:08x} "
                f"{tlm.ALG_NAME.get(self.alg, self.alg)} {self.state})")
