"""hce_qm job ids: with long-running jobs on every queue the number of jobs in flight reaches
DISPATCH_WINDOW and never exceeds it, no id is handed out twice (scoreboard), ids come back in
any order, and inflight_o per queue equals the model's count of completions outstanding (jobs
launched and not yet freed, direct completions handed on whose record has no BRESP yet) at every
sampled cycle. Every fifth descriptor is invalid, so direct completions are counted too."""

import cocotb

from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_qm_job_ids(dut):
    tb = QmTb(dut, 0xB0_000A, **PARAMS)
    tb.job_latency = (100, 400)
    tb.p_job_ready = 0.9
    await tb.start()
    enable_all(tb, sq_log2=5)
    for q in range(tb.nq):
        descs = valid_descs(tb, 25, q << 16)
        for i in range(0, len(descs), 5):
            descs[i] = dict(descs[i], rsvd0=1)
        tb.queues[q].feed = descs
    checks = 0
    prev = None
    while not tb.all_done():
        await tb.step()
        assert tb.cycle < 200000, "watchdog: job-id traffic"
        # the model's count after a sample is what the DUT shows one cycle later
        if prev is not None:
            for q in range(tb.nq):
                assert tb.inflight(q) == prev[q], \
                    f"queue {q}: inflight_o {tb.inflight(q)} != {prev[q]}"
            checks += 1
        prev = [tb.model_outstanding(q) for q in range(tb.nq)]
    tb.check_all_done()
    assert tb.max_inflight == tb.window, f"max in flight {tb.max_inflight} != {tb.window}"
    assert checks > 100
