"""test_ctx_residency: what context residency saves. A session's parts on one context run back
to back on an idle engine (each part submitted after the previous completion, nothing else
running, so the core-lane that saved the context still holds it), against the same kind of
parts of several sessions interleaved one part at a time (2 * NUM_CORES + 1 contexts, so their
core-lanes have run other jobs in between and a part restores its context from the store).
Every part is an update of 128 bytes of SHA-512 or 77 bytes of SHA3-512 (both halves of a
core; the SHA3-512 context is larger and keeps a partial block); the latency of a part is aclk
cycles from its doorbell write's response to its completion record's write. Printed as INFO
(make perf): mean latency of both cases, the cycles saved per part, and the resident-hit rate:
the share of restoring parts (update, LAST) that the dispatcher issued with ctx_resident set,
read from the engine's core-job channel through the engine probes of hce_top_public.vlt (the
line says when they are not there). Every output digest is checked as in every test."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_ctx_check import require_sessions
from hce_job_item import HceJobItem
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed

# (algorithm, chunk bytes): a SHA-512 context is 11 words plus the partial block, a SHA3-512
# context 28 words plus the partial block; chunks that are not whole blocks keep a partial block
ALGS = (("sha512", 128), ("sha3_512", 77))
# hce_core_job_t bit positions (hce_pkg: params 128, out_len 32, aux_len1 16, aux_len0 16,
# aux_addr 48, src_len 32, src_addr 48, key_slot 8, ctx_slot 8, flags 6, alg 4, op 8, lane 1,
# job_id 4, ctx_resident 1, retry 1; the first field is the most significant)
JOB_CTX_SLOT_LSB = 328
JOB_FLAGS_LSB = 336
JOB_CTX_RESIDENT_BIT = 359


@pyuvm.test()
class test_ctx_residency(HceBaseTest):
    SEED = 2606
    MAX_CYCLES = 300_000

    def _part(self, rng, flags, slot, msg_len=None):
        it = HceJobItem(f"res_{slot}_{flags}")
        it.queue = 0
        it.alg = self.alg
        if msg_len is None:
            msg_len = self.chunk
        it.msg = rng.randbytes(msg_len)
        it.session_flags = flags
        it.ctx_slot = slot
        it.irq = False
        return it

    async def _one(self, it):
        """Submit one part on the idle engine and return its latency."""
        drv = self.env.driver
        await self.run_seqs([HceSeqJobs("p", items=[it])])
        await wait_completed(self.env, it)
        key = (0, it.sq_idx, it.tag)
        rec = drv.record_write_cycle.get(key)
        db = self.db_cycle.get(it.tag)
        if rec is None or db is None:
            self.env.sb.error(f"{it}: doorbell or record write not observed")
            return None
        return rec - db

    async def _job_probe(self):
        """Each core job the dispatcher hands to a cluster (valid and ready on the engine's
        core-job channel): its context slot, session flags and ctx_resident bit
        (hce_core_job_t)."""
        dut = self.env.dut
        et = dut.u_eng_top
        hv, hr, hj = et.disp_cl_job_valid, et.cl_disp_job_ready, et.disp_cl_job
        while True:
            await RisingEdge(dut.eclk)
            v = int(hv.value) & int(hr.value)
            if v:
                jw = int(hj.value)
                flags = (jw >> JOB_FLAGS_LSB) & 0x3F
                self.issued.append(((jw >> JOB_CTX_SLOT_LSB) & 0xFF, flags,
                                    (jw >> JOB_CTX_RESIDENT_BIT) & 1))

    def _probe_start(self):
        """The core-job channel is read through hce_top_public.vlt's engine probes; without
        them the hit rate is not observable and the line says so."""
        try:
            et = self.env.dut.u_eng_top
            int(et.disp_cl_job_valid.value)
            int(et.disp_cl_job.value)
        except (AttributeError, ValueError):
            return None
        return cocotb.start_soon(self._job_probe())

    def _hits(self, first, last):
        """(hits, restoring parts) among the jobs issued from index first to last."""
        parts = [(s, f, r) for s, f, r in self.issued[first:last]
                 if not f & tlm.FLAG_FIRST or f & tlm.FLAG_SQUEEZE]
        return sum(r for _, _, r in parts), len(parts)

    async def body(self):
        env = self.env
        await require_sessions(env)
        self.issued = []
        probe = self._probe_start()
        self.probing = probe is not None
        mem = env.mem_agent.mem
        mem.set_latency(rd=(20, 20), wr=(20, 20))
        mem.set_backpressure(0, 0, 0, 0, 0)
        drv = env.driver
        await drv.setup_queue(0, sq_log2=3, cq_log2=3, irq_mode=False)
        drv.poll_interval = 4
        rng = random.Random(self.SEED)
        F, L = tlm.FLAG_FIRST, tlm.FLAG_LAST
        self.db_cycle = {}
        orig_write = env.csr.write

        async def write_hook(addr, value, expect_ok=True):
            resp = await orig_write(addr, value, expect_ok)
            if addr == tlm.qreg(0, tlm.QREG_SQ_TAIL):
                for exp in env.model.queues[0].outstanding.values():
                    self.db_cycle.setdefault(exp.tag, mem.now())
            return resp
        env.csr.write = write_hook
        parts = 12 if not self.small else 8
        for alg, chunk in ALGS:
            # the slots are reused: a FIRST part starts a fresh context on them
            self.alg, self.chunk = alg, chunk
            await self.measure(rng, parts, 0)
        env.csr.write = orig_write
        if probe is not None:
            probe.cancel()

    async def measure(self, rng, parts, slot0):
        """One algorithm: back to back on slot slot0, then interleaved on the slots after it."""
        env = self.env
        F, L = tlm.FLAG_FIRST, tlm.FLAG_LAST
        probe = self.probing
        first_job = len(self.issued)
        # back to back on one context
        await self._one(self._part(rng, F, slot0))
        b2b = []
        for _ in range(parts):
            lat = await self._one(self._part(rng, 0, slot0))
            if lat is not None:
                b2b.append(lat)
        await self._one(self._part(rng, L, slot0, 5))
        b2b_jobs = len(self.issued)
        # interleaved over 2 * NUM_CORES + 1 contexts, one part at a time
        m = min(2 * self.cfg.num_cores + 1, self.cfg.num_contexts - 1 - slot0)
        slots = [(slot0 + 1 + k) % self.cfg.num_contexts for k in range(m)]
        for s in slots:
            await self._one(self._part(rng, F, s))
        inter_first = len(self.issued)
        inter = []
        rounds = max(2, parts // m + 1)
        for _ in range(rounds):
            for s in slots:
                lat = await self._one(self._part(rng, 0, s))
                if lat is not None:
                    inter.append(lat)
        for s in slots:
            await self._one(self._part(rng, L, s, 3))
        inter_jobs = len(self.issued)
        if probe:
            h1, n1 = self._hits(first_job, b2b_jobs)
            h2, n2 = self._hits(inter_first, inter_jobs)
            hit_rate = (f"back_to_back {h1}/{n1} interleaved {h2}/{n2} (restoring parts "
                        f"issued with ctx_resident)")
            if n1 != parts + 1:
                env.sb.error(f"core-job probe saw {n1} restoring parts back to back, "
                             f"{parts + 1} submitted")
        else:
            hit_rate = "not observable (no engine probes)"
        if not b2b or not inter:
            env.sb.error("no latency measured")
            return
        mean_b2b = sum(b2b) / len(b2b)
        mean_int = sum(inter) / len(inter)
        self.record_perf(f"ctx_residency {self.alg} {self.chunk}B update parts: "
                         f"back_to_back_mean_aclk={mean_b2b:.1f} (n={len(b2b)}, "
                         f"min {min(b2b)}, max {max(b2b)}) "
                         f"interleaved_mean_aclk={mean_int:.1f} (n={len(inter)}, {m} contexts, "
                         f"min {min(inter)}, max {max(inter)}) saved_per_part_aclk="
                         f"{mean_int - mean_b2b:.1f} resident_hit_rate: {hit_rate} INFO")
