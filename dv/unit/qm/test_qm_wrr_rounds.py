"""hce_qm weighted round-robin for weights above PREFETCH_PER_QUEUE: every queue has far more
descriptors submitted than its prefetch buffer holds. Three regimes per weight set: the job port
takes one job every two descriptor read times (the launch is the bottleneck and the buffers stay
filled): once the first rounds are past, the launch sequence splits into consecutive rounds of
S = sum of the weights (0 read as 1) launches in each of which every queue has exactly its
weight of launches, checked over the given number of rounds. The job port always ready (the
descriptor reads are the bottleneck, so a heavy queue's buffer runs dry within its round): the
arbiter is work-conserving, a queue without a head holds no round and its unused credit is
dropped, so the shares follow the supply and are not checked per round; the bound checker's
work-conservation property on the arbiter's request port (a grant in every cycle with a
request) and its wait bound run throughout, and every queue must have at least one launch per
round in the window (no starvation). A third regime takes the launch as the bottleneck with
software taking every record from memory at once, before the completion writer's BRESP moves
cq_tail (CQ_HEAD then passes the tail by the record being written): such a queue has CQ room and
must not give up its round. Weight sets: 1:3:8:15, a set across all queues of the
configuration, and one with 255."""

import cocotb

from qm_config import PARAMS
from qm_tb import QmTb, valid_descs

WARM_ROUNDS = 2
ROUNDS = 6
B_DELAY = 12  # cycles from a record in memory to its BRESP in the third regime


def weight_sets(nq):
    if nq >= 8:
        return [([1, 3, 8, 15], ROUNDS), ([1, 3, 8, 15, 0, 5, 12, 40], ROUNDS),
                ([255, 1, 16, 2], 3)]
    return [([3, 15], ROUNDS), ([1, 8], ROUNDS), ([255, 1], 3)]


def exact_rounds(seq, queues, weights, rounds):
    """Returns the offset at which `rounds` consecutive rounds of sum(weights) launches each hold
    exactly weights[q] launches of queues[q], or None; and the smallest worst deviation seen."""
    total = sum(weights)
    best = None
    for t0 in range(total):
        worst = 0
        for k in range(rounds):
            chunk = seq[t0 + k * total:t0 + (k + 1) * total]
            for q, w in zip(queues, weights):
                worst = max(worst, abs(chunk.count(q) - w))
        if worst == 0:
            return t0, 0
        best = worst if best is None else min(best, worst)
    return None, best


async def disable_and_rewind(tb, q):
    """Disables a drained queue and returns its rings to index 0 (software and the completion
    writer), leaving it disabled."""
    qq = tb.queues[q]
    assert qq.done == len(qq.subs) and not qq.feed, f"queue {q} not drained"
    tb.configure(q, enable=0)
    await tb.run(5)
    qq.sq_tail = qq.cq_tail = qq.cq_head = qq.fetch_idx = 0
    qq.subs.clear()
    qq.next_out = qq.done = 0
    qq.outputs.clear()
    tb.tails_dirty = True
    tb.cfg_dirty = True
    await tb.run(2)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_qm_wrr_rounds(dut):
    tb = QmTb(dut, 0xB0_000D, **PARAMS)
    tb.p_r_gap = 0.02
    tb.p_dcpl_ready = 1.0
    tb.job_latency = (5, 15)
    tb.p_doorbell = 0.9
    tb.r_latency = (4, 12)
    tb.p_consume = 0.9
    await tb.start()
    launches = []
    cycles = []

    def on_output(q, idx, status):
        launches.append(q)
        cycles.append(tb.cycle)

    tb.on_output = on_output
    errors = []
    for (raw, rounds), (period, b_delay) in [(ws, p) for ws in weight_sets(tb.nq)
                                             for p in ((2 * tb.beats, 0), (1, 0),
                                                       (2 * tb.beats, B_DELAY))]:
        tb.job_ready_period = period
        tb.cw_b_delay = b_delay
        tb.p_consume = 1.0 if b_delay else 0.9
        queues = list(range(len(raw)))
        weights = [max(1, w) for w in raw]
        total = sum(weights)
        need = (WARM_ROUNDS + rounds + 1) * total
        for q in queues:
            tb.configure(q, enable=1, sq_log2=6, cq_log2=8, weight=raw[q])
            # With the descriptor reads as the bottleneck the launches follow the supply, so
            # every queue gets enough descriptors to stay backlogged through the whole window.
            n_feed = (WARM_ROUNDS + rounds + 3) * (weights[q] if period != 1 else total) + 64
            tb.queues[q].feed = valid_descs(tb, n_feed, q << 16)
        start = len(launches)
        await tb.run_until(lambda: len(launches) - start >= need,
                           need * max(period, tb.beats) * 3 + 5000,
                           f"weights {raw}")
        seq = launches[start + WARM_ROUNDS * total:start + need]
        span = cycles[start + need - 1] - cycles[start + WARM_ROUNDS * total]
        t0, worst = exact_rounds(seq, queues, weights, rounds)
        if period == 1:
            # Descriptor reads are the bottleneck: work-conserving rounds end whenever no queue
            # with credit has a head, so the shares follow the supply; no queue may starve.
            t0, worst = 0, 0
            for q in queues:
                if seq.count(q) < rounds:
                    t0, worst = None, rounds - seq.count(q)
        shares = [seq.count(q) / len(seq) for q in queues]
        dut._log.info("weights %s, job port every %d cycles, BRESP %d cycles after the record:"
                      " %.2f cycles per launch, shares %s, expected %s; %d exact rounds from"
                      " offset %s", raw, period, b_delay,
                      span / (len(seq) - 1), ["%.3f" % x for x in shares],
                      ["%.3f" % (w / total) for w in weights], rounds, t0)
        if t0 is None:
            what = f"{rounds} exact rounds" if period != 1 else "a launch per round per queue"
            errors.append(f"weights {raw} (job port every {period}, BRESP delay {b_delay}): no"
                          f" {what} (best worst deviation {worst} launches)")
        # drain, then return the rings to index 0 for the next set
        for q in queues:
            tb.queues[q].feed = []
        await tb.run_until(lambda: all(x.done == len(x.subs) for x in tb.queues), 100000,
                           "drain")
        for q in queues:
            await disable_and_rewind(tb, q)
    assert not errors, "; ".join(errors)
    tb.check_all_done()
