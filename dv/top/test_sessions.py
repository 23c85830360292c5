"""test_sessions: interleaved multi-part sessions on every queue and every algorithm (SHA-2 all
six, SHA3-*, SHAKE, cSHAKE with empty, short and long N/S), each session on its own context
slot, with random chunk sizes (zero, partial and whole blocks, chunk boundaries within 9 bytes
of block or rate boundaries) and random truncation or XOF lengths on the LAST part. Datacenter-
RoT: 64 sessions on the 64 slots at once over 8 queues; Secure-boot: the 4 slots each run a
chain of sessions one after another (a new FIRST on a slot whose session ended), 16 sessions,
so four are interleaved at any time. Half of the sessions keep their parts on one queue and are
submitted back to back (the engine runs them in SQ order, one at a time); the others put every
part on a random queue and submit a part only after the previous part's completion (SQ order
across queues is not defined). Every OK output is checked against the model and against one-shot
hashlib / pycryptodome over all bytes of the session; FIRST and update parts complete OK with
no output and write nothing. Then REG_CTX_VALID matches the model's valid bits.

Directed restore checks follow (CTX_INVALID, detail = slot, no output, one error-log record
each): an update of a slot invalidated through REG_CTX_INVALIDATE, a LAST with another
algorithm than the session's, a SQUEEZE of an absorb-phase context, an update and a LAST of a
squeeze-phase context; a CTX_INVALID part changes nothing (the
session goes on); a context slot at NUM_CONTEXTS is DESC_INVALID (detail 9)."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_ctx_check import check_ctx_valid, check_error_log, require_sessions
from hce_job_item import HceJobItem
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import HceSeqSession, plan_session, wait_completed

ALGS = tuple(tlm.ALG_CODE)


class _SlotChain:
    """The sessions that run one after another on one context slot."""

    def __init__(self, test, slot, seqs):
        self.test = test
        self.slot = slot
        self.seqs = seqs

    async def start(self, seqr):
        for s in self.seqs:
            await s.start(seqr)


@pyuvm.test()
class test_sessions(HceBaseTest):
    SEED = 2101
    MAX_CYCLES = 900_000
    STALL_CYCLES = 40_000

    async def body(self):
        env = self.env
        await require_sessions(env)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        mem.reorder = True
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        nctx = self.cfg.num_contexts
        queues = list(range(nq))
        for q in queues:
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=(q % 2 == 0))
        nsess = 64 if not self.small else 16
        chains = {s: [] for s in range(min(nctx, nsess))}
        order = list(ALGS) * (nsess // len(ALGS) + 1)
        rng.shuffle(order)
        self.seqs = []
        spread_count = 0
        for i in range(nsess):
            alg = order[i] if i >= len(ALGS) else ALGS[i]
            slot = i % len(chains)
            spread = i % 2 == 1
            spread_count += spread
            parts = plan_session(rng, alg, queues, spread,
                                 max_blocks=3 if not self.small else 2)
            seq = HceSeqSession(f"s{i}_{alg}_slot{slot}", env=env, alg=alg, slot=slot,
                                parts=parts, rng=random.Random(rng.randrange(1 << 30)))
            chains[slot].append(seq)
            self.seqs.append(seq)
        await self.run_seqs([_SlotChain(self, s, c) for s, c in chains.items()])
        await self.wait_done()
        parts = sum(len(s.items) for s in self.seqs)
        algs_done = {s.alg for s in self.seqs}
        self.logger.info("%d sessions (%d spread over queues), %d parts, %d algorithms, "
                         "%d slots", nsess, spread_count, parts, len(algs_done), len(chains))
        if algs_done != set(ALGS):
            env.sb.error(f"sessions missed algorithms {set(ALGS) - algs_done}")
        ok = env.sb.status_count.get("OK", 0)
        if ok != parts:
            env.sb.error(f"{ok} OK completions for {parts} session parts")
        # every queue carried session parts
        used = {it.queue for s in self.seqs for it in s.items}
        if used != set(queues):
            env.sb.error(f"session parts on queues {sorted(used)}, all of {queues} expected")
        await check_ctx_valid(env, "after the sessions")
        await self.restore_checks(rng)
        await check_ctx_valid(env, "after the restore checks")

    def _item(self, rng, alg, flags, slot, q=0, msg_len=20, out_len=0):
        it = HceJobItem(f"dir_{alg}_{flags}_{slot}")
        it.queue = q
        it.alg = alg
        it.msg = rng.randbytes(msg_len)
        it.out_len = out_len
        it.session_flags = flags
        it.ctx_slot = slot
        return it

    async def _run(self, items):
        await self.run_seqs([HceSeqJobs("dir", items=items)])
        for it in items:
            await wait_completed(self.env, it)

    async def restore_checks(self, rng):
        env = self.env
        F, L, SQ = tlm.FLAG_FIRST, tlm.FLAG_LAST, tlm.FLAG_SQUEEZE
        nctx = self.cfg.num_contexts
        errs_before = len(env.sb.error_completions)
        # fresh sessions on slots 0 and 1 (slot 1: an XOF, finished into the squeeze phase)
        a, b = 0, 1
        await self._run([self._item(rng, "sha384", F, a, msg_len=130),
                         self._item(rng, "shake256", F, b, msg_len=50),
                         self._item(rng, "shake256", L, b, msg_len=7, out_len=40)])
        # software invalidation: the update finds no context; the slot stays invalid
        await env.csr.write(tlm.REG_CTX_INVALIDATE, (1 << 31) | a)
        env.model.ctx.invalidate(a)
        await check_ctx_valid(env, "after REG_CTX_INVALIDATE")
        await self._run([self._item(rng, "sha384", 0, a)])
        # algorithm mismatch, squeeze of an absorb context, update and LAST of a squeeze
        # context, and the squeeze that goes on after them
        await self._run([self._item(rng, "sha384", F, a, msg_len=10)])
        await self._run([self._item(rng, "sha512", L, a),
                         self._item(rng, "sha3_256", F, 2 % nctx, msg_len=3),
                         self._item(rng, "shake256", 0, b),
                         self._item(rng, "shake256", L, b, out_len=9),
                         self._item(rng, "shake256", SQ, b, msg_len=0, out_len=70),
                         self._item(rng, "sha384", L, a, msg_len=5)])
        # a squeeze on an absorb-phase context (slot 2 holds a SHA3-256 FIRST: alg mismatch
        # first, so use a SHAKE FIRST on slot 3)
        c = 3 % nctx
        await self._run([self._item(rng, "shake128", F, c, msg_len=200),
                         self._item(rng, "shake128", SQ, c, msg_len=0, out_len=5),
                         self._item(rng, "shake128", L, c, msg_len=1, out_len=5)])
        # a context slot at NUM_CONTEXTS: DESC_INVALID, detail 9
        await self._run([self._item(rng, "sha256", F, nctx)])
        errs = env.sb.error_completions[errs_before:]
        want = {tlm.ST_CTX_INVALID: 5, tlm.ST_DESC_INVALID: 1}
        got = {}
        for exp, cpl in errs:
            got[cpl.status] = got.get(cpl.status, 0) + 1
        if got != want:
            env.sb.error(f"restore checks: error completions {got}, {want} expected")
        await check_error_log(env, env.sb.error_completions, "restore checks")
