"""Recompute fault registers (CONFIG=dcv, doc/units/verify.rst, Registers): VFY_FAULT_CNT + 4c
counts the channels' fault reports (vfy_fault_valid_i) whose primary core is c, several
channels in one cycle each counted; VFY_FAULT_LAST holds the last report's lanes (primary core
[1:0], lane [2], copy core [5:4], lane [6]; the highest channel of a cycle with several) and bit
31 once any report came; a write clears a counter (written with no report in flight here); the
counters of absent cores and the words 0x74..0x7C and unaligned offsets answer SLVERR as
unmapped offsets do. Reports are driven on random cycles with random lanes."""

import cocotb
from cocotb.triggers import FallingEdge

from eng_tb import NUM_CORES, EngEnv

EREG_VFY_FAULT_CNT, EREG_VFY_FAULT_LAST = 0x60, 0x70
FAULT_W = 22  # hce_vfy_fault_t: prm_core[21:20] prm_lane[19] cpy_core[18:17] cpy_lane[16]
#               detail[15:0]


def fault_word(pc, pl, cc, cl, detail):
    return (pc << 20) | (pl << 19) | (cc << 17) | (cl << 16) | detail


async def drive(env, cycles, counts, last):
    dut = env.dut
    rng = env.rng
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
        valid, word, cyc_last = 0, 0, None
        for k in range(NUM_CORES):
            if rng.random() < 0.15:
                pc = rng.randrange(NUM_CORES)
                cc = rng.choice([c for c in range(NUM_CORES) if c != pc])
                pl, cl = rng.randrange(2), rng.randrange(2)
                valid |= 1 << k
                word |= fault_word(pc, pl, cc, cl, rng.getrandbits(16)) << (FAULT_W * k)
                counts[pc] += 1
                cyc_last = (pc, pl, cc, cl)
        dut.vfy_fault_valid_i.value = valid
        dut.vfy_fault_i.value = word
        if cyc_last is not None:
            last[0] = cyc_last
    await FallingEdge(dut.clk_i)
    dut.vfy_fault_valid_i.value = 0


def last_value(last):
    if last[0] is None:
        return 0
    pc, pl, cc, cl = last[0]
    return (1 << 31) | (cl << 6) | (cc << 4) | (pl << 2) | pc


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_eng_vfy_fault(dut):
    env = EngEnv(dut, seed=31)
    await env.start()
    counts = [0] * NUM_CORES
    last = [None]
    for c in range(NUM_CORES):
        assert await env.read(EREG_VFY_FAULT_CNT + 4 * c) == 0, f"VFY_FAULT_CNT {c} after reset"
    assert await env.read(EREG_VFY_FAULT_LAST) == 0, "VFY_FAULT_LAST after reset"
    for rnd in range(6):
        await drive(env, 200, counts, last)
        for c in range(NUM_CORES):
            got = await env.read(EREG_VFY_FAULT_CNT + 4 * c)
            assert got == counts[c], f"round {rnd}: VFY_FAULT_CNT {c} = {got}, {counts[c]} expected"
        got = await env.read(EREG_VFY_FAULT_LAST)
        assert got == last_value(last), \
            f"round {rnd}: VFY_FAULT_LAST 0x{got:08x}, 0x{last_value(last):08x} expected"
        c = rnd % NUM_CORES
        await env.write(EREG_VFY_FAULT_CNT + 4 * c, 0)
        counts[c] = 0
        assert await env.read(EREG_VFY_FAULT_CNT + 4 * c) == 0, f"VFY_FAULT_CNT {c} not cleared"
    for off in [0x74, 0x78, 0x7C, 0x62] + [EREG_VFY_FAULT_CNT + 4 * c
                                           for c in range(NUM_CORES, 4)]:
        _, err = await env.csr(off)
        assert err, f"offset 0x{off:02x} answered without SLVERR"
    dut._log.info("fault reports per core %s", counts)
