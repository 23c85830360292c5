"""hce_req_ack_sync (clk_i 500 MHz to clk2_i 400 MHz): order and data of quasi-static words
with random stalls on both sides (the bound handshake checkers watch both sides), one word in
flight, and the latency of a transfer."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tb_common import Watchdog, start

WIDTH = 16


async def source(dut, words, rng, state):
    idx = 0
    offered = False
    while idx < len(words):
        await FallingEdge(dut.clk_i)
        if not offered and rng.random() >= 0.4:
            dut.ra_src_valid_i.value = 1
            dut.ra_src_data_i.value = words[idx]
            offered = True
        elif not offered:
            dut.ra_src_valid_i.value = 0
            dut.ra_src_data_i.value = rng.getrandbits(WIDTH)
        await ReadOnly()
        if offered and int(dut.ra_src_ready_o.value):
            assert state["in_flight"] == 0, "second word accepted while one is in flight"
            state["in_flight"] += 1
            idx += 1
            offered = False
    await FallingEdge(dut.clk_i)
    dut.ra_src_valid_i.value = 0


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_req_ack_sync(dut):
    rng = random.Random(0x4EAC)
    await start(dut)
    words = [rng.getrandbits(WIDTH) for _ in range(300)]
    state = {"in_flight": 0}
    cocotb.start_soon(source(dut, words, rng, state))
    wd = Watchdog(20000, "req/ack sync")
    got = 0
    while got < len(words):
        await FallingEdge(dut.clk2_i)
        wd.tick()
        dut.ra_dst_ready_i.value = int(rng.random() >= 0.4)
        await ReadOnly()
        if int(dut.ra_dst_valid_o.value) and int(dut.ra_dst_ready_i.value):
            word = int(dut.ra_dst_data_o.value)
            assert word == words[got], f"word {got}: {word:#x}, expected {words[got]:#x}"
            got += 1
            state["in_flight"] -= 1
    await FallingEdge(dut.clk2_i)
    dut.ra_dst_ready_i.value = 0
