"""hce_rst_sync (two inputs) and hce_sync_2ff (reset value 4'b1010): the synchronized reset
goes low at once when either input goes low, between clock edges, and high on the second rising
edge after the last input is released; the synchronizer shows its reset value in reset and
follows its input two destination edges later."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from tb_common import CLK_PS, start


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rst_sync(dut):
    rng = random.Random(0x7E57)
    dut.rs_arst_ni.value = 0
    dut.s2_d_i.value = 0
    await start(dut)
    for trial in range(40):
        # Release both inputs; the output rises on the second rising edge.
        await FallingEdge(dut.clk_i)
        dut.rs_arst_ni.value = 0b11
        await ReadOnly()
        assert int(dut.rs_rst_no.value) == 0, "released before any edge"
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.rs_rst_no.value) == 0, "released after one edge"
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.rs_rst_no.value) == 1, "not released after two edges"
        for _ in range(rng.randrange(1, 6)):
            await RisingEdge(dut.clk_i)
        # Assert one input at a point between edges: the output falls at once.
        await Timer(rng.randrange(1, CLK_PS // 2), unit="ps")
        dut.rs_arst_ni.value = 0b01 if trial % 2 else 0b10
        await Timer(1, unit="ps")
        assert int(dut.rs_rst_no.value) == 0, "reset assertion not immediate"

    # hce_sync_2ff: reset value in reset, then a two-edge delay.
    dut.rst2_ni.value = 0
    await Timer(1, unit="ps")
    assert int(dut.s2_q_o.value) == 0b1010, "sync_2ff reset value"
    await FallingEdge(dut.clk2_i)
    dut.rst2_ni.value = 1
    history = []
    for _ in range(200):
        await FallingEdge(dut.clk2_i)
        value = rng.getrandbits(4)
        dut.s2_d_i.value = value
        history.append(value)
        await ReadOnly()
        if len(history) >= 3:
            assert int(dut.s2_q_o.value) == history[-3], "sync_2ff delay is not two edges"
