"""test_cts_ctx_invalid: CHAIN and TREE jobs whose midstate is not usable end CTX_INVALID with
detail = the context slot, no output and one error-log record each (unit interfaces, "Chain,
tree, key and MAC channels": Descriptor rules, "Midstate as for CHAIN").

Cases, for CHAIN and for TREE: a slot never written (no midstate), a slot invalidated through
REG_CTX_INVALIDATE, a midstate of another algorithm (SHA-512 prefix for a SHA-256 job, SHA3-256
prefix for a SHAKE256 job), a prefix with partial-block bytes (65 bytes of SHA-256), a finished
SHAKE256 session (last part done: the squeeze phase). A one-leaf TREE on an empty slot reads no
context: it completes OK with the leaf as root. Between the failing jobs, good jobs on valid
midstates of the same queue complete OK, and a CTX_INVALID job changes nothing: the same slot
serves a correct job afterwards. On a CONTINUE queue; REG_CTX_VALID matches the model at the
end."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_ctx_check import check_ctx_valid, check_error_log
from hce_cts_items import (chain_item, midstate_item, random_chain, random_tree, require_cts,
                           tree_item)
from hce_job_item import HceJobItem
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed


@pyuvm.test()
class test_cts_ctx_invalid(HceBaseTest):
    SEED = 7701
    MAX_CYCLES = 600_000

    async def body(self):
        env = self.env
        sb = env.sb
        await require_cts(env, tlm.OP_CHAIN)
        await require_cts(env, tlm.OP_TREE)
        self.rng = rng = random.Random(self.SEED)
        q = 0
        await env.driver.setup_queue(q, sq_log2=5, cq_log2=5)
        nctx = self.cfg.num_contexts
        good, empty, other_alg, partial = 0, 1 % nctx, 2 % nctx, 3 % nctx
        # good midstate (SHA-256, one block) and the failing slots
        items = [midstate_item(q, "sha256", good, rng.randbytes(64), rng)]
        bad = []
        items += self._both(q, "sha256", empty, bad)
        # invalidated slot: a midstate, REG_CTX_INVALIDATE, then the jobs
        await self._run(items)
        await self._run([midstate_item(q, "sha256", empty, rng.randbytes(64), rng)])
        await env.csr.write(tlm.REG_CTX_INVALIDATE, (1 << 31) | empty)
        env.model.ctx.invalidate(empty)
        items = self._both(q, "sha256", empty, bad)
        # another algorithm's midstate
        items.append(midstate_item(q, "sha512", other_alg, rng.randbytes(128), rng))
        items += self._both(q, "sha256", other_alg, bad)
        items.append(midstate_item(q, "sha3_256", other_alg, rng.randbytes(136), rng))
        items += self._both(q, "shake256", other_alg, bad)
        # partial-block prefix
        part = HceJobItem("partial_prefix")
        part.queue = q
        part.alg = "sha256"
        part.msg = rng.randbytes(65)
        part.session_flags = tlm.FLAG_FIRST
        part.ctx_slot = partial
        items.append(part)
        items += self._both(q, "sha256", partial, bad)
        # a finished XOF session: the slot is in the squeeze phase after its last part
        items.append(midstate_item(q, "shake256", partial, rng.randbytes(136), rng))
        fin = HceJobItem("finished")
        fin.queue = q
        fin.alg = "shake256"
        fin.msg = rng.randbytes(3)
        fin.out_len = 10
        fin.session_flags = tlm.FLAG_LAST
        fin.ctx_slot = partial
        items.append(fin)
        items += self._both(q, "shake256", partial, bad)
        # one leaf on an empty slot: no pass, no context read, OK with the leaf
        await self._run(items)
        await env.csr.write(tlm.REG_CTX_INVALIDATE, (1 << 31) | empty)
        env.model.ctx.invalidate(empty)
        template, tp = random_tree(rng, "sha256", 1, 32)
        one = tree_item(env, q, "sha256", empty, template, rng.randbytes(32), tp, rng=rng)
        # the good midstate still serves (a CTX_INVALID job changes nothing)
        items = [one] + self._both(q, "sha256", good, [])
        await self._run(items)
        await self.wait_done()
        for it in bad:
            if it.expect is None or it.expect.status != tlm.ST_CTX_INVALID:
                sb.error(f"{it}: predicted "
                         f"{tlm.STATUS_NAME.get(it.expect.status) if it.expect else None}, "
                         f"CTX_INVALID expected (test plan)")
        errs = list(sb.error_completions)
        if len(errs) != len(bad) or any(c.status != tlm.ST_CTX_INVALID for _, c in errs):
            sb.error(f"{len(errs)} error completions "
                     f"{[tlm.STATUS_NAME.get(c.status) for _, c in errs]}, {len(bad)} "
                     f"CTX_INVALID expected")
        await check_error_log(env, errs, "CHAIN/TREE CTX_INVALID")
        await check_ctx_valid(env, "at the end")

    def _both(self, q, alg, slot, bad):
        """A CHAIN and a TREE job on the slot (appended to bad when the slot is expected to fail:
        the caller passes [] for the good slot)."""
        rng = self.rng
        template, cp, out_len = random_chain(rng, alg)
        ch = chain_item(q, alg, slot, template, cp, out_len, rng)
        n = rng.choice((2, 3, 8, 13))
        nl = 32
        template, tp = random_tree(rng, alg, n, nl)
        tr = tree_item(self.env, q, alg, slot, template, rng.randbytes(n * nl), tp, rng=rng)
        bad += [ch, tr]
        return [ch, tr]

    async def _run(self, items):
        await self.run_seqs([HceSeqJobs("cts_ctx", items=items, rng=self.rng)])
        for it in items:
            await wait_completed(self.env, it)
