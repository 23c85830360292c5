"""Job items of CHAIN and TREE jobs and of the HASH parts that make their midstates, with the
random parameter plans of the chain and tree tests (unit interfaces, "Chain, tree, key and MAC
channels": Descriptor rules).

A CHAIN or TREE item is an HceJobItem whose template travels in the item's N field (the driver
places it as the auxiliary buffer, aux_len0 = template bytes, aux_len1 = 0), whose leaves are
the item's message (TREE: src_len = leaf_count * node_len) and whose operation and parameters
are descriptor overrides. Its midstate is the context a HASH part with first set and last clear
saved over a prefix of whole blocks (0 blocks: the initial state)."""

from __future__ import annotations

import random
from typing import Optional, Tuple

import hce_tlm as tlm
from hce_job_item import HceJobItem


async def require_cts(env, op: int) -> None:
    """The CHAIN and TREE tests run on a build with the chain and tree sequencers: FEATURE bit
    5 (CHAIN) or 6 (TREE) must be set, and the build has sessions (the midstates). The model
    then predicts the operation; without the bit the test fails here and the engine's
    UNSUPPORTED completions fail it again, record by record."""
    bit = tlm.FEAT_CHAIN if op == tlm.OP_CHAIN else tlm.FEAT_TREE
    feat = await env.csr.read(tlm.REG_FEATURE)
    if not (feat >> bit) & 1:
        env.sb.error(f"FEATURE 0x{feat:08x}: bit {bit} "
                     f"({'CHAIN' if op == tlm.OP_CHAIN else 'TREE'}) clear, the build has no "
                     f"{'chain' if op == tlm.OP_CHAIN else 'tree'} sequencer")
    if not (feat >> tlm.FEAT_SESSIONS) & 1:
        env.sb.error(f"FEATURE 0x{feat:08x}: bit {tlm.FEAT_SESSIONS} (sessions) clear: no "
                     f"midstate can be saved")
    env.model.sessions_supported = True
    env.model.unsupported_ops = tuple(o for o in env.model.unsupported_ops if o != op)


def midstate_item(queue: int, alg: str, slot: int, prefix: bytes,
                  rng: Optional[random.Random] = None) -> HceJobItem:
    """HASH part with first set and last clear over the prefix (whole blocks): the context
    that CHAIN and TREE jobs restore as their midstate."""
    assert len(prefix) % tlm.BLOCK_BYTES[alg] == 0
    it = HceJobItem(f"mid_{alg}_{len(prefix)}_slot{slot}")
    it.queue = queue
    it.alg = alg
    it.msg = prefix
    it.session_flags = tlm.FLAG_FIRST
    it.ctx_slot = slot
    if rng is not None:
        it.src_offset = rng.choice((0, rng.randrange(64)))
    return it


def chain_item(queue: int, alg: str, slot: int, template: bytes, cp: tlm.HceChainParams,
               out_len: int = 0, rng: Optional[random.Random] = None) -> HceJobItem:
    it = HceJobItem(f"chain_{alg}_{cp.steps}_slot{slot}")
    it.queue = queue
    it.alg = alg
    it.ctx_slot = slot
    it.n = template
    it.out_len = out_len
    it.desc_overrides = {"op": tlm.OP_CHAIN, "params": cp.pack()}
    it.cts_params = cp
    if rng is not None:
        it.dst_offset = rng.choice((0, rng.randrange(64)))
    return it


def tree_item(env, queue: int, alg: str, slot: int, template: bytes, leaves: bytes,
              tp: tlm.HceTreeParams, out_len_zero: bool = False,
              rng: Optional[random.Random] = None) -> HceJobItem:
    """TREE item; the scratch buffer (64 bytes per live entry the tree can have) is placed
    here when tp.scratch_addr is 0. out_len_zero: the descriptor's out_len is 0 (else
    node_len); the driver's destination is node_len bytes either way."""
    if not tp.scratch_addr:
        s_max, _ = tlm.tree_spill_plan(tp.leaf_count, 2)
        tp.scratch_addr = env.mem_agent.alloc(tlm.SPILL_ENTRY_BYTES * s_max, align=64)
    it = HceJobItem(f"tree_{alg}_{tp.leaf_count}x{tp.node_len}_slot{slot}")
    it.queue = queue
    it.alg = alg
    it.ctx_slot = slot
    it.n = template
    it.msg = leaves
    it.out_len = tp.node_len
    it.desc_overrides = {"op": tlm.OP_TREE, "params": tp.pack()}
    if out_len_zero:
        it.desc_overrides["out_len"] = 0
    it.cts_params = tp
    if rng is not None:
        it.src_offset = rng.choice((0, rng.randrange(64)))
        it.dst_offset = rng.choice((0, rng.randrange(64)))
    return it


