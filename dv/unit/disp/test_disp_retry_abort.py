"""Dispatcher, directed: a job whose queue is aborted while its ST_RETRY STATUS word is already
on its way (the cluster ignores the lane abort, its word is fixed) ends ST_ABORTED after its one
attempt and does not run again; the first attempt's state-bank upset is still reported as one
retry event (sent with the job's ST_ABORTED word, since its retry never runs)."""

import cocotb

from disp_tb import DispTb, Job, ST_RETRY, ST_ABORTED


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_disp_retry_abort(dut):
    tb = DispTb(dut, 0xD15_0004)
    await tb.start()
    tb.end_delay = (20, 20)
    tb.p_retry = 1.0              # every first attempt ends ST_RETRY, every retry ST_OK
    tb.p_out_ready = 0.0          # STATUS words stay in the stand-in cluster
    job = Job(0, 0, "sha512")
    tb.submit(job)
    # Wait until the lane has ended with ST_RETRY (its word waits for the output FIFO).
    for _ in range(200):
        await tb.step()
        if job.end_status == ST_RETRY:
            break
    assert job.end_status == ST_RETRY, "lane did not end"
    for _ in range(3):
        await tb.step()
    # Queue abort: the dispatcher sends the lane abort now, too late to change the word.
    tb.abort(1 << job.queue)
    for _ in range(20):
        await tb.step()
    tb.p_out_ready = 1.0
    await tb.run_until(tb.all_final, 2000, "job end")
    for _ in range(4):
        await tb.step()
    dut._log.info("attempts=%d final=0x%02x aborted=%d retry events=%d", job.attempts,
                  job.final, job.aborted, tb.retry_events)
    if not job.aborted:
        tb.error("the abort was not taken while the job was in flight")
    if job.attempts != 1 or job.final != ST_ABORTED:
        tb.error(f"retried after the abort: attempts {job.attempts}, final 0x{job.final:02x}")
    if tb.retry_events != 1 or tb.abort_retry_events != 1:
        tb.error(f"{tb.retry_events} retry events ({tb.abort_retry_events} for the aborted "
                 f"retry), expected 1")
    tb.check()
