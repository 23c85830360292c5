"""Dispatcher verified-job hold (CONFIG=dcv): a stream of unverified SHA-512 jobs on queue 0
takes each core as it frees (lane ends staggered so that at most one core is idle at a time);
a verified SHA-512 job launched into the stream needs two idle cores at once. It must start
long before the stream ends (while it waits, younger entries are held off the idle cores, the
cores drain, and it takes two of them), its copy on another core."""

import cocotb

from disp_tb import DispTb, Job


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_disp_vfy_starve(dut):
    tb = DispTb(dut, 0xD15_0E22)
    assert tb.verify, "test_disp_vfy_starve needs the VERIFY build (CONFIG=dcv)"
    await tb.start()
    tb.end_delay = (20, 80)
    n_stream = 160
    vfy = None
    for k in range(n_stream):
        tb.submit(Job(0, 0, "sha512"))
        if k == n_stream // 4:
            vfy = Job(0, 1, "sha512")
            vfy.vfy = True
            tb.submit(vfy)
    await tb.run_until(tb.all_final, 200_000, "all jobs")
    tb.check()
    start = next(c for c, j, _, _ in tb.accepts if j is vfy)
    later = sum(1 for c, j, _, _ in tb.accepts if j is not vfy and c > start)
    dut._log.info("verified SHA-512 job started at cycle %d; %d stream jobs started after it "
                  "(of %d); its copy ran %d times", start, later, n_stream, vfy.copies)
    assert vfy.copies == 1, "the verified job's copy did not run once"
    assert later >= n_stream // 2, \
        f"the verified job started only after the stream nearly ended ({later} jobs after it)"
