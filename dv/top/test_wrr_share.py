"""test_wrr_share: weighted round-robin shares at the top level. Queues with different weights
(0 counts as 1) are kept backlogged with identical one-block SHA-256 jobs on an unstalled
20-cycle memory, so the engine is the bottleneck and launches follow the arbiter. Over a window
of whole rounds (sum-of-weights launches each, after two rounds of warm-up, while every queue
still has jobs waiting) the completion records of each queue must number its weight per round,
within one round's weight at either end of the window plus the jobs that may be in flight
(DISPATCH_WINDOW shared by weight) and two for the reordering of completions across cores and
lanes. The exact share of every round is checked at the queue manager's ports by its unit test;
the top level has no port that shows a launch. Each queue has jobs for eight rounds beyond the
window, so it stays backlogged through it although the work-conserving arbiter lets it launch
ahead while the other queues' rings are still being filled."""

import math
import random

import pyuvm

from hce_base_test import HceBaseTest
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs

WARM_ROUNDS = 2
# Jobs beyond the window: the arbiter is work-conserving, so while the heavier queues' SQs are
# still being filled at the start a light queue launches ahead, and it must still have jobs
# waiting at the end of the window.
SPARE_ROUNDS = 8


@pyuvm.test()
class test_wrr_share(HceBaseTest):
    SEED = 1010
    MAX_CYCLES = 400_000

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(20, 20), wr=(20, 20))
        mem.set_backpressure()
        rng = random.Random(self.SEED)
        if self.small:
            raw, rounds = [0, 4], 16
        else:
            raw, rounds = [0, 2, 5, 8], 12
        weights = [max(1, w) for w in raw]
        total = sum(weights)
        queues = list(range(len(raw)))
        for q in queues:
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=6, weight=raw[q],
                                         irq_mode=False)
        records = []
        env.driver.record_observers.append(lambda q, cpl, cycle: records.append(q))
        counts = [weights[q] * (WARM_ROUNDS + rounds + SPARE_ROUNDS) for q in queues]
        seqs = []
        for q in queues:
            items = []
            for _ in range(counts[q]):
                it = make_item(rng, q, "sha256", 32)
                it.out_len = 0
                items.append(it)
            seqs.append(HceSeqJobs(f"wrr_q{q}", items=items, rng=rng))
        await self.run_seqs(seqs)
        await self.wait_done()
        lo = WARM_ROUNDS * total
        hi = lo + rounds * total
        if len(records) < hi:
            env.sb.error(f"only {len(records)} completion records seen, {hi} needed")
            return
        self.logger.info("completion records by queue, in order: %s",
                         "".join(str(q) for q in records))
        window = records[lo:hi]
        before_end = records[:hi]
        shares = []
        for q, w in zip(queues, weights):
            got = window.count(q)
            want = rounds * w
            tol = 2 * w + math.ceil(self.cfg.dispatch_window * w / total) + 2
            shares.append(f"q{q} w={raw[q]}: {got}/{len(window)} (expected {want})")
            if abs(got - want) > tol:
                env.sb.error(f"WRR share of q{q} (weight {raw[q]}): {got} of {len(window)} "
                             f"records in {rounds} rounds of {total}, {want} +- {tol} "
                             f"expected")
            if before_end.count(q) >= counts[q]:
                env.sb.error(f"q{q} ran out of jobs inside the measured window (test setup)")
        self.record_perf("wrr_share " + "; ".join(shares))
