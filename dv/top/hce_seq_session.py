"""Sequence of one multi-part session (FIRST, updates, LAST, then optional SQUEEZE parts) on one
context slot, and the helpers that plan its chunks.

Ordering rule of the specification: jobs on one context run in SQ order, one at a time, across
all queues; SQ order across queues is not defined. So the parts of a session that stay on one
queue are submitted back to back, and a part that goes to another queue than the part before it
is submitted only after that part's completion record was popped. The model (hce_tlm) predicts
every part when it is placed in its SQ, which is then the order in which the engine runs the
parts of that context."""

from __future__ import annotations

import random
from typing import Callable, List, Optional

from pyuvm import uvm_sequence

import hce_tlm as tlm
from hce_job_item import HceJobItem
from hce_timing import aclk_cycles


def chunk_len(rng: random.Random, alg: str, max_blocks: int = 3) -> int:
    """A chunk size of a session part: zero, a partial block, whole blocks, or within 9 bytes
    of a block (rate) boundary."""
    bsz = tlm.BLOCK_BYTES[alg]
    kind = rng.random()
    if kind < 0.12:
        return 0
    if kind < 0.35:
        return rng.randint(1, bsz - 1)
    if kind < 0.55:
        return bsz * rng.randint(1, max_blocks)
    k = rng.randint(0, max_blocks)
    return max(0, k * bsz + rng.randint(-9, 9))


def xof_out_len(rng: random.Random, alg: str) -> int:
    """An XOF output length: default (0), one byte, inside one rate block, or several."""
    rate = tlm.BLOCK_BYTES[alg]
    return rng.choice((0, 1, rng.randint(2, rate - 1), rate, rng.randint(rate + 1, 3 * rate)))


def cshake_ns(rng: random.Random):
    """cSHAKE N and S of a session's FIRST part: empty (SHAKE), short, or S past one rate."""
    c = rng.random()
    if c < 0.2:
        return b"", b""
    if c < 0.85:
        return rng.randbytes(rng.randint(0, 12)), rng.randbytes(rng.randint(1, 30))
    return rng.randbytes(rng.randint(0, 6)), rng.randbytes(rng.randint(170, 260))


class HceSessionPart:
    """One planned part: queue, session flags, source chunk, output length (LAST/SQUEEZE)."""

    def __init__(self, queue: int, flags: int, msg: bytes = b"", out_len: int = 0,
                 n: bytes = b"", s: bytes = b""):
        self.queue = queue
        self.flags = flags
        self.msg = msg
        self.out_len = out_len
        self.n = n
        self.s = s


def plan_session(rng: random.Random, alg: str, queues: List[int], spread: bool,
                 min_parts: int = 2, max_parts: int = 5, max_blocks: int = 3,
                 squeezes: int = 0) -> List[HceSessionPart]:
    """FIRST, updates and LAST (and `squeezes` SQUEEZE parts for an XOF) with random chunks;
    on one random queue, or each part on a random queue when spread."""
    nparts = rng.randint(min_parts, max_parts)
    home = rng.choice(queues)
    parts = []
    for i in range(nparts):
        q = rng.choice(queues) if spread else home
        flags = (tlm.FLAG_FIRST if i == 0 else 0) | (tlm.FLAG_LAST if i == nparts - 1 else 0)
        p = HceSessionPart(q, flags, rng.randbytes(chunk_len(rng, alg, max_blocks)))
        if i == 0 and alg.startswith("cshake"):
            p.n, p.s = cshake_ns(rng)
        if i == nparts - 1:
            if alg in tlm.XOF_ALGS:
                p.out_len = xof_out_len(rng, alg)
            elif rng.random() < 0.2:
                p.out_len = rng.randint(1, tlm.DIGEST_BYTES[alg])
        parts.append(p)
    if alg in tlm.XOF_ALGS:
        for _ in range(squeezes):
            q = rng.choice(queues) if spread else home
            parts.append(HceSessionPart(q, tlm.FLAG_SQUEEZE, b"", xof_out_len(rng, alg)))
    return parts


async def wait_completed(env, item: HceJobItem, poll: int = 32) -> None:
    """Wait until the item is in its SQ and software has popped its completion record."""
    while item.expect is None or \
            env.sb.live.get((item.queue, item.sq_idx)) is item.expect:
        await aclk_cycles(env.dut.aclk, poll)


class HceSeqSession(uvm_sequence):
    """Submits the parts of one session on context slot `slot`, in order."""

    def __init__(self, name="hce_seq_session", env=None, alg="sha256", slot=0, parts=None,
                 rng=None, wait_every_part=False,
                 on_item: Optional[Callable[[HceJobItem], None]] = None):
        super().__init__(name)
        self.env = env
        self.alg = alg
        self.slot = slot
        self.parts = list(parts or [])
        self.rng = rng or random.Random(0)
        self.wait_every_part = wait_every_part
        self.on_item = on_item
        self.items: List[HceJobItem] = []

    def make_item(self, i: int, p: HceSessionPart) -> HceJobItem:
        it = HceJobItem(f"{self.get_name()}_p{i}")
        it.queue = p.queue
        it.alg = self.alg
        it.msg = p.msg
        it.out_len = p.out_len
        it.n, it.s = p.n, p.s
        it.session_flags = p.flags
        it.ctx_slot = self.slot
        it.src_offset = self.rng.choice((0, 0, self.rng.randrange(64)))
        it.dst_offset = self.rng.choice((0, self.rng.randrange(64)))
        it.irq = self.rng.random() < 0.7
        return it

    async def body(self):
        prev = None
        for i, p in enumerate(self.parts):
            if prev is not None and (self.wait_every_part or prev.queue != p.queue):
                await wait_completed(self.env, prev)
            it = self.make_item(i, p)
            if self.on_item:
                self.on_item(it)
            await self.start_item(it)
            await self.finish_item(it)
            self.items.append(it)
            prev = it
        if prev is not None:
            await wait_completed(self.env, prev)
