"""hce_credit_cnt (MAX 5, INIT 3): reset value, count and avail_o against a model under random
legal take/give, both together, and the bounds 0 and MAX reached."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tb_common import reset_main, start

MAX = 5
INIT = 3


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_credit_cnt(dut):
    rng = random.Random(0xC4ED)
    await start(dut)
    count = INIT
    seen = set()
    for i in range(4000):
        if i == 2000:
            await FallingEdge(dut.clk_i)
            dut.cr_take_i.value = 0
            dut.cr_give_i.value = 0
            await reset_main(dut)
            count = INIT
        await FallingEdge(dut.clk_i)
        # Bias towards one bound then the other so that both are reached.
        p_take = 0.7 if (i // 200) % 2 else 0.3
        take = int(count > 0 and rng.random() < p_take)
        give = int((count < MAX or take) and rng.random() < 1.0 - p_take)
        dut.cr_take_i.value = take
        dut.cr_give_i.value = give
        await ReadOnly()
        assert int(dut.cr_count_o.value) == count, f"count_o {int(dut.cr_count_o.value)} != {count}"
        assert int(dut.cr_avail_o.value) == int(count > 0), "avail_o != count > 0"
        seen.add(count)
        count += give - take
    await FallingEdge(dut.clk_i)
    dut.cr_take_i.value = 0
    dut.cr_give_i.value = 0
    assert seen == set(range(MAX + 1)), f"counts reached {sorted(seen)}"
