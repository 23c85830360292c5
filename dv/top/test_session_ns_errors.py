"""test_session_ns_errors: cSHAKE session parts whose function-name and customization-string
read (N || S, the descriptor's auxiliary buffer) answers SLVERR or DECERR (programming guide,
Sessions after a bus error: such a part ends DATA_BUS and writes nothing to its context slot).

N || S belongs to the first part of a cSHAKE session only, so the cases are first parts:

(F) a cSHAKE128 first part (N and S of 1..40 bytes) with SLVERR on its N || S read, on a slot
    that holds no context: DATA_BUS, no output; the slot stays invalid (an update on it ends
    CTX_INVALID); the same session sent again (first, update, last with N and S) is correct;
(G) a cSHAKE256 first part with DECERR on its N || S read, on a slot that holds an earlier
    cSHAKE256 session's absorb context: DATA_BUS; the earlier session's update and last parts
    give that session's output, so its context was not touched;
(H) the same as (F) on another queue while a clean cSHAKE session runs on a third slot.

Every completion is checked against the model (status, output bytes, no output for a failed
part, REG_CTX_VALID), and every error completion has its error-log record."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_ctx_check import check_ctx_valid, check_error_log, require_sessions
from hce_job_item import HceJobItem
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed

F, L = tlm.FLAG_FIRST, tlm.FLAG_LAST


@pyuvm.test()
class test_session_ns_errors(HceBaseTest):
    SEED = 1811
    MAX_CYCLES = 300_000

    def part(self, alg, flags, slot, q, msg_len, out_len=0, ns=None, err=None, resp=2):
        it = HceJobItem(f"s{slot}_{alg}_{flags}_{err}")
        it.queue = q
        it.alg = alg
        it.msg = self.rng.randbytes(msg_len)
        it.out_len = out_len
        it.session_flags = flags
        it.ctx_slot = slot
        if ns is not None:
            it.n, it.s = ns
        it.err_kind = err
        it.err_resp = resp
        return it

    def ns(self):
        rng = self.rng
        return rng.randbytes(rng.randint(1, 40)), rng.randbytes(rng.randint(1, 40))

    async def run_parts(self, parts):
        """Parts of one session, one after the other (each after the previous completion)."""
        for it in parts:
            await self.run_seqs([HceSeqJobs(f"p{it.ctx_slot}", items=[it])])
            await wait_completed(self.env, it)

    def want(self, it, status):
        exp = it.expect
        if exp is None or exp.status != status:
            self.env.sb.error(f"{it}: the model predicts "
                              f"{tlm.STATUS_NAME.get(exp.status) if exp else None}, "
                              f"{tlm.STATUS_NAME.get(status)} expected by the case")

    async def body(self):
        env = self.env
        self.rng = random.Random(self.SEED)
        await require_sessions(env)
        nq = self.cfg.num_queues
        nctx = self.cfg.num_contexts
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3)
        errs_before = len(env.sb.error_completions)
        qf, qg, qh = 0, 1 % nq, 2 % nq
        sf, sg, sh, sclean = (k % nctx for k in range(4))

        # (F) a first part whose N || S read fails, on a slot without a context
        ns = self.ns()
        f1 = self.part("cshake128", F, sf, qf, 120, ns=ns, err="aux")
        await self.run_parts([f1])
        self.want(f1, tlm.ST_DATA_BUS)
        f2 = self.part("cshake128", 0, sf, qf, 30)
        await self.run_parts([f2])
        self.want(f2, tlm.ST_CTX_INVALID)
        await self.run_parts([self.part("cshake128", F, sf, qf, 120, ns=ns),
                              self.part("cshake128", 0, sf, qf, 77),
                              self.part("cshake128", L, sf, qf, 5, out_len=64)])
        await check_ctx_valid(env, "case F")

        # (G) a first part whose N || S read fails, on a slot holding another session's context
        g0 = self.part("cshake256", F, sg, qg, 140, ns=self.ns())
        await self.run_parts([g0])
        g1 = self.part("cshake256", F, sg, qg, 200, ns=self.ns(), err="aux", resp=3)
        await self.run_parts([g1])
        self.want(g1, tlm.ST_DATA_BUS)
        g2 = [self.part("cshake256", 0, sg, qg, 60),
              self.part("cshake256", L, sg, qg, 9, out_len=100)]
        await self.run_parts(g2)
        self.want(g2[1], tlm.ST_OK)
        await check_ctx_valid(env, "case G")

        # (H) the case of (F) beside a clean session on another slot and queue
        clean = [self.part("cshake128", F, sclean, qh, 90, ns=self.ns()),
                 self.part("cshake128", L, sclean, qh, 40, out_len=48)]
        h1 = self.part("cshake128", F, sh, qf, 150, ns=self.ns(), err="aux")
        await self.run_seqs([HceSeqJobs("clean", items=clean),
                             HceSeqJobs("bad", items=[h1])])
        for it in clean + [h1]:
            await wait_completed(env, it)
        self.want(h1, tlm.ST_DATA_BUS)
        self.want(clean[1], tlm.ST_OK)
        await check_ctx_valid(env, "case H")

        errs = env.sb.error_completions[errs_before:]
        got = sorted(tlm.STATUS_NAME.get(c.status) for _, c in errs)
        want = sorted(["DATA_BUS", "CTX_INVALID", "DATA_BUS", "DATA_BUS"])
        if got != want:
            env.sb.error(f"error completions {got}, {want} expected")
        await check_error_log(env, env.sb.error_completions[errs_before:],
                              "session N/S read errors")
        self.logger.info("session N/S read-error cases: %s", got)
