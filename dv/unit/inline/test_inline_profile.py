"""Job errors and profile changes: jobs ended with KEY_EMPTY, KEY_POLICY or KEY_ZEROIZED leave
APPEND packets with that status and no digest beats (RECORD packets keep their stream status);
a profile disabled while its packets are in flight finishes them with the old settings, later
packets on it give STREAM_TID; packets of a profile whose bound queue is halted pass unhashed
with ABORTED."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb_inline import (APPEND, RECORD, ST_ABORTED, ST_STREAM_TID, InlineEnv, Profile)


@cocotb.test()
async def test_inline_profile(dut):
    env = InlineEnv(dut, seed=61)
    await env.start()
    env.set_profile(0, Profile(mode=APPEND, alg=1, queue=0))
    env.set_profile(1, Profile(mode=RECORD, alg=9, queue=1))
    env.set_profile(2, Profile(mode=APPEND, alg=3, queue=2))
    await ClockCycles(dut.clk_i, 3000)
    # Key errors on a share of the jobs.
    env.job_err_prob = 0.3
    for _ in range(30):
        env.send(env.rng.randrange(3), env.rng.randint(0, 2000))
    await env.drain()
    await env.idle()
    env.check()
    env.job_err_prob = 0.0
    n_err = sum(p.expect_status in env.job_err_statuses for p in env.sent)
    assert n_err > 0, "no job ended with a key error"
    # Disable profile 2 while its packets are queued (output held): they finish hashed. Three
    # short packets fit the smallest table and buffer.
    env.m_ready_prob = 0.0
    for _ in range(3):
        env.send(2, env.rng.randint(100, 600))
    await env.wait_sent()
    await ClockCycles(dut.clk_i, 5)
    env.set_profile(2, Profile(enable=0))
    await ClockCycles(dut.clk_i, 5)
    p = env.send(2, 300)
    assert p.expect_status == ST_STREAM_TID
    env.m_ready_prob = 0.8
    await env.drain()
    await env.idle()
    env.check()
    # A halted bound queue: its profiles' packets pass unhashed with ABORTED.
    dut.q_halted_i.value = 1 << 1
    await ClockCycles(dut.clk_i, 2)
    for _ in range(3):
        p = env.send(1, env.rng.randint(0, 800))
        p.expect_status = ST_ABORTED
        p.expect_digest = None
        env.send(0, env.rng.randint(0, 800))
    await env.drain()
    dut.q_halted_i.value = 0
    await env.idle()
    env.check()
    got = [r[0] for r in env.err_records]
    assert got == env.expected_records(), f"error records {got} expected {env.expected_records()}"
