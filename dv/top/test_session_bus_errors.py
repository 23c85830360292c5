"""test_session_bus_errors: multi-part sessions whose parts meet AXI errors (programming guide,
Sessions after a bus error).

Rules: a part whose source read answers SLVERR or DECERR ends DATA_BUS and writes nothing to
its context slot, since it is killed before its save starts: the slot keeps what it held (the
context of the part before, or nothing for a first part). A last or squeeze part whose
destination write fails ends WRITE_BUS but has run to its end: a fixed-output last saves
nothing (the slot keeps the absorb context, so a last part may be sent again), an XOF last or
squeeze part saves its squeeze state (the next squeeze continues after the bytes of the failed
output). Cases, each on its own slot and queue, clean sessions on the other slots meanwhile:

(A) a first part with a failed source read (SHA-256, the slot not valid before): DATA_BUS, the
    slot stays invalid (an update then ends CTX_INVALID), and a new session on it is correct;
(B) an update with a failed source read (SHA-512): DATA_BUS, then an update and a last: the
    digest covers the first part, the second update and the last, not the failed part;
(C) a fixed-output last with a failed destination write (SHA3-256): WRITE_BUS, then a last
    again: the digest of the first part and the second last only;
(D) an XOF last with a failed destination write (SHAKE256, 50 bytes): WRITE_BUS, then a
    squeeze of 70 bytes: bytes 50 to 119 of the XOF stream;
(E) a context save of a first part whose source read fails on a slot that holds an earlier
    session's context (SHA-384): DATA_BUS, the earlier context is still there (its last part
    gives that session's digest).

Every completion is checked against the model (status, output bytes, no output for a failed
part, REG_CTX_VALID) and every error completion has its error-log record."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_ctx_check import check_ctx_valid, check_error_log, require_sessions
from hce_job_item import HceJobItem
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed

F, L, SQ = tlm.FLAG_FIRST, tlm.FLAG_LAST, tlm.FLAG_SQUEEZE


@pyuvm.test()
class test_session_bus_errors(HceBaseTest):
    SEED = 1808
    MAX_CYCLES = 300_000

    def part(self, alg, flags, slot, q, msg_len, out_len=0, err=None, resp=2):
        it = HceJobItem(f"s{slot}_{alg}_{flags}_{err}")
        it.queue = q
        it.alg = alg
        it.msg = self.rng.randbytes(msg_len)
        it.out_len = out_len
        it.session_flags = flags
        it.ctx_slot = slot
        it.err_kind = err
        it.err_resp = resp
        return it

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
        self.rng = rng = random.Random(self.SEED)
        await require_sessions(env)
        nq = self.cfg.num_queues
        nctx = self.cfg.num_contexts
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3)
        errs_before = len(env.sb.error_completions)
        qa = [q % nq for q in range(5)]
        sa, sb_, sc, sd, se = (k % nctx for k in range(5))

        # (A) first part with a failed source read: the slot stays invalid
        a1 = self.part("sha256", F, sa, qa[0], 300, err="src")
        await self.run_parts([a1])
        self.want(a1, tlm.ST_DATA_BUS)
        a2 = self.part("sha256", 0, sa, qa[0], 20)
        await self.run_parts([a2])
        self.want(a2, tlm.ST_CTX_INVALID)
        a3 = [self.part("sha256", F, sa, qa[0], 70), self.part("sha256", L, sa, qa[0], 90)]
        await self.run_parts(a3)
        await check_ctx_valid(env, "case A")

        # (B) update with a failed source read: the slot keeps the first part's context
        b = [self.part("sha512", F, sb_, qa[1], 150),
             self.part("sha512", 0, sb_, qa[1], 400, err="src", resp=3),
             self.part("sha512", 0, sb_, qa[1], 33),
             self.part("sha512", L, sb_, qa[1], 17)]
        await self.run_parts(b)
        self.want(b[1], tlm.ST_DATA_BUS)
        await check_ctx_valid(env, "case B")

        # (C) fixed-output last with a failed destination write, then the last again
        c = [self.part("sha3_256", F, sc, qa[2], 140),
             self.part("sha3_256", L, sc, qa[2], 10, err="dst"),
             self.part("sha3_256", L, sc, qa[2], 25)]
        await self.run_parts(c)
        self.want(c[1], tlm.ST_WRITE_BUS)
        await check_ctx_valid(env, "case C")

        # (D) XOF last with a failed destination write, then a squeeze
        d = [self.part("shake256", F, sd, qa[3], 200),
             self.part("shake256", L, sd, qa[3], 5, out_len=50, err="dst"),
             self.part("shake256", SQ, sd, qa[3], 0, out_len=70)]
        await self.run_parts(d)
        self.want(d[1], tlm.ST_WRITE_BUS)
        await check_ctx_valid(env, "case D")

        # (E) a first part that fails on a slot holding an earlier session's context
        if se in (sa, sb_, sc, sd):
            se = sd   # Secure-boot: four slots; slot of case D holds a squeeze context
            e_alg, e_last = "shake256", self.part("shake256", SQ, se, qa[4], 0, out_len=30)
        else:
            await self.run_parts([self.part("sha384", F, se, qa[4], 100)])
            e_alg, e_last = "sha384", self.part("sha384", L, se, qa[4], 9)
        e1 = self.part(e_alg, F, se, qa[4], 256, err="src")
        await self.run_parts([e1, e_last])
        self.want(e1, tlm.ST_DATA_BUS)
        self.want(e_last, tlm.ST_OK)
        await check_ctx_valid(env, "case E")

        errs = env.sb.error_completions[errs_before:]
        got = sorted(tlm.STATUS_NAME.get(c.status) for _, c in errs)
        want = sorted(["DATA_BUS", "CTX_INVALID", "DATA_BUS", "WRITE_BUS", "WRITE_BUS",
                       "DATA_BUS"])
        if got != want:
            env.sb.error(f"error completions {got}, {want} expected")
        await check_error_log(env, env.sb.error_completions[errs_before:], "session bus errors")
        self.logger.info("session bus-error cases: %s", got)
