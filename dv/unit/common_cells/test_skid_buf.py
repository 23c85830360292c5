"""hce_skid_buf: order and data with random stalls, registered ready (in_ready_o low only
while a word waits in the skid register), one-cycle latency and full throughput."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tb_common import Watchdog, start

WIDTH = 8


async def run(dut, rng, count, in_stall, out_stall, wd):
    expected = []
    sent = got = cycles = 0
    offered = False
    last_in_cycle = {}
    while got < count:
        await FallingEdge(dut.clk_i)
        wd.tick()
        cycles += 1
        if not offered and sent < count and rng.random() >= in_stall:
            dut.skid_in_valid_i.value = 1
            dut.skid_in_data_i.value = rng.getrandbits(WIDTH)
            offered = True
        elif not offered:
            dut.skid_in_valid_i.value = 0
        dut.skid_out_ready_i.value = int(rng.random() >= out_stall)
        await ReadOnly()
        held = len(expected)
        assert held <= 2, "more than two words held"
        assert int(dut.skid_in_ready_o.value) == int(held < 2), "in_ready_o != skid empty"
        assert int(dut.skid_out_valid_o.value) == int(held > 0), "out_valid_o != words held"
        if int(dut.skid_out_valid_o.value) and int(dut.skid_out_ready_i.value):
            word = int(dut.skid_out_data_o.value)
            exp, t_in = expected.pop(0)
            assert word == exp, f"read {word:#x}, expected {exp:#x}"
            assert cycles - t_in >= 1, "word out in its input cycle"
            got += 1
        if offered and int(dut.skid_in_ready_o.value):
            expected.append((int(dut.skid_in_data_i.value), cycles))
            sent += 1
            offered = False
    await FallingEdge(dut.clk_i)
    dut.skid_in_valid_i.value = 0
    dut.skid_out_ready_i.value = 0
    return cycles, got


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_skid_buf(dut):
    rng = random.Random(0x5C1D)
    await start(dut)
    wd = Watchdog(50000, "skid buffer")
    for in_stall, out_stall in [(0.3, 0.3), (0.0, 0.5), (0.5, 0.0)]:
        await run(dut, rng, 500, in_stall, out_stall, wd)
    cycles, got = await run(dut, rng, 400, 0.0, 0.0, wd)
    assert cycles <= got + 1, f"{got} words took {cycles} cycles"
