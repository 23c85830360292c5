"""Too-long rule: packets past the profile's maximum and APPEND packets past the buffer leave
without digest with PACKET_TOO_LONG; RECORD packets several buffers long pass with their hash;
an APPEND packet that exactly fits the buffer with its digest slot keeps its digest."""

import cocotb
from cocotb.triggers import ClockCycles

from tb_inline import APPEND, BB, BUF_BYTES, DEPTH, RECORD, InlineEnv, Profile


@cocotb.test()
async def test_inline_too_long(dut):
    env = InlineEnv(dut, seed=23, m_ready_prob=0.6)
    await env.start()
    env.set_profile(0, Profile(mode=APPEND, alg=1, max_len=1000))
    env.set_profile(1, Profile(mode=RECORD, alg=1, max_len=1000))
    env.set_profile(2, Profile(mode=APPEND, alg=1))
    env.set_profile(3, Profile(mode=RECORD, alg=3))
    env.set_profile(4, Profile(mode=APPEND, alg=13, out_len=256))
    await ClockCycles(dut.clk_i, 3000)
    for tid in (0, 1):
        for n in (999, 1000, 1001, 5000):
            env.send(tid, n)
    dg_n = 32 // BB
    # Full beats only, so the word count is exact: fits, one word over, far over.
    env.send(2, (DEPTH - dg_n) * BB, null_prob=0.0)
    env.send(2, (DEPTH - dg_n + 1) * BB, null_prob=0.0)
    env.send(2, BUF_BYTES * 2 + 7)
    env.send(4, (DEPTH - 256 // BB) * BB, null_prob=0.0)
    env.send(4, (DEPTH - 256 // BB + 1) * BB, null_prob=0.0)
    # RECORD packets of three buffers flow through (hash and egress release the words).
    env.send(3, BUF_BYTES * 3 + 5)
    env.send(0, 10)
    await env.drain()
    await env.idle()
    env.check()
    got = [r[0] for r in env.err_records]
    assert got == env.expected_records(), f"error records {got} expected {env.expected_records()}"
    assert int(dut.free_bytes_o.value) == BUF_BYTES
