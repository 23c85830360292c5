"""test_sample: SAMPLE jobs mixed with bulk hash and XOF jobs on every queue at once, under AXI
backpressure and random latency: ML-KEM SampleNTT, ML-DSA RejNTTPoly and RejBoundedPoly (eta 2
and 4, with the value map) on random seeds, and random parameter sets with w and q at their
edges and N anywhere in 1..1024 (shorter on Secure-boot). Every SAMPLE destination must hold
the model's coefficients (hce_sample_model, checked against FIPS 203 and FIPS 204 in
dv/model) and its guard bytes untouched; every bulk digest matches the model."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_sample_items import random_sample_item, require_sample
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs

BULK_ALGS = ("sha256", "sha512", "sha3_256", "shake128", "shake256", "cshake128", "sha224")


@pyuvm.test()
class test_sample(HceBaseTest):
    SEED = 2201
    MAX_CYCLES = 1_500_000

    async def body(self):
        env = self.env
        await require_sample(env)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 60), wr=(4, 50))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.15, 0.1)
        mem.reorder = True
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=rng.choice((2, 3, 4)), cq_log2=3,
                                         weight=rng.choice((0, 1, 2, 4)),
                                         irq_mode=(q % 2 == 0))
        per_queue = 3 if self.small else 5
        seqs = []
        samples = []
        for q in range(nq):
            items = []
            for k in range(2 * per_queue):
                if k % 2 == 0:
                    it = random_sample_item(q, rng, max_n=512 if self.small else 1024)
                    samples.append(it)
                else:
                    it = make_item(rng, q, rng.choice(BULK_ALGS), rng.randint(0, 3000))
                items.append(it)
            seqs.append(HceSeqJobs(f"q{q}", items=items, rng=rng, max_gap_ns=300))
        await self.run_seqs(seqs)
        await self.wait_done()
        ok = sum(1 for it in samples if it.expect is not None and it.expect.status == tlm.ST_OK)
        if ok != len(samples):
            env.sb.error(f"{len(samples) - ok} SAMPLE jobs were not predicted OK")
        self.record_perf(f"sample_jobs={len(samples)} completions={env.sb.completions} "
                         f"digests={env.sb.checked_digests} INFO")
