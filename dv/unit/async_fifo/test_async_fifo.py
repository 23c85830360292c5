"""Unit test of hce_async_fifo.

Per clock ratio: random stalls on both sides with an order and data scoreboard, both resets
asserted asynchronously under traffic, clean operation after the reset, and the full-rate
check (no stalls: one word per cycle of the slower clock on average). A cycle watchdog fails
the test if the traffic stops.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

WIDTH = int(os.environ.get("FIFO_WIDTH", "16"))
DEPTH = int(os.environ.get("FIFO_DEPTH", "8"))
MASK = (1 << WIDTH) - 1

# (write period, read period) in ps: 500/400 MHz, 400/500 MHz, 1:3, 3:1, 1:1.
RATIOS = [(2000, 2500), (2500, 2000), (1000, 3000), (3000, 1000), (2000, 2000)]


class Scoreboard:
    """Expected words in write order; every read must match the oldest one."""

    def __init__(self, log):
        self.log = log
        self.expected = []
        self.received = 0

    def push(self, word):
        self.expected.append(word)

    def pop(self, word):
        assert self.expected, f"read {word:#x} with nothing written"
        exp = self.expected.pop(0)
        assert word == exp, f"read {word:#x}, expected {exp:#x} (word {self.received})"
        self.received += 1

    def clear(self):
        self.expected.clear()


async def writer(dut, words, stall, rng, sb):
    """Offers words at the write clock's falling edge; holds each offer until taken."""
    idx = 0
    offered = False
    while idx < len(words):
        await FallingEdge(dut.wr_clk_i)
        if not offered:
            if rng.random() >= stall:
                dut.wr_valid_i.value = 1
                dut.wr_data_i.value = words[idx]
                offered = True
            else:
                dut.wr_valid_i.value = 0
                dut.wr_data_i.value = rng.getrandbits(WIDTH)
        await ReadOnly()
        if offered and int(dut.wr_ready_o.value):
            sb.push(words[idx])
            idx += 1
            offered = False
    await FallingEdge(dut.wr_clk_i)
    dut.wr_valid_i.value = 0


async def reader(dut, count, stall, rng, sb, stats):
    """Takes words at the read clock's falling edge with random stalls."""
    got = 0
    while got < count:
        await FallingEdge(dut.rd_clk_i)
        dut.rd_ready_i.value = 1 if rng.random() >= stall else 0
        await ReadOnly()
        if int(dut.rd_ready_i.value) and int(dut.rd_valid_o.value):
            sb.pop(int(dut.rd_data_o.value))
            got += 1
            stats["times"].append(cocotb.utils.get_sim_time("ps"))


async def watchdog(dut, sb, limit):
    """Fails when no word has been read for limit read cycles while words are expected."""
    idle = 0
    last = sb.received
    while True:
        await RisingEdge(dut.rd_clk_i)
        if sb.received != last or not sb.expected:
            idle = 0
            last = sb.received
        else:
            idle += 1
            assert idle < limit, f"watchdog: no read for {limit} read cycles"


async def reset_both(dut, wr_period, rd_period):
    """Asserts both resets asynchronously and releases each at its own clock's falling edge."""
    dut.wr_rst_ni.value = 0
    dut.rd_rst_ni.value = 0
    dut.wr_valid_i.value = 0
    dut.rd_ready_i.value = 0
    await Timer(5 * max(wr_period, rd_period), unit="ps")
    await FallingEdge(dut.wr_clk_i)
    dut.wr_rst_ni.value = 1
    await FallingEdge(dut.rd_clk_i)
    dut.rd_rst_ni.value = 1
    for _ in range(3):
        await RisingEdge(dut.rd_clk_i)
        await RisingEdge(dut.wr_clk_i)


async def traffic(dut, rng, sb, count, wr_stall, rd_stall):
    stats = {"times": []}
    words = [rng.getrandbits(WIDTH) for _ in range(count)]
    wr = cocotb.start_soon(writer(dut, words, wr_stall, rng, sb))
    rd = cocotb.start_soon(reader(dut, count, rd_stall, rng, sb, stats))
    await wr
    await rd
    return stats


@cocotb.test(timeout_time=20, timeout_unit="ms")
@cocotb.parametrize(ratio=RATIOS)
async def test_async_fifo(dut, ratio):
    wr_period, rd_period = ratio
    rng = random.Random(0x5EED0000 + wr_period * 7 + rd_period)
    sb = Scoreboard(dut._log)
    dut.wr_rst_ni.value = 0
    dut.rd_rst_ni.value = 0
    cocotb.start_soon(Clock(dut.wr_clk_i, wr_period, unit="ps").start())
    # Read clock started with an odd phase offset so that edges do not line up.
    await Timer(rng.randrange(1, 997), unit="ps")
    cocotb.start_soon(Clock(dut.rd_clk_i, rd_period, unit="ps").start())
    await reset_both(dut, wr_period, rd_period)
    wd = cocotb.start_soon(watchdog(dut, sb, 200))

    # Random stalls on both sides.
    for wr_stall, rd_stall in [(0.3, 0.3), (0.0, 0.6), (0.6, 0.0), (0.8, 0.8)]:
        await traffic(dut, rng, sb, 300, wr_stall, rd_stall)
    assert not sb.expected, "words left in the scoreboard"

    # Reset under traffic: both resets asserted asynchronously at a random point.
    wd.cancel()
    words = [rng.getrandbits(WIDTH) for _ in range(10000)]
    stats = {"times": []}
    wr = cocotb.start_soon(writer(dut, words, 0.2, rng, sb))
    rd = cocotb.start_soon(reader(dut, 10000, 0.5, rng, sb, stats))
    await Timer(rng.randrange(100, 200) * max(wr_period, rd_period) + 333, unit="ps")
    assert sb.received > 0, "no traffic before the reset"
    assert sb.expected, "FIFO not occupied when reset hit"
    wr.cancel()
    rd.cancel()
    await reset_both(dut, wr_period, rd_period)
    sb.clear()
    await ReadOnly()
    assert int(dut.rd_valid_o.value) == 0, "rd_valid_o high after reset"
    assert int(dut.wr_ready_o.value) == 1, "wr_ready_o low after reset"

    # Clean operation after the reset.
    wd = cocotb.start_soon(watchdog(dut, sb, 200))
    await traffic(dut, rng, sb, 300, 0.3, 0.3)
    assert not sb.expected, "words left in the scoreboard after the reset"

    # Full rate: no stalls; count the words read over a window of slower-clock cycles.
    slow = max(wr_period, rd_period)
    count = 600
    stats = await traffic(dut, rng, sb, count, 0.0, 0.0)
    times = stats["times"][100:500]
    window_cycles = (times[-1] - times[0]) / slow
    words = len(times) - 1
    dut._log.info(f"ratio {wr_period}/{rd_period} ps: {words} words in {window_cycles:.1f} "
                  f"slow cycles")
    assert words >= window_cycles - 1.0, (
        f"throughput {words} words in {window_cycles:.1f} slower-clock cycles")
    wd.cancel()
