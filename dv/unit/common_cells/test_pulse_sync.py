"""hce_pulse_sync (clk_i 500 MHz to clk2_i 400 MHz): every source pulse, spaced at the
specified minimum or more, gives exactly one one-cycle destination pulse within the latency
bound."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from tb_common import CLK2_PS, CLK_PS, start

MIN_GAP_SRC = 2 + -(-2 * CLK2_PS // CLK_PS)  # 2 dst periods + 2 src periods, in src cycles


async def monitor(dut, times):
    prev = 0
    while True:
        await RisingEdge(dut.clk2_i)
        await ReadOnly()
        now = int(dut.ps_dst_pulse_o.value)
        assert not (now and prev), "destination pulse longer than one cycle"
        if now:
            times.append(get_sim_time("ps"))
        prev = now


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_pulse_sync(dut):
    rng = random.Random(0x9015)
    await start(dut)
    dst_times = []
    cocotb.start_soon(monitor(dut, dst_times))
    src_times = []
    for _ in range(300):
        for _ in range(MIN_GAP_SRC - 1 + rng.randrange(4)):
            await FallingEdge(dut.clk_i)
            dut.ps_src_pulse_i.value = 0
        await FallingEdge(dut.clk_i)
        dut.ps_src_pulse_i.value = 1
        src_times.append(get_sim_time("ps") + CLK_PS // 2)  # sampled at the next rising edge
    await FallingEdge(dut.clk_i)
    dut.ps_src_pulse_i.value = 0
    for _ in range(10):
        await RisingEdge(dut.clk2_i)
    assert len(dst_times) == len(src_times), f"{len(dst_times)} pulses for {len(src_times)}"
    for s, d in zip(src_times, dst_times):
        assert 0 < d - s <= 4 * CLK2_PS + CLK_PS, f"pulse latency {d - s} ps"
