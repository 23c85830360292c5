"""Dispatcher with the recomputation option (CONFIG=dcv): verified jobs (about half) among
unverified ones, SHA-224/256 (pairing class), SHA-512 and SHA3-256, one-shot jobs and session
parts, stamps DYNAMIC and RESERVED (reserved core 3) in phases, lane ends after random delays,
ST_RETRY on some first attempts of primaries, ST_DATA_BUS on either run of some verified jobs,
queue aborts, output back-pressure. Checks (disp_tb, hce_disp_chk with VERIFY, the compare
channels' checkers): a verified job's primary and copy on two different cores, the copy taken
at least VFY_LAG (2) cycles after its primary and before any other job is offered, neither from
a resident context; under RESERVED the copy on the reserved core and no primary or unverified
job of that stamp there; one final STATUS word per job, after both runs were taken: ST_OK when
both runs ended ST_OK, else the status of a failing run (or ST_ABORTED, the other run's kill);
ST_RETRY places both runs again with the retry bit; every job ends (no deadlock of two
verified jobs holding each other's targets)."""

import cocotb

from disp_tb import DispTb, Job, F_FIRST, F_LAST, MODE_DYNAMIC, MODE_RESERVED


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_disp_verify(dut):
    tb = DispTb(dut, 0xD15_0E21)
    assert tb.verify, "test_disp_verify needs the VERIFY build (CONFIG=dcv)"
    await tb.start()
    tb.p_retry = 0.15
    tb.p_err = 0.03
    tb.p_vfy_err = 0.04
    tb.p_out_ready = 0.8
    rng = tb.rng
    sessions = {}
    n_jobs = 900
    for k in range(n_jobs):
        # phases of 150 jobs: DYNAMIC, RESERVED on core 3, DYNAMIC, ...
        mode = MODE_RESERVED if (k // 150) % 2 else MODE_DYNAMIC
        q = rng.randrange(tb.nq)
        vfy = rng.random() < 0.5
        if rng.random() < 0.12:
            ctx = rng.randrange(4)
            part = sessions.get(ctx, 0)
            alg = "sha256" if ctx < 2 else "sha3_256"
            flags = (F_FIRST if part == 0 else 0) | (F_LAST if part == 3 else 0)
            sessions[ctx] = (part + 1) % 4
            job = Job(0, q, alg, flags=flags, ctx=ctx)
        else:
            alg = rng.choice(["sha256"] * 5 + ["sha224"] * 2 + ["sha512", "sha3_256"])
            job = Job(0, q, alg)
        job.vfy, job.mode, job.rcore = vfy, mode, 3
        tb.submit(job)
        if rng.random() < 0.01:
            tb.abort(1 << rng.randrange(tb.nq))
    for _ in range(600_000):
        await tb.step()
        if rng.random() < 0.002:
            tb.inval = rng.randrange(4)
        if tb.all_final():
            break
    assert tb.all_final(), f"{sum(j.final is None for j in tb.jobs)} jobs never ended"
    for _ in range(20):
        await tb.step()
    assert int(dut.idle_o.value) == 1, "window not empty at the end"
    tb.check()
    vfy_jobs = [j for j in tb.jobs if j.vfy]
    ran = [j for j in vfy_jobs if j.copies > 0]
    retried = sum(j.retry_planned and j.attempts == 2 for j in vfy_jobs)
    dut._log.info("jobs %d (%d verified, %d ran with a copy, %d retried), cycles %d, primary "
                  "accepts %d, copies beside another job %d, retry events %d", len(tb.jobs),
                  len(vfy_jobs), len(ran), retried, tb.cycle, tb.vfy_accepts,
                  tb.vfy_pair_accepts, tb.retry_events)
    assert len(ran) > 300, "too few verified jobs ran"
    assert tb.vfy_pair_accepts > 0, "no copy paired beside another job"
    assert retried > 0, "no verified job retried"
    assert any(j.final not in (0,) for j in vfy_jobs), "no verified job ended with an error"
