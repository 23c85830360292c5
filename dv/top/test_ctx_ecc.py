"""test_ctx_ecc: SECDED errors in the context store (REG_INJECT with RAM_CTX flips the next word
written into the store; the test arms it while only the target session saves, so the flip
lands in the target slot).

Double-bit: session X saves an update with the injection armed (the injection fires: INJECT
arm clears). Then every core is given one-shot SHA3-512 jobs (so no core-lane keeps X's context
resident and X's next part must restore it from the store), and X's LAST is queued behind them
on a HALT-policy queue: it ends CTX_ECC (detail = slot, no output), the slot is invalid
(REG_CTX_VALID), CORR_CNT[RAM_CTX] counts one uncorrectable event, the error log holds the
record (RAM id 2, address = slot), the queue is halted (a descriptor submitted behind it does
not complete until the restart, then does); a later update of X on a CONTINUE queue ends
CTX_INVALID. Every other session (their later parts running meanwhile on the other queues)
completes with correct digests.

Single-bit: session Y saves with a single-bit injection armed; after the cores were given other
jobs, Y's update restores the context: corrected, counted once as corrected, and Y's LAST gives
the one-shot digest."""

import random

import cocotb
import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_ctx_check import (check_ctx_valid, check_error_log, read_ctx_counts,
                           require_sessions)
from hce_job_item import HceJobItem
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import HceSeqSession, HceSessionPart, wait_completed
from hce_timing import aclk_cycles

INJ_DOUBLE = 1 << 4
INJ_ARM = 1 << 5


