"""hce_qm weighted round-robin: all queues backlogged behind a slow job port (the descriptor
read path has spare bandwidth, so every queue keeps a prefetched descriptor), weights 1, 2, 4, 3,
0 (read as 1), 2, 4, 1; the share of launches of each queue over the measured window matches
weight / sum of weights within 8 % (relative). Weights up to PREFETCH_PER_QUEUE are exact here;
a larger weight needs the refill of its buffer to keep up within its turn."""

import cocotb

from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs

WEIGHTS = [1, 2, 4, 3, 0, 2, 4, 1]


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_qm_wrr(dut):
    tb = QmTb(dut, 0xB0_0002, **PARAMS)
    tb.p_job_ready = 0.48 / (64 // PARAMS["beat_bytes"])  # descriptor reads at half the R rate
    tb.p_r_gap = 0.02
    tb.p_dcpl_ready = 1.0
    tb.job_latency = (5, 15)
    tb.p_doorbell = 0.9
    tb.r_latency = (4, 12)
    tb.p_consume = 0.9
    await tb.start()
    weights = [max(1, w) for w in WEIGHTS[:tb.nq]]
    for q in range(tb.nq):
        enable_all(tb, [q], sq_log2=6, cq_log2=8, weight=WEIGHTS[q])
        tb.queues[q].feed = valid_descs(tb, 2000, q << 16)
    launches = []
    tb.on_output = lambda q, idx, status: launches.append(q)
    await tb.run_until(lambda: len(launches) >= 40 + 60 * sum(weights), 200000,
                       "measurement window")
    window = launches[40:]
    total = len(window)
    errors = []
    for q in range(tb.nq):
        share = window.count(q) / total
        want = weights[q] / sum(weights)
        dut._log.info("queue %d weight %d: share %.3f, expected %.3f", q, WEIGHTS[q], share, want)
        if abs(share - want) > 0.08 * want:
            errors.append(f"queue {q}: share {share:.3f}, expected {want:.3f}")
    assert not errors, "; ".join(errors)
    for qq in tb.queues:
        qq.feed = []
    await tb.run_until(lambda: all(q.done == len(q.subs) for q in tb.queues), 100000, "drain")
    tb.check_all_done()
