"""hce_sync_fifo (DEPTH 5): order and data, count_o and flags against an occupancy model,
random stalls on both sides, reset under traffic, full throughput without stalls."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tb_common import Watchdog, reset_main, start

DEPTH = 5
WIDTH = 8


async def run(dut, rng, count, in_stall, out_stall, expected, wd, stop_after=None):
    """Moves count words; returns the number of cycles and of words read."""
    sent = got = cycles = 0
    offered = False
    while got < count:
        await FallingEdge(dut.clk_i)
        wd.tick()
        cycles += 1
        if stop_after is not None and cycles > stop_after:
            dut.fifo_in_valid_i.value = 0
            dut.fifo_out_ready_i.value = 0
            return cycles, got
        if not offered and sent < count and rng.random() >= in_stall:
            word = rng.getrandbits(WIDTH)
            dut.fifo_in_valid_i.value = 1
            dut.fifo_in_data_i.value = word
            offered = True
        elif not offered:
            dut.fifo_in_valid_i.value = 0
        dut.fifo_out_ready_i.value = int(rng.random() >= out_stall)
        await ReadOnly()
        occ = len(expected)
        assert int(dut.fifo_count_o.value) == occ, f"count_o {int(dut.fifo_count_o.value)} != {occ}"
        assert int(dut.fifo_in_ready_o.value) == int(occ < DEPTH), "in_ready_o != not full"
        assert int(dut.fifo_out_valid_o.value) == int(occ > 0), "out_valid_o != not empty"
        if int(dut.fifo_out_valid_o.value) and int(dut.fifo_out_ready_i.value):
            word = int(dut.fifo_out_data_o.value)
            assert word == expected[0], f"read {word:#x}, expected {expected[0]:#x}"
            expected.pop(0)
            got += 1
        if offered and int(dut.fifo_in_ready_o.value):
            expected.append(int(dut.fifo_in_data_i.value))
            sent += 1
            offered = False
    await FallingEdge(dut.clk_i)
    dut.fifo_in_valid_i.value = 0
    dut.fifo_out_ready_i.value = 0
    return cycles, got


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_sync_fifo(dut):
    rng = random.Random(0xF1F0)
    await start(dut)
    wd = Watchdog(50000, "sync FIFO")
    expected = []
    for in_stall, out_stall in [(0.3, 0.3), (0.0, 0.7), (0.7, 0.0)]:
        await run(dut, rng, 500, in_stall, out_stall, expected, wd)
    assert not expected
    # Reset under traffic: the FIFO comes back empty.
    await run(dut, rng, 1000, 0.0, 0.6, expected, wd, stop_after=40)
    assert expected, "FIFO empty when the reset hit"
    await reset_main(dut)
    expected.clear()
    await run(dut, rng, 200, 0.3, 0.3, expected, wd)
    # Full throughput: one word per cycle after the first.
    cycles, got = await run(dut, rng, 400, 0.0, 0.0, expected, wd)
    assert cycles <= got + 2, f"{got} words took {cycles} cycles"
