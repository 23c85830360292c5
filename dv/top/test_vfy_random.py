"""test_vfy_random: random verified traffic of every job kind beside unverified jobs
(datacenter_rot_verify; doc/units/verify.rst, Selection and placement, Every job kind).

Queues 0 to 2 have the VERIFY policy (QREG_CTRL[2]); queues 3 and 4 set the descriptor's verify
flag (byte 2 bit 7) on a random half of their jobs; queues 5 to 7 run unverified. Each of two
phases (DYNAMIC, then RESERVED on a random core; VERIFY_CTRL written while the engine is idle,
so every job of a phase carries that stamp) submits on every queue at once:
  hashes in all twelve fixed-output modes and cSHAKE, SHAKE and cSHAKE with random output
  lengths (several squeeze blocks, longer than a compare FIFO holds), random source and
  destination offsets; HMAC over the six SHA-2 functions and KMAC128/256 and KMACXOF with keys
  loaded over the CSRs; SAMPLE jobs (standard and random parameter sets); CHAIN jobs and small
  TREE jobs (no spill: the verified spilling TREE is not built, see the unit page) from
  midstates made by HASH FIRST parts; multi-part sessions (FIRST, update, LAST and SQUEEZE
  parts on one queue).
Random memory latency, response reordering and back-pressure on all five AXI channels.
Checks: every result against the model (hashlib, cryptography, pycryptodome behind it) and the
completion record (scoreboard); every destination byte written once (no copy word written:
hce_vfy_base_test); the stamp of every job as its queue policy and flag say; each verified
attempt one PRIMARY and one COPY on two cores, the copy at least 2 eclk later, peers named,
RESERVED placement (hce_vfy_monitor); every kind ran verified at least once in each phase."""

import random

import pyuvm

import hce_tlm as tlm
from hce_cts_items import chain_item, midstate_item, random_chain, random_tree, tree_item
from hce_job_item import HceJobItem
from hce_sample_items import random_sample_item
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import plan_session
from hce_vfy_base_test import HceVfyBaseTest

POLICY_QUEUES = (0, 1, 2)
FLAG_QUEUES = (3, 4)
HASH_ALGS = tuple(tlm.ALG_CODE)
SHA2 = ("sha224", "sha256", "sha384", "sha512", "sha512_224", "sha512_256")
KINDS = ("hash", "xof", "hmac", "kmac", "sample", "chain", "tree", "session")


