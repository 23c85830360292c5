"""Dispatcher pair hold: a stream of SHA-256 jobs keeps every core paired and refilled, so no
core would become idle; a SHA-512 job launched into the middle of the stream must still get a
core long before the stream ends (pair targets are withheld after PAIR_BYPASS_MAX pairings
past it, the cores drain, and the first idle core goes to the oldest eligible job)."""

import cocotb

from disp_tb import DispTb, Job


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_disp_starve(dut):
    tb = DispTb(dut, 0xD15_0003)
    await tb.start()
    tb.end_delay = (30, 50)
    n_stream = 160 if tb.ncores > 1 else 60
    wide = None
    for k in range(n_stream):
        tb.submit(Job(0, 0, "sha256"))
        if k == n_stream // 4:
            wide = Job(0, 1 % tb.nq, "sha512")
            tb.submit(wide)
    await tb.run_until(tb.all_final, 200_000, "all jobs")
    tb.check()
    start = next(c for c, j, _, _ in tb.accepts if j is wide)
    later = sum(1 for c, j, _, _ in tb.accepts if j is not wide and c > start)
    dut._log.info("SHA-512 job started at cycle %d; %d SHA-256 jobs started after it (of %d)",
                  start, later, n_stream)
    assert later >= n_stream // 2, \
        f"the SHA-512 job started only after the stream nearly ended ({later} jobs after it)"
