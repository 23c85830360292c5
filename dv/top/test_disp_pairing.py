"""test_disp_pairing: dispatcher sanity for lane pairing and refill. SHA-256 and SHA-224 jobs of
different lengths on every queue, with SHA-512 and SHA3-256 jobs among them; every digest is
checked, the dispatcher checker (hce_disp_chk) checks each placement, and the engine register
LANE_ASSIGNED, polled while the jobs run, must show both lanes of a core assigned at least once
(two SHA-224/256 jobs paired on one core)."""

import random

import cocotb
import pyuvm

from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem
from hce_seq_jobs import HceSeqJobs

ENG_REG_BASE = 0x800
EREG_LANE_ASSIGNED = 0x0C  # bit 2c+l: the dispatcher has a job on lane l of core c


class HceSeqPairing(HceSeqJobs):

    def __init__(self, name, queue, n_jobs, rng):
        super().__init__(name, rng=rng)
        self.queue = queue
        self.n_jobs = n_jobs

    def build_items(self):
        for k in range(self.n_jobs):
            it = HceJobItem(f"q{self.queue}_{k}")
            it.queue = self.queue
            r = self.rng.random()
            if r < 0.12:
                it.alg = "sha512"
            elif r < 0.2:
                it.alg = "sha3_256"
            elif r < 0.35:
                it.alg = "sha224"
            else:
                it.alg = "sha256"
            it.msg = self.rng.randbytes(self.rng.randrange(200, 2500))
            self.items.append(it)


@pyuvm.test()
class test_disp_pairing(HceBaseTest):
    SEED = 707
    MAX_CYCLES = 600_000

    async def body(self):
        env = self.env
        rng = random.Random(self.SEED)
        env.mem_agent.mem.set_latency(rd=(5, 20), wr=(5, 20))
        queues = list(range(min(self.cfg.num_queues, 4)))
        await self.setup_queues(queues, sq_log2=4, cq_log2=4)
        n_jobs = 8 if self.small else 14
        samples = {"n": 0, "paired": 0}
        running = True

        async def poll():
            ncores = self.cfg.num_cores
            while running:
                v = await env.csr.read(ENG_REG_BASE + EREG_LANE_ASSIGNED)
                samples["n"] += 1
                if any(((v >> (2 * c)) & 3) == 3 for c in range(ncores)):
                    samples["paired"] += 1

        poller = cocotb.start_soon(poll())
        seqs = [HceSeqPairing(f"pair_q{q}", q, n_jobs, random.Random(rng.random()))
                for q in queues]
        await self.run_seqs(seqs)
        await self.wait_done()
        running = False
        await poller
        expect = n_jobs * len(queues)
        if env.sb.checked_digests != expect:
            env.sb.error(f"{env.sb.checked_digests} digests checked, {expect} expected")
        self.record_perf(f"lane_assigned_samples={samples['n']} paired={samples['paired']}")
        if samples["paired"] == 0:
            env.sb.error(f"no sample of {samples['n']} showed two jobs paired on one core")