@pyuvm.test()
class test_vfy_random(HceVfyBaseTest):
    SEED = 7171
    MAX_CYCLES = 2_500_000
    STALL_CYCLES = 80_000

    def _mark(self, rng, it, kind):
        q = it.queue
        flag = q in FLAG_QUEUES and rng.random() < 0.5
        it.kind = kind
        return self.mark(it, q in POLICY_QUEUES, flag)

    def _plan(self, rng, phase):
        """Items per queue, in submission order (context users on their queue in order)."""
        nq = self.cfg.num_queues
        per_q = {q: [] for q in range(nq)}
        slot = 20 * phase
        # one-shot hashes and XOFs
        for i in range(64):
            q = i % nq
            alg = rng.choice(HASH_ALGS)
            n = rng.choice((0, 1, rng.randint(2, 300), rng.randint(300, 2100),
                            tlm.BLOCK_BYTES[alg] + rng.randint(-9, 9)))
            it = make_item(rng, q, alg, max(0, n))
            per_q[q].append(self._mark(rng, it, "xof" if alg in tlm.XOF_ALGS else "hash"))
        # HMAC and KMAC
        for i in range(12):
            q = rng.randrange(nq)
            it = HceJobItem(f"hmac{phase}_{i}")
            it.queue = q
            it.op = tlm.OP_HMAC
            it.alg = rng.choice(SHA2)
            it.key_slot = rng.randrange(4)
            it.msg = rng.randbytes(rng.choice((0, 1, rng.randint(2, 200), rng.randint(200, 1500))))
            it.out_len = rng.choice((0, 0, rng.randint(1, tlm.DIGEST_BYTES[it.alg])))
            it.src_offset = rng.randrange(64)
            it.dst_offset = rng.randrange(64)
            per_q[q].append(self._mark(rng, it, "hmac"))
        for i in range(10):
            q = rng.randrange(nq)
            it = HceJobItem(f"kmac{phase}_{i}")
            it.queue = q
            it.op = tlm.OP_KMAC
            it.alg = rng.choice(("cshake128", "cshake256"))
            it.key_slot = 4 + rng.randrange(4)
            it.msg = rng.randbytes(rng.choice((0, rng.randint(1, 400), rng.randint(400, 1200))))
            it.s = rng.randbytes(rng.choice((0, rng.randint(1, 40))))
            it.xof = rng.random() < 0.5
            it.out_len = rng.choice((32, 64, rng.randint(1, 500))) if it.xof else \
                rng.choice((32, 64, rng.randint(1, 200)))
            it.dst_offset = rng.randrange(64)
            per_q[q].append(self._mark(rng, it, "kmac"))
        # SAMPLE
        for i in range(8):
            q = rng.randrange(nq)
            it = random_sample_item(q, rng, max_n=300)
            per_q[q].append(self._mark(rng, it, "sample"))
        # CHAIN and TREE from midstates; the midstate part and its users on one queue, each
        # (algorithm, operation) once on a VERIFY-policy queue and once on an unverified one
        plan = (("sha256", tlm.OP_CHAIN), ("sha512", tlm.OP_CHAIN), ("shake256", tlm.OP_CHAIN),
                ("sha256", tlm.OP_TREE), ("shake256", tlm.OP_TREE), ("sha224", tlm.OP_CHAIN))
        plan = [(alg, op, POLICY_QUEUES[(k + phase) % len(POLICY_QUEUES)])
                for k, (alg, op) in enumerate(plan)] + \
               [(alg, op, 5 + (k + phase) % 3) for k, (alg, op) in enumerate(plan)]
        for alg, op, q in plan:
            prefix = rng.randbytes(rng.randint(0, 1) * tlm.BLOCK_BYTES[alg])
            mid = midstate_item(q, alg, slot, prefix, rng)
            per_q[q].append(self._mark(rng, mid, "session"))
            for _ in range(2):
                if op == tlm.OP_CHAIN:
                    template, cp, out_len = random_chain(rng, alg,
                                                         rng.choice((1, 2, rng.randint(3, 15))))
                    it = chain_item(q, alg, slot, template, cp, out_len, rng)
                    per_q[q].append(self._mark(rng, it, "chain"))
                else:
                    nl = rng.choice((16, 32)) if alg == "sha256" else rng.choice((32, 64))
                    n = rng.randint(2, 12)
                    template, tp = random_tree(rng, alg, n, nl)
                    it = tree_item(self.env, q, alg, slot, template, rng.randbytes(n * nl), tp,
                                   rng=rng)
                    per_q[q].append(self._mark(rng, it, "tree"))
            slot += 1
        # multi-part sessions, every part on one queue
        for k, alg in enumerate(("sha256", "sha512", "sha3_256", "shake128", "cshake256")):
            q = rng.randrange(nq)
            parts = plan_session(rng, alg, [q], False, min_parts=2, max_parts=4, max_blocks=2,
                                 squeezes=1 if alg in tlm.XOF_ALGS else 0)
            for i, p in enumerate(parts):
                it = HceJobItem(f"sess{phase}_{alg}_p{i}")
                it.queue = q
                it.alg = alg
                it.msg = p.msg
                it.out_len = p.out_len
                it.n, it.s = p.n, p.s
                it.session_flags = p.flags
                it.ctx_slot = slot
                it.src_offset = rng.randrange(64)
                per_q[q].append(self._mark(rng, it, "session"))
            slot += 1
        return per_q

    async def main(self):
        env = self.env
        rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 60), wr=(4, 40))
        mem.set_backpressure(0.2, 0.2, 0.2, 0.2, 0.2)
        mem.reorder = True
        env.model.sessions_supported = True
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, irq_mode=(q % 2 == 0))
        for q in POLICY_QUEUES:
            await self.set_policy(q, True)
        for k in range(8):
            await self.load_key(k, rng.randbytes(rng.choice((0, 1, 32, 55, 64,
                                                             rng.randrange(65)))))
        for phase in range(2):
            reserved = phase == 1
            rcore = rng.randrange(self.cfg.num_cores)
            await self.set_mode(reserved, rcore)
            first = len(self.items)
            per_q = self._plan(rng, phase)
            await self.run_seqs([HceSeqJobs(f"vfy{phase}_q{q}", items=per_q[q], rng=rng,
                                            max_gap_ns=100) for q in range(nq) if per_q[q]])
            await self.wait_done()
            self.note_submitted()
            items = self.items[first:]
            ran = {k: [0, 0] for k in KINDS}
            for it in items:
                ok = it.expect is not None and it.expect.status == tlm.ST_OK
                ran[it.kind][0 if it.vfy else 1] += ok
            for k, (v, u) in ran.items():
                if not v:
                    env.sb.error(f"phase {phase}: no verified {k} job completed OK")
            self.logger.info("phase %d (%s): %d jobs, %d verified; OK by kind (verified, "
                             "unverified) %s", phase,
                             f"RESERVED core {rcore}" if reserved else "DYNAMIC", len(items),
                             sum(it.vfy for it in items), ran)
        nv = sum(1 for j in self.vmon.jobs if j.en)
        if nv < 100:
            env.sb.error(f"only {nv} verified jobs entered the dispatcher")