@pyuvm.test()
class test_ctx_ecc(HceBaseTest):
    SEED = 2303
    MAX_CYCLES = 600_000

    def _part(self, rng, alg, flags, slot, q, msg_len=0, out_len=0):
        it = HceJobItem(f"{alg}_{flags}_{slot}")
        it.queue = q
        it.alg = alg
        it.msg = rng.randbytes(msg_len)
        it.out_len = out_len
        it.session_flags = flags
        it.ctx_slot = slot
        return it

    async def _run(self, items, wait=True):
        await self.run_seqs([HceSeqJobs("parts", items=items)])
        if wait:
            for it in items:
                await wait_completed(self.env, it)

    def _flood(self, rng, queues):
        """One-shot SHA3-512 jobs (both halves of a core) for every core, more than one each,
        spread over the queues and submitted together: every core takes one, so no core-lane
        keeps a context resident."""
        items = []
        for i in range(2 * self.cfg.num_cores + 1):
            it = HceJobItem(f"flood{i}")
            it.queue = queues[i % len(queues)]
            it.alg = "sha3_512"
            it.msg = rng.randbytes(1000 + rng.randrange(200))
            items.append(it)
        return items

    async def _inject(self, double: bool, bit_a: int, bit_b: int):
        env = self.env
        await env.csr.write(tlm.REG_INJECT_BITS, bit_a | (bit_b << 8))
        await env.csr.write(tlm.REG_INJECT, tlm.RAM_CTX | (INJ_DOUBLE if double else 0) |
                            INJ_ARM)

    async def _wait_fired(self, what: str):
        env = self.env
        for _ in range(100):
            v = await env.csr.read(tlm.REG_INJECT)
            if not v & INJ_ARM:
                return True
            await aclk_cycles(env.dut.aclk, 50)
        env.sb.error(f"{what}: the RAM_CTX injection never fired (INJECT 0x{v:08x} keeps arm)")
        return False

    async def body(self):
        env = self.env
        sb = env.sb
        await require_sessions(env)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        mem.set_backpressure(0.05, 0.05, 0.05, 0.05, 0.05)
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        nctx = self.cfg.num_contexts
        hq = 0                      # HALT-policy queue of X's LAST
        cq = 1 % nq                 # CONTINUE queue
        others_q = list(range(1, nq)) or [0]
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, halt_policy=(q == hq),
                                         irq_mode=True)
        F, L = tlm.FLAG_FIRST, tlm.FLAG_LAST
        x, y = 0, 1
        # other sessions on the other slots: FIRST now, the rest while X fails
        n_other = min(nctx - 2, 6)
        other_algs = ["sha256", "sha512", "sha3_256", "shake128", "cshake256", "sha224"]
        other_first, other_rest = [], []
        for i in range(n_other):
            alg = other_algs[i % len(other_algs)]
            slot = 2 + i
            q = others_q[i % len(others_q)]
            other_first.append(HceSeqSession(f"o{i}a", env=env, alg=alg, slot=slot,
                                             parts=[HceSessionPart(q, F, rng.randbytes(150))],
                                             rng=random.Random(i)))
            rest = [HceSessionPart(q, 0, rng.randbytes(rng.randint(0, 300))),
                    HceSessionPart(q, 0, rng.randbytes(rng.randint(0, 300))),
                    HceSessionPart(q, L, rng.randbytes(20),
                                   77 if alg in tlm.XOF_ALGS else 0)]
            other_rest.append(HceSeqSession(f"o{i}b", env=env, alg=alg, slot=slot, parts=rest,
                                            rng=random.Random(100 + i)))
        await self._run([self._part(rng, "sha3_384", F, x, cq, 300),
                         self._part(rng, "sha256", F, y, cq, 100)])
        await self.run_seqs(other_first)
        await self.wait_done()
        await check_ctx_valid(env, "after the FIRST parts")
        corr0, unc0 = await read_ctx_counts(env)

        # ---- double-bit error in X's context ----------------------------------------------
        await self._inject(True, 3, 40)
        await self._run([self._part(rng, "sha3_384", 0, x, cq, 200)])
        if await self._wait_fired("double-bit"):
            env.model.ctx.flip(x, double=True)
        flood = self._flood(rng, others_q)
        await self._run(flood, wait=False)
        await aclk_cycles(env.dut.aclk, 300)
        last_x = self._part(rng, "sha3_384", L, x, hq, 50)
        behind = HceJobItem("behind_halt")
        behind.queue = hq
        behind.alg = "sha256"
        behind.msg = rng.randbytes(64)
        others = [s.start(env.seqr) for s in other_rest]
        tasks = [cocotb.start_soon(c) for c in others]
        await self._run([last_x])
        if last_x.expect.status != tlm.ST_CTX_ECC:
            sb.error(f"X's LAST predicted {tlm.STATUS_NAME.get(last_x.expect.status)}, "
                     f"CTX_ECC expected (the injection did not fire)")
        st = await env.csr.qread(hq, tlm.QREG_STATUS)
        if not st & 1:
            sb.error(f"q{hq} (HALT policy) not halted after CTX_ECC (STATUS 0x{st:08x})")
        # a descriptor behind the halt stays in the SQ until the restart
        await self._run([behind], wait=False)
        await aclk_cycles(env.dut.aclk, 3000)
        if behind.expect is not None and (hq, behind.sq_idx) not in sb.live:
            sb.error(f"q{hq}: a descriptor submitted after the CTX_ECC halt completed before "
                     f"the restart")
        head = await env.csr.qread(hq, tlm.QREG_SQ_HEAD)
        if head != behind.sq_idx:
            sb.error(f"q{hq} halted: SQ_HEAD {head}, the held descriptor is at "
                     f"{behind.sq_idx}")
        await check_ctx_valid(env, "after CTX_ECC")
        corr1, unc1 = await read_ctx_counts(env)
        if unc1 - unc0 != 1 or corr1 != corr0:
            sb.error(f"CORR_CNT[RAM_CTX] after the double-bit error: corrected {corr1} "
                     f"(was {corr0}), uncorrectable {unc1} (was {unc0}); +1 uncorrectable "
                     f"expected")
        await env.driver.restart_queue(hq)
        await wait_completed(env, behind)
        for t in tasks:
            await t
        # the invalidated slot: X's next part finds no context
        await self._run([self._part(rng, "sha3_384", 0, x, cq, 10)])
        await self.wait_done()
        errs = [(e, c) for e, c in sb.error_completions]
        want = [tlm.ST_CTX_ECC, tlm.ST_CTX_INVALID]
        if sorted(c.status for _, c in errs) != want:
            sb.error(f"error completions {[tlm.STATUS_NAME.get(c.status) for _, c in errs]}, "
                     f"CTX_ECC and CTX_INVALID expected")
        await check_error_log(env, errs, "double-bit")
        # the CTX_INVALID part's restore may have read the flipped word again (its reads are
        # issued back to back before the metadata answer): a new baseline for the single-bit
        # count
        corr1, unc1 = await read_ctx_counts(env)

        # ---- single-bit error in Y's context: corrected and counted -----------------------
        await self._inject(False, 17, 0)
        await self._run([self._part(rng, "sha256", 0, y, cq, 130)])
        if await self._wait_fired("single-bit"):
            env.model.ctx.flip(y, double=False)
        await self._run(self._flood(rng, others_q))
        await self._run([self._part(rng, "sha256", 0, y, cq, 64),
                         self._part(rng, "sha256", L, y, cq, 3)])
        corr2, unc2 = await read_ctx_counts(env)
        if corr2 - corr1 != 1 or unc2 != unc1:
            sb.error(f"CORR_CNT[RAM_CTX] after the single-bit error: corrected {corr2} "
                     f"(was {corr1}), uncorrectable {unc2} (was {unc1}); +1 corrected "
                     f"expected")
        await check_ctx_valid(env, "at the end")
        self.logger.info("RAM_CTX counts: corrected %d, uncorrectable %d; status %s", corr2,
                         unc2, dict(sb.status_count))