def random_chain(rng: random.Random, alg: str, steps: Optional[int] = None,
                 two_offsets: Optional[bool] = None,
                 width: Optional[int] = None) -> Tuple[bytes, tlm.HceChainParams, int]:
    """A random template (1 byte up to one block with its padding), counter width 1..4 at one
    or two offsets, feedback of 1..digest bytes anywhere (overlaps with the counter included),
    random first counter value near the wrap now and then, and the last step's output length
    (0 default, a truncation, or any XOF length)."""
    tmax = tlm.cts_template_max(tlm.OP_CHAIN, alg)
    dlen = tlm.DIGEST_BYTES[alg]
    width = width or rng.randint(1, 4)
    kind = rng.random()
    if kind < 0.15:
        tl = rng.randint(width, min(tmax, width + 8))
    elif kind < 0.4:
        tl = tmax
    else:
        tl = rng.randint(max(width, 8), tmax)
    if two_offsets is None:
        two_offsets = rng.random() < 0.5
    off0 = rng.randint(0, tl - width)
    off1 = rng.randint(0, tl - width) if two_offsets else tlm.FIELD_UNUSED
    fb_len = rng.choice((1, min(dlen, tl), rng.randint(1, min(dlen, tl))))
    fb_off = rng.randint(0, tl - fb_len)
    if steps is None:
        steps = rng.choice((1, 2, rng.randint(3, 12), rng.randint(3, 30)))
    top = 1 << (8 * width)
    start = rng.choice((0, 1, top - 1, top - rng.randint(1, min(top, steps + 1)),
                        rng.randrange(1 << 32)))
    cp = tlm.HceChainParams(steps=steps, ctr_off0=off0, ctr_off1=off1, ctr_width=width,
                            fb_off=fb_off, fb_len=fb_len, ctr_start=start)
    if alg in tlm.XOF_ALGS:
        out_len = rng.choice((0, 1, rng.randint(1, 64), rng.randint(65, 400)))
    else:
        out_len = rng.choice((0, 0, rng.randint(1, dlen)))
    return rng.randbytes(tl), cp, out_len


def random_tree(rng: random.Random, alg: str, leaf_count: int,
                node_len: int) -> Tuple[bytes, tlm.HceTreeParams]:
    """A random template with room for the two children (up to two SHA-2 blocks with the
    padding, one rate block for SHA-3 and SHAKE), children, height and index at random
    offsets (height and index unused now and then; the fields may overlap the children, the
    later field wins)."""
    tmax = tlm.cts_template_max(tlm.OP_TREE, alg)
    need = 2 * node_len
    assert need <= tmax, f"{alg}: node_len {node_len} does not fit a template"
    tl = rng.choice((need, min(tmax, need + rng.randint(1, 16)), rng.randint(need, tmax)))
    child_off = rng.randint(0, tl - need)
    height_off = tlm.FIELD_UNUSED if rng.random() < 0.15 else rng.randint(0, tl - 1)
    index_off = tlm.FIELD_UNUSED if rng.random() < 0.15 or tl < 4 else \
        rng.randint(0, tl - 4)
    tp = tlm.HceTreeParams(leaf_count=leaf_count, child_off=child_off, height_off=height_off,
                           index_off=index_off, node_len=node_len)
    return rng.randbytes(tl), tp


def completed_status(env, item: HceJobItem) -> Optional[int]:
    """Status of the item's completion record as it arrived (the scoreboard keeps every non-OK
    record), None while the record has not been popped. The expectation's status is the
    prediction; an accepted alternative (allow_status) replaces it when it arrives."""
    exp = item.expect
    if exp is None or env.sb.live.get((item.queue, item.sq_idx)) is exp:
        return None
    for e, cpl in env.sb.error_completions:
        if e is exp:
            return cpl.status
    return tlm.ST_OK


def log_cts_results(test, items) -> None:
    """One INFO line per CHAIN or TREE item: operation, algorithm, prefix bytes, template
    bytes, parameters, output length, the status that arrived and whether the destination
    holds the model's output (a failing job's line names the parameters to reproduce it)."""
    env = test.env
    for it in items:
        op = it.desc_overrides.get("op")
        exp = it.expect
        if op not in (tlm.OP_CHAIN, tlm.OP_TREE) or exp is None:
            continue
        st = completed_status(env, it)
        got = env.mem_agent.read(exp.dst_addr, len(exp.out_data)) if exp.out_data else b""
        same = "match" if exp.out_data and got == exp.out_data else "DIFFER"
        prefix = len(exp.msg) - len(it.n)
        test.logger.info("%s q%d sq%d %s prefix=%d template=%d %s out_len=%d status=%s %s",
                         "CHAIN" if op == tlm.OP_CHAIN else "TREE", it.queue, it.sq_idx,
                         it.alg, prefix, len(it.n), getattr(it, "cts_params", None),
                         it.out_len, tlm.STATUS_NAME.get(st, st),
                         same if st == tlm.ST_OK else "")


def chain_timeline(mon, runs) -> str:
    """Where the eclk of single-lane CHAIN runs go, from the lane monitor: per run the head
    (dispatch to the first CORE_BLOCK handshake of its core), the step loop (median eclk between
    its core's CORE_BLOCK handshakes inside the run) and the tail (last CORE_BLOCK to the STATUS
    word), and the gap from one run's STATUS to the next dispatch on the same core; medians
    (and the head's range)."""
    heads, loops, tails, gaps = [], [], [], []
    by_core = {}
    for r in runs:
        blocks = [cy for cy, _ in mon.block_log.get(r["core"], []) if r["start"] <= cy <= r["end"]]
        if not blocks:
            continue
        heads.append(blocks[0] - r["start"])
        tails.append(r["end"] - blocks[-1])
        loops += [b - a for a, b in zip(blocks, blocks[1:])]
        by_core.setdefault(r["core"], []).append((r["start"], r["end"]))
    for spans in by_core.values():
        spans.sort()
        gaps += [b[0] - a[1] for a, b in zip(spans, spans[1:])]

    def med(v):
        return sorted(v)[len(v) // 2] if v else "n/a"
    return (f"head_eclk={med(heads)} (min {min(heads, default='n/a')}, max "
            f"{max(heads, default='n/a')}) step_loop_eclk={med(loops)} tail_eclk={med(tails)} "
            f"status_to_next_dispatch_eclk={med(gaps)} (medians)")
