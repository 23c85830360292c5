"""test_squeeze_resume: a context saved after a partial squeeze (the LAST part of a SHAKE or
cSHAKE session with a short out_len) resumed by SQUEEZE parts: the XOF stream goes on byte-exact
(model, and the one-shot stream of hashlib / pycryptodome sliced at the saved position) at
squeeze positions inside a rate block, one byte before its end, exactly at its end (the next
squeeze permutes first), one byte past it, across several blocks, with out_len 0 (default
length) and with LAST set beside SQUEEZE (ignored). Per XOF (Secure-boot: SHAKE128 and
cSHAKE256) three sessions interleave: one with every part on one queue back to back, one with
its parts alternating between queues (each submitted after the previous completion), and one
with a LAST that ends exactly at a rate boundary. REG_CTX_VALID matches the model at the end."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_ctx_check import check_ctx_valid, require_sessions
from hce_seq_session import HceSeqSession, HceSessionPart, cshake_ns


@pyuvm.test()
class test_squeeze_resume(HceBaseTest):
    SEED = 2202
    MAX_CYCLES = 500_000

    def plans(self, rng, alg, queues):
        """(parts, wait for each part's completion) of the three sessions of one XOF."""
        rate = tlm.BLOCK_BYTES[alg]
        F, L, SQ = tlm.FLAG_FIRST, tlm.FLAG_LAST, tlm.FLAG_SQUEEZE
        n, s = cshake_ns(rng) if alg.startswith("cshake") else (b"", b"")
        q0 = queues[0]
        # positions after each output: 5, rate-1, rate, rate+1, 2*rate, 3*rate, 3*rate+2, +dflt
        a = [HceSessionPart(q0, F, rng.randbytes(rng.randint(0, 2 * rate)), 0, n, s),
             HceSessionPart(q0, L, rng.randbytes(rng.randint(0, rate)), 5)]
        for ln, fl in ((rate - 6, SQ), (1, SQ), (1, SQ | L), (rate - 1, SQ), (rate, SQ),
                       (2, SQ), (0, SQ)):
            a.append(HceSessionPart(q0, fl, b"", ln))
        # alternating queues: LAST at 1 byte, then random lengths
        b = [HceSessionPart(queues[0], F, rng.randbytes(rate + 3), 0, n, s),
             HceSessionPart(queues[-1], L, b"", 1)]
        for i in range(5):
            b.append(HceSessionPart(queues[i % len(queues)], SQ, b"",
                                    rng.choice((1, rate - 1, rate, rate + 1,
                                                rng.randint(2, 3 * rate)))))
        # LAST ends exactly at the rate boundary, the first squeeze permutes first
        c = [HceSessionPart(queues[-1], F, b"", 0, n, s),
             HceSessionPart(queues[-1], 0, rng.randbytes(rate)),
             HceSessionPart(queues[-1], L, rng.randbytes(9), rate),
             HceSessionPart(queues[-1], SQ, b"", 1),
             HceSessionPart(queues[-1], SQ, b"", rate - 1),
             HceSessionPart(queues[-1], SQ, b"", rate + 9)]
        return [(a, False), (b, True), (c, False)]

    async def body(self):
        env = self.env
        await require_sessions(env)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        queues = [0, nq - 1] if nq > 1 else [0]
        for q in queues:
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=(q == 0))
        algs = tlm.XOF_ALGS if not self.small else ("shake128", "cshake256")
        seqs = []
        slot = 0
        for alg in algs:
            for parts, wait in self.plans(rng, alg, queues):
                seqs.append(HceSeqSession(f"{alg}_slot{slot}", env=env, alg=alg,
                                          slot=slot % self.cfg.num_contexts, parts=parts,
                                          rng=random.Random(rng.randrange(1 << 30)),
                                          wait_every_part=wait))
                slot += 1
        if slot > self.cfg.num_contexts:
            # fewer slots than sessions: run them in waves of NUM_CONTEXTS
            waves = [seqs[i:i + self.cfg.num_contexts]
                     for i in range(0, len(seqs), self.cfg.num_contexts)]
        else:
            waves = [seqs]
        for w in waves:
            await self.run_seqs(w)
            await self.wait_done()
        squeezes = sum(1 for s in seqs for it in s.items
                       if it.session_flags & tlm.FLAG_SQUEEZE)
        skips = sorted({it.expect.xof_skip % tlm.BLOCK_BYTES[it.alg] for s in seqs
                        for it in s.items if it.expect is not None and it.expect.xof_skip})
        self.logger.info("%d sessions, %d squeeze parts, saved positions mod rate: %s",
                         len(seqs), squeezes, skips)
        if env.sb.status_count.get("OK", 0) != sum(len(s.items) for s in seqs):
            env.sb.error(f"not every part completed OK: {dict(env.sb.status_count)}")
        await check_ctx_valid(env, "after the squeezes")
