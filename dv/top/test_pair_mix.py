"""test_pair_mix: random SHA-224/256 jobs mixed with every other algorithm on every queue at
once, the core-lane occupancy monitor on. The monitor checks the placement rule of the unit
interfaces on every core-job offer (a SHA-224/256 job takes the free lane beside a running
SHA-224/256 job before an idle core; every other job takes lane 0 of a core with both lanes
idle; oldest eligible first; a freed lane beside a running partner is refilled while an
eligible SHA-224/256 job waits) and measures the pairing rate (printed as INFO). Every digest
is checked against the model and hashlib. Some SHA-224/256 blocks must run paired, some lane
must be refilled beside a partner that has run for 100 eclk cycles or more, and every algorithm
must complete at least one OK digest. Last, a starvation phase: SHA-256 jobs keep every lane
busy, a SHA-512 job waits for a whole core; the pair hold of the dispatcher page must engage and
the SHA-512 job must start before the SHA-256 backlog is exhausted. Lengths are random up to 3 KiB with a share
around block boundaries and the length-field spill point; light backpressure. make LONG=1
runs four times the jobs."""

import random

import pyuvm

import hce_tlm as tlm
from hce_lane_base_test import HceLaneBaseTest
from hce_lane_monitor import PAIR_BYPASS_MAX
from hce_seq_bulk import ALGS, make_item
from hce_seq_jobs import HceSeqJobs


@pyuvm.test()
class test_pair_mix(HceLaneBaseTest):
    SEED = 811
    MAX_CYCLES = 900_000

    def length(self, rng, alg):
        bsz = tlm.BLOCK_BYTES[alg]
        r = rng.random()
        if r < 0.3:
            return max(0, rng.randint(0, 12) * bsz + rng.randint(-9, 9))
        if r < 0.45 and alg in ("sha224", "sha256"):
            return rng.randint(0, 12) * 64 + rng.randint(55, 63)
        return rng.randint(0, 3072)

    async def main(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        mem.set_backpressure(0.05, 0.05, 0.05, 0.05, 0.05)
        mem.reorder = True
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=rng.choice((3, 4)), cq_log2=4,
                                         weight=rng.choice((1, 2, 4)), irq_mode=(q % 2 == 0))
        per_queue = 5 if self.small else 9
        if self.long:
            per_queue *= 4
        others = [a for a in ALGS if a not in ("sha224", "sha256")]
        items = []
        for q in range(nq):
            for i in range(per_queue):
                if rng.random() < 0.55:
                    alg = rng.choice(("sha224", "sha256", "sha256"))
                else:
                    alg = others[(q * per_queue + i) % len(others)]
                it = make_item(rng, q, alg, self.length(rng, alg))
                if alg in tlm.XOF_ALGS:
                    it.out_len = min(it.out_len, 200)
                items.append(it)
        # every other algorithm at least once, wherever the deal left gaps
        have = {it.alg for it in items}
        for k, alg in enumerate(a for a in others if a not in have):
            items.append(make_item(rng, k % nq, alg, rng.randint(0, 400)))
        rng.shuffle(items)
        seqs = [HceSeqJobs(f"mix{q}", items=[it for it in items if it.queue == q], rng=rng,
                           max_gap_ns=rng.choice((0, 200)))
                for q in range(nq)]
        await self.run_seqs(seqs)
        await self.wait_done()
        sb = env.sb
        missing = sorted({it.alg for it in items} - {a for a, n in sb.alg_count.items() if n})
        if missing:
            sb.error(f"no OK digest checked for {missing}")
        mon = self.lanemon
        await self.starvation_phase(rng)
        # coverage over both phases (the starvation phase refills lanes by construction)
        if mon.paired_blocks == 0:
            sb.error(f"no SHA-224/256 block ran paired with both lanes busy ({mon.summary()}): "
                     f"the dispatcher does not pair")
        elif mon.refills == 0:
            sb.error(f"no lane was refilled beside a running SHA-224/256 partner "
                     f"({mon.summary()}): the refill rule was not exercised")
        self.record_perf(f"jobs={sb.completions} digests={sb.checked_digests} "
                         f"max_eligible_sha256_waiting={mon.max_eligible_sha}")

    async def starvation_phase(self, rng):
        """Pair hold (dispatcher page): SHA-256 jobs of random lengths keep every lane busy
        and refilling; a SHA-512 job submitted once they run needs a whole core. The pair hold
        must engage (the monitor models it and checks every offer against it) and the SHA-512
        job must start while SHA-256 jobs still wait (no starvation)."""
        env = self.env
        sb = env.sb
        mon = self.lanemon
        nq = self.cfg.num_queues
        sha_qs = list(range(max(1, nq - 1)))
        wide_q = nq - 1
        # enough SHA-256 jobs that more than PAIR_BYPASS_MAX of them are placed on pair
        # targets while the SHA-512 job waits
        total = 2 * (2 * self.cfg.num_cores) + PAIR_BYPASS_MAX + 6
        per_q = -(-total // len(sha_qs))
        shas = [make_item(rng, q, "sha256", rng.randint(200, 1500))
                for q in sha_qs for _ in range(per_q)]
        for it in shas:
            it.out_len = 0
        holds0 = mon.holds
        await self.run_seqs([HceSeqJobs(f"sha{q}", items=[it for it in shas if it.queue == q])
                             for q in sha_qs])
        await self.wait_until(lambda: mon.lanes_busy() == 2 * self.cfg.num_cores, 20_000)
        wide = make_item(rng, wide_q, "sha512", 1000)
        await env.driver.submit(wide)
        await self.wait_done()
        start = mon.runs.get(wide.tag, [{}])[0].get("start")
        later = [it for it in shas if mon.runs.get(it.tag) and start is not None and
                 mon.runs[it.tag][0]["start"] > start]
        if mon.holds == holds0:
            sb.error(f"starvation phase: the pair hold never engaged ({mon.summary()})")
        if not later:
            sb.error("starvation phase: the SHA-512 job started only after every SHA-256 job "
                     "had started (it waited out the whole backlog)")
        self.logger.info("starvation phase: pair hold engaged %d times, %d SHA-256 jobs "
                         "started after the SHA-512 job", mon.holds - holds0, len(later))
