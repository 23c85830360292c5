"""test_sample_perf: figures of SAMPLE jobs, 20-cycle memory, no backpressure.

(1) Sampling rate (target, specified at Datacenter-RoT: one 1344-bit SHAKE128 rate block per
at most 28 eclk per core, the rate of the XOF itself): one ML-KEM SampleNTT job (N = 1,024,
2-byte coefficients, about 12 blocks) and one ML-DSA RejNTTPoly job (N = 1,024, 4-byte, about
19 blocks) alone on the engine; the figure is the eclk between the first and the last
CORE_DIGEST handshake of the job's core divided by the blocks between them (engine-side count
on the core-command channel). A sampler that held the squeeze unit would stretch it.
(2) INFO: one ML-KEM-768 matrix A (9 SampleNTT polynomials, seeds rho || j || i) and one
ML-DSA-65 matrix A (30 RejNTTPoly polynomials, seeds rho || s || r) spread over every queue:
aclk from the first doorbell write to the last completion record, eclk over the same span,
and eclk per polynomial per core (the lane monitor's run of each job, dispatch to STATUS).
Every polynomial is also compared with SampleNTT of FIPS 203 and RejNTTPoly of FIPS 204."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_sample_model as sm
import hce_tlm as tlm
from hce_lane_base_test import HceLaneBaseTest
from hce_sample_items import ML_DSA_REJ_NTT, ML_KEM_SAMPLE_NTT, require_sample, sample_item
from hce_seq_jobs import HceSeqJobs

LIMIT = 28
CORE_DIGEST = 3
CMD_OP_LSB = 1 + 4 + 2  # hce_core_cmd_t: op[2:0], lane_mask[1:0], alg[3:0], mid
MEM_LAT = 20


@pyuvm.test()
class test_sample_perf(HceLaneBaseTest):
    SEED = 2204
    MAX_CYCLES = 1_500_000

    async def digest_watch(self):
        """CORE_DIGEST handshakes per core: (eclk count) lists."""
        dut = self.env.dut
        et = dut.u_eng_top
        cls = [et.gen_cluster[c].u_cluster for c in range(self.cfg.num_cores)]
        while True:
            await RisingEdge(dut.eclk)
            self.eclk += 1
            for c, cl in enumerate(cls):
                try:
                    if int(cl.ctrl_core_cmd_valid.value) and int(cl.core_ctrl_cmd_ready.value):
                        op = (int(cl.ctrl_core_cmd.value) >> CMD_OP_LSB) & 0x7
                        if op == CORE_DIGEST:
                            self.digests[c].append(self.eclk)
                except ValueError:
                    continue

    async def main(self):
        env = self.env
        await require_sample(env)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(MEM_LAT, MEM_LAT), wr=(MEM_LAT, MEM_LAT))
        mem.set_backpressure(0, 0, 0, 0, 0)
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, irq_mode=False)
        self.eclk = 0
        self.digests = {c: [] for c in range(self.cfg.num_cores)}
        cocotb.start_soon(self.digest_watch())
        verdict_fail = []
        for name, sset in (("sample_ntt", ML_KEM_SAMPLE_NTT), ("rej_ntt_poly", ML_DSA_REJ_NTT)):
            alg, g, w, q, cb, cmap, seed_len = sset
            it = sample_item(0, alg, rng.randbytes(seed_len), g, w, q, sm.COEF_MAX, cb, cmap)
            for c in self.digests:
                self.digests[c] = []
            await self.run_seqs([HceSeqJobs(name, items=[it])])
            await self.wait_done()
            runs = self.lanemon.runs.get(it.tag)
            if not runs or runs[-1]["end"] is None:
                env.sb.error(f"{name}: no run of the job in the lane monitor")
                continue
            r = runs[-1]
            # the job ran alone: every CORE_DIGEST on its core is one of its blocks
            core = r["core"]
            digs = self.digests[core]
            blocks = sm.blocks_needed(alg, it.msg, g, w, q, sm.COEF_MAX, cmap)
            if len(digs) < 2:
                env.sb.error(f"{name}: {len(digs)} CORE_DIGEST handshakes, no rate")
                continue
            rate = (digs[-1] - digs[0]) / (len(digs) - 1)
            met = rate <= LIMIT
            verdict = "PASS" if met else "MISS"
            if self.small:
                verdict = f"INFO ({verdict} against the Datacenter-RoT target)"
            self.record_perf(f"sample_{name}_shake128_eclk_per_block={rate:.2f} target<={LIMIT} "
                             f"{verdict} digests={len(digs)} blocks_needed={blocks} "
                             f"job_eclk={r['end'] - r['start']} (N=1024, {cb}-byte, "
                             f"engine-side eclk between CORE_DIGEST handshakes)")
            if not met and not self.small:
                verdict_fail.append(f"{name}: {rate:.2f} eclk per SHAKE128 block > {LIMIT}")
        await self.matrix("ml_kem_768_matrix_a", ML_KEM_SAMPLE_NTT, 3, 3, rng)
        await self.matrix("ml_dsa_65_matrix_a", ML_DSA_REJ_NTT, 6, 5, rng)
        for msg in verdict_fail:
            env.sb.error(f"sampling rate: {msg}: MISS")

    async def matrix(self, name, sset, rows, cols, rng):
        env = self.env
        alg, g, w, q, cb, cmap, _ = sset
        rho = rng.randbytes(32)
        nq = self.cfg.num_queues
        items = []
        for i in range(rows):
            for j in range(cols):
                # ML-KEM: rho || j || i; ML-DSA: rho || IntegerToBytes(s, 1) || (r, 1) with
                # the column s and the row r.
                seed = rho + bytes([j, i])
                items.append(sample_item(len(items) % nq, alg, seed, g, w, q, 256, cb, cmap,
                                         name=f"{name}_{i}_{j}"))
        by_q = {}
        for it in items:
            by_q.setdefault(it.queue, []).append(it)
        a0 = env.driver.now()
        e0 = self.eclk
        await self.run_seqs([HceSeqJobs(f"{name}_q{qq}", items=its) for qq, its in by_q.items()])
        await self.wait_until(lambda: all(self.done(x) for x in items), 400_000)
        a1 = env.driver.now()
        e1 = self.eclk
        await self.wait_done()
        ref = sm.sample_ntt if sset is ML_KEM_SAMPLE_NTT else sm.rej_ntt_poly
        for it in items:
            exp = it.expect
            want = sm.pack(ref(it.msg), cb)
            if exp is None or exp.out_data != want:
                env.sb.error(f"{name}: the model's output for {it} differs from the standard")
        spans = []
        cores = set()
        for it in items:
            runs = self.lanemon.runs.get(it.tag)
            if runs and runs[-1]["end"] is not None:
                spans.append(runs[-1]["end"] - runs[-1]["start"])
                cores.add(runs[-1]["core"])
        per_poly = sum(spans) / len(spans) if spans else float("nan")
        self.record_perf(f"{name}_polys={len(items)} aclk={a1 - a0} eclk={e1 - e0} "
                         f"eclk_per_poly_per_core={per_poly:.1f} cores_used={len(cores)} "
                         f"queues={nq} INFO (first doorbell to last completion record; per "
                         f"polynomial: dispatch to STATUS on its core)")
