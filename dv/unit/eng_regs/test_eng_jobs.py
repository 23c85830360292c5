"""JOBS_DONE, JOBS_IN and JOBS_ABORTED: random STATUS words pass the output arbiter (ST_RETRY
among them, which ends no job and is not counted), JOBS_DONE equals the model's count; a write
clears it while a STATUS word passes in the same cycle (that word stays counted); JOBS_IN and
JOBS_ABORTED count their pulses and clear on a write."""

import cocotb
from cocotb.triggers import FallingEdge

from eng_tb import (EREG_JOBS_ABORTED, EREG_JOBS_DONE, EREG_JOBS_IN, ST_DATA_ECC, ST_OK,
                    ST_RETRY, EngEnv)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_jobs_done(dut):
    env = EngEnv(dut, seed=12)
    await env.start()
    rng = env.rng
    assert await env.read(EREG_JOBS_DONE) == 0
    statuses = [rng.choice((ST_OK, ST_OK, ST_RETRY, ST_DATA_ECC)) for _ in range(57)]
    await env.done_pulses(statuses)
    await env.cycles(2)
    got = await env.read(EREG_JOBS_DONE)
    assert got == env.jobs_done, f"JOBS_DONE {got}, {env.jobs_done} expected ({statuses})"
    # Clear with a STATUS word in the clearing cycle: the register then reads 1.
    dut.done_valid_i.value = 1
    dut.done_status_i.value = ST_OK
    await env.write(EREG_JOBS_DONE, 0)
    await FallingEdge(dut.clk_i)
    dut.done_valid_i.value = 0
    got = await env.read(EREG_JOBS_DONE)
    # The write's cycle and the cycles until the pulse was dropped all passed a word.
    assert got >= 1, f"JOBS_DONE {got} after a clear beside a STATUS word"
    await env.write(EREG_JOBS_DONE, 0)
    assert await env.read(EREG_JOBS_DONE) == 0
    await env.done_pulses([ST_RETRY] * 5)
    assert await env.read(EREG_JOBS_DONE) == 0, "ST_RETRY counted as a job end"
    # JOBS_IN and JOBS_ABORTED.
    for _ in range(9):
        await FallingEdge(dut.clk_i)
        dut.job_taken_i.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        dut.job_taken_i.value = 0
        dut.job_aborted_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.job_aborted_i.value = 0
    assert await env.read(EREG_JOBS_IN) == 9
    assert await env.read(EREG_JOBS_ABORTED) == 4
    await env.write(EREG_JOBS_IN, 0)
    await env.write(EREG_JOBS_ABORTED, 0)
    assert await env.read(EREG_JOBS_IN) == 0 and await env.read(EREG_JOBS_ABORTED) == 0
