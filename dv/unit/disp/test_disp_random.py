"""Dispatcher random traffic: SHA-224/256 jobs among SHA-512 and SHA3-256 jobs on every queue,
session parts on a few contexts, lane ends after random delays with ST_OK, ST_RETRY on about a
fifth of the first attempts (random bank lane) and some ST_DATA_BUS, occasional queue aborts and
context invalidations, output backpressure. Checks (disp_tb and hce_disp_chk): one final STATUS
word per job, SQ start order per queue, one job at a time per context in order, a retried job
offered again with retry set and exactly one retry event naming its first core and bank lane;
pairing, lane-1 placement, retries and (with several cores) residency hits all occur."""

import cocotb

from disp_tb import DispTb, Job, F_FIRST, F_LAST


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_disp_random(dut):
    tb = DispTb(dut, 0xD15_0001)
    await tb.start()
    tb.p_retry = 0.2
    tb.p_err = 0.05
    tb.p_out_ready = 0.8
    rng = tb.rng
    n_jobs = 600 if tb.ncores > 1 else 200
    sessions = {}
    for k in range(n_jobs):
        q = rng.randrange(tb.nq)
        r = rng.random()
        if r < 0.15:
            # next part of a session on one of four contexts
            ctx = rng.randrange(4)
            part = sessions.get(ctx, 0)
            alg = "sha256" if ctx < 2 else "sha3_256"
            flags = (F_FIRST if part == 0 else 0) | (F_LAST if part == 3 else 0)
            sessions[ctx] = (part + 1) % 4
            tb.submit(Job(0, q, alg, flags=flags, ctx=ctx))
        else:
            alg = rng.choice(["sha256"] * 5 + ["sha224"] * 2 + ["sha512", "sha3_256"])
            tb.submit(Job(0, q, alg))
        if rng.random() < 0.01:
            tb.abort(1 << rng.randrange(tb.nq))
    done_inval = 0
    for _ in range(400_000):
        await tb.step()
        if rng.random() < 0.002:
            tb.inval = rng.randrange(4)
            done_inval += 1
        if tb.all_final():
            break
    assert tb.all_final(), f"{sum(j.final is None for j in tb.jobs)} jobs never ended"
    for _ in range(20):
        await tb.step()
    assert int(dut.idle_o.value) == 1, "window not empty at the end"
    tb.check()
    retried = sum(j.retry_planned and j.attempts == 2 for j in tb.jobs)
    dut._log.info("jobs %d, cycles %d, paired accepts %d, lane-1 accepts %d, retries %d "
                  "(events %d, %d of them for retries aborted before they ran), resident "
                  "accepts %d, invalidations %d", len(tb.jobs), tb.cycle, tb.pair_accepts,
                  tb.lane1_accepts, retried, tb.retry_events, tb.abort_retry_events,
                  tb.resident_accepts, done_inval)
    # A retried job aborted before its retry ran sends its event with its ST_ABORTED word.
    assert tb.retry_events - tb.abort_retry_events == retried, \
        "retry events differ from the retried jobs that ran again"
    assert tb.pair_accepts > 0 and tb.lane1_accepts > 0, "no pairing seen"
    assert retried > 0, "no retry seen"
    # With one core nearly every job between two parts of a session takes the core and drops
    # the residency; test_disp_residency covers the hits there.
    if tb.ncores > 1:
        assert tb.resident_accepts > 0, "no residency hit seen"
