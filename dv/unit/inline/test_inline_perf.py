"""Unit figures (INFO, the engine's hashing time excluded): the input rate of back-to-back
4 KiB SHA-256 APPEND packets with an engine stand-in that answers at once and m_axis_tready
high, and the unit's share of the latency of a 64-byte SHA-256 APPEND packet from TLAST in to
the last digest beat out. The top-level figures of the specification need the integrated path
(not built)."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from tb_inline import APPEND, BB, InlineEnv, Profile


@cocotb.test()
async def test_inline_perf(dut):
    env = InlineEnv(dut, seed=71, s_valid_prob=1.0, m_ready_prob=1.0, rd_ready_prob=1.0,
                    job_ready_prob=1.0, dg_gap_prob=0.0)
    env.job_delay = (0, 0)
    await env.start()
    env.set_profile(0, Profile(mode=APPEND, alg=1))
    await ClockCycles(dut.clk_i, 3000)
    # Latency of one 64-byte packet on the idle unit.
    cyc = {"n": 0, "tlast_in": None, "last_out": None}

    async def stamp():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            cyc["n"] += 1
            if int(dut.s_axis_tvalid_i.value) and int(dut.s_axis_tready_o.value) and \
                    int(dut.s_axis_tlast_i.value) and cyc["tlast_in"] is None:
                cyc["tlast_in"] = cyc["n"]
            if int(dut.m_axis_tvalid_o.value) and int(dut.m_axis_tready_i.value) and \
                    int(dut.m_axis_tlast_o.value) and cyc["last_out"] is None:
                cyc["last_out"] = cyc["n"]

    mon = cocotb.start_soon(stamp())
    env.send(0, 64, null_prob=0.0)
    await env.drain()
    mon.cancel()
    lat = cyc["last_out"] - cyc["tlast_in"]
    # Rate: 16 back-to-back 4 KiB packets, full beats.
    n_pkt = 16
    beats_in = {"n": 0}

    async def count():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.s_axis_tvalid_i.value) and int(dut.s_axis_tready_o.value):
                beats_in["n"] += 1

    c = cocotb.start_soon(count())
    for _ in range(n_pkt):
        env.send(0, 4096, null_prob=0.0)
    cycles = 0
    while env.tx_queue:
        await RisingEdge(dut.clk_i)
        cycles += 1
        assert cycles < 200_000, "watchdog: the input did not take every packet"
    c.cancel()
    await env.drain()
    await env.idle()
    env.check()
    rate = beats_in["n"] / cycles
    dut._log.info("INFO unit latency, 64-byte SHA-256 APPEND, TLAST in to last digest beat out, "
                  "engine answering at once: %d aclk", lat)
    dut._log.info("INFO unit input rate, back-to-back 4 KiB SHA-256 APPEND, engine answering at "
                  "once, m_axis_tready high: %.3f beats per aclk (%d beats in %d aclk, %d bytes "
                  "per beat)", rate, beats_in["n"], cycles, BB)
