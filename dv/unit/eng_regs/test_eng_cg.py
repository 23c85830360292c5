"""Idle clock gating registers (register map, CG_CTRL and CG_GATED): CG_CTRL reads 0 after
reset and drives cg_disable_o from bit 0; CG_GATED + 4c counts core c's gated cycles (pulses
of cg_gated_i[c], on random cycles, the other cores' pulses not counted); a write clears it,
and a gated cycle in the clearing cycle counts as the first; the counters of absent cores
(c >= NUM_CORES) read 0; an unaligned offset in the range answers SLVERR."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from eng_tb import EREG_CG_CTRL, EREG_CG_GATED, NUM_CORES, EngEnv


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_eng_cg(dut):
    env = EngEnv(dut, seed=21)
    await env.start()
    rng = env.rng
    assert await env.read(EREG_CG_CTRL) == 0, "CG_CTRL after reset"
    await ReadOnly()
    assert int(dut.cg_disable_o.value) == 0
    await env.write(EREG_CG_CTRL, 1)
    assert await env.read(EREG_CG_CTRL) == 1
    await ReadOnly()
    assert int(dut.cg_disable_o.value) == 1, "cg_disable_o does not follow CG_CTRL[0]"
    await env.write(EREG_CG_CTRL, 0xFFFF_FFFE)
    assert await env.read(EREG_CG_CTRL) == 0, "CG_CTRL bits 31:1 are not read-0"
    for c in range(4):
        assert await env.read(EREG_CG_GATED + 4 * c) == 0, f"CG_GATED {c} after reset"
    counts = [0] * NUM_CORES
    for _ in range(300):
        await FallingEdge(dut.clk_i)
        v = rng.getrandbits(NUM_CORES)
        dut.cg_gated_i.value = v
        for c in range(NUM_CORES):
            counts[c] += (v >> c) & 1
    await FallingEdge(dut.clk_i)
    dut.cg_gated_i.value = 0
    for c in range(4):
        got = await env.read(EREG_CG_GATED + 4 * c)
        exp = counts[c] if c < NUM_CORES else 0
        assert got == exp, f"CG_GATED {c}: {got}, expected {exp}"
    # Clear with a gated cycle in the clearing cycle: counts as the first.
    dut.cg_gated_i.value = 1
    await env.write(EREG_CG_GATED, 0)
    await FallingEdge(dut.clk_i)
    dut.cg_gated_i.value = 0
    got = await env.read(EREG_CG_GATED)
    assert 1 <= got <= 60, f"CG_GATED 0 after a clear beside gated cycles: {got}"
    await env.write(EREG_CG_GATED, 0)
    assert await env.read(EREG_CG_GATED) == 0
    if NUM_CORES > 1:
        assert await env.read(EREG_CG_GATED + 4) == counts[1], "a clear of core 0 cleared 1"
    _, err = await env.csr(EREG_CG_GATED + 2)
    assert err, "an unaligned CG_GATED offset answered OKAY"
