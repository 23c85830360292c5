"""Flush: with packets queued (output held), one partly received and jobs in flight, a flush
drops every packet (a packet already leaving ends with a null ABORTED beat), discards the rest
of the partial packet through its TLAST, ends when the table is empty; traffic then passes."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb_inline import APPEND, RECORD, ST_ABORTED, InlineEnv, Profile


@cocotb.test()
async def test_inline_flush(dut):
    env = InlineEnv(dut, seed=41, m_ready_prob=0.0)
    await env.start()
    env.set_profile(0, Profile(mode=APPEND, alg=1))
    env.set_profile(1, Profile(mode=RECORD, alg=1))
    await ClockCycles(dut.clk_i, 3000)
    env.capture_only = True
    # At most four packets, so the long one gets a table entry in the small configuration too.
    for n in (100, 300):
        env.send(0, n)
    env.send(1, 500)
    env.send(0, 6000)
    # Let the long packet be partly received.
    for _ in range(100_000):
        await RisingEdge(dut.clk_i)
        if len(env.tx_queue) == 1 and int(dut.u_ing.in_pkt_q.value):
            break
    else:
        env.dump()
        raise AssertionError("the long packet never started")
    await ClockCycles(dut.clk_i, 50)
    n_flushed = len(env.sent)
    for p in env.sent:
        p.expect_status = "flushed"
    dut.flush_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.flush_i.value = 0
    env.m_ready_prob = 1.0
    for _ in range(200_000):
        await RisingEdge(dut.clk_i)
        if not int(dut.flush_busy_o.value) and not env.tx_queue:
            break
    else:
        env.dump()
        raise AssertionError("flush did not finish")
    await ClockCycles(dut.clk_i, 200)
    # What left: every packet chunk ends with one null beat with TLAST and ABORTED.
    chunk = []
    for b in env.out_beats:
        chunk.append(b)
        if b[2]:
            assert b[1] == 0 and b[5] == ST_ABORTED, f"flushed packet ended {b[5]:#x}"
            chunk = []
    assert not chunk, "output ended inside a packet"
    assert int(dut.pkt_cnt_o.value) == 0
    env.capture_only = False
    env.out_idx = n_flushed
    env.m_ready_prob = 0.8
    for _ in range(8):
        env.send(env.rng.randrange(2), env.rng.randint(0, 3000))
    await env.drain()
    await env.idle()
    env.check()
    got = [r[0] for r in env.err_records]
    assert got == env.expected_records(), f"error records {got} expected {env.expected_records()}"
