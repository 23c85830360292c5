"""hce_csr RAS registers: corrected and uncorrectable events from the read buffer, the
descriptor buffer and the RAS event FIFO count into CORR_CNT[ram] ([15:0] corrected,
[31:16] uncorrectable), two sources of one RAM in one cycle count two, a write clears, the
count saturates at 0xFFFF; INJECT/INJECT_BITS drive inj_o of the selected RAM id only, arm
clears when that RAM reports inj_fired_i (another RAM's fired does not); writes of INJECT,
INJECT_BITS and SCRUB_CTRL go to the engine copy as well, a read of INJECT is local for a
bus-domain target and forwarded for an engine target; SCRUB_CTRL drives scrub_o."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from csr_tb import NUM_RAM_IDS, OKAY, CsrTb

RAM_RD_BUF, RAM_DESC_BUF = 0, 1


def evt(corr, uncorr, addr=0):
    return corr << 17 | uncorr << 16 | addr


def ras_evt(ram, core, corr, uncorr):
    return ram << 20 | core << 18 | evt(corr, uncorr, 0x55)


def inj_field(word, r):
    v = (word >> (18 * r)) & ((1 << 18) - 1)
    return {"arm": v >> 17 & 1, "dbl": v >> 16 & 1, "bit_a": v >> 8 & 0xFF, "bit_b": v & 0xFF}


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_csr_ras(dut):
    rng = random.Random(0xC5_0005)
    tb = CsrTb(dut)
    await tb.start()
    corr = [0] * NUM_RAM_IDS
    unc = [0] * NUM_RAM_IDS
    for _ in range(300):
        await FallingEdge(dut.clk_i)
        a = (rng.random() < 0.3, rng.random() < 0.1)
        b = (rng.random() < 0.3, rng.random() < 0.1)
        dut.rdbuf_evt_i.value = evt(*map(int, a), rng.getrandbits(16))
        dut.descbuf_evt_i.value = evt(*map(int, b), rng.getrandbits(16))
        corr[RAM_RD_BUF] += a[0]
        unc[RAM_RD_BUF] += a[1]
        corr[RAM_DESC_BUF] += b[0]
        unc[RAM_DESC_BUF] += b[1]
        if rng.random() < 0.5:
            ram = rng.randrange(NUM_RAM_IDS)
            c, u = rng.random() < 0.6, rng.random() < 0.3
            dut.ras_evt_valid_i.value = 1
            dut.ras_evt_i.value = ras_evt(ram, rng.randrange(4), int(c), int(u))
            corr[ram] += c
            unc[ram] += u
            await ReadOnly()
            assert int(dut.ras_evt_ready_o.value) == 1, "ras_evt_ready_o low"
        else:
            dut.ras_evt_valid_i.value = 0
    await FallingEdge(dut.clk_i)
    dut.rdbuf_evt_i.value = 0
    dut.descbuf_evt_i.value = 0
    dut.ras_evt_valid_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    for r in range(NUM_RAM_IDS):
        value, resp = await tb.rd(0x420 + 4 * r)
        assert resp == OKAY
        assert value == corr[r] | unc[r] << 16, \
            f"CORR_CNT{r} {value:#x}, expected corr {corr[r]} uncorr {unc[r]}"
        assert await tb.wr(0x420 + 4 * r, 0) == OKAY
        value, _ = await tb.rd(0x420 + 4 * r)
        assert value == 0, f"CORR_CNT{r} not cleared"
    # saturation: the descriptor buffer reports a corrected error every cycle
    await FallingEdge(dut.clk_i)
    dut.descbuf_evt_i.value = evt(1, 1)
    await ClockCycles(dut.clk_i, 65540)
    await FallingEdge(dut.clk_i)
    dut.descbuf_evt_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    value, _ = await tb.rd(0x420 + 4 * RAM_DESC_BUF)
    assert value == 0xFFFF_FFFF, f"counter did not saturate: {value:#x}"
    # injection
    for _ in range(12):
        ram = rng.randrange(NUM_RAM_IDS)
        core = rng.randrange(4)
        dbl = rng.randrange(2)
        bits = rng.getrandbits(16)
        assert await tb.wr(0x464, bits) == OKAY
        assert await tb.wr(0x460, ram | dbl << 4 | 1 << 5 | core << 8) == OKAY
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        word = int(dut.inj_o.value)
        for r in range(NUM_RAM_IDS):
            f = inj_field(word, r)
            assert f["arm"] == int(r == ram), f"inj_o[{r}].arm {f['arm']} (target {ram})"
            assert (f["dbl"], f["bit_a"], f["bit_b"]) == (dbl, bits & 0xFF, bits >> 8)
        n = len(tb.engine.log)
        value, _ = await tb.rd(0x460)
        want = ram | dbl << 4 | 1 << 5 | core << 8
        assert value == want, f"INJECT {value:#x}, expected {want:#x}"
        eng = ram not in (RAM_RD_BUF, RAM_DESC_BUF)
        assert (len(tb.engine.log) > n) == eng, f"INJECT read forwarded: {not eng} expected"
        assert tb.engine.regs[0x460] == want and tb.engine.regs[0x464] == bits, "engine copy"
        if eng:
            continue  # the engine copy's arm is cleared by the engine-domain target
        other = (ram + 1) % NUM_RAM_IDS
        await FallingEdge(dut.clk_i)
        dut.inj_fired_i.value = 1 << other
        await FallingEdge(dut.clk_i)
        dut.inj_fired_i.value = 0
        value, _ = await tb.rd(0x460)
        assert value >> 5 & 1, "arm cleared by another RAM's fired"
        await FallingEdge(dut.clk_i)
        dut.inj_fired_i.value = 1 << ram
        await FallingEdge(dut.clk_i)
        dut.inj_fired_i.value = 0
        value, _ = await tb.rd(0x460)
        assert value == (ram | dbl << 4 | core << 8), f"INJECT {value:#x} after fired"
        await ReadOnly()
        assert all(inj_field(int(dut.inj_o.value), r)["arm"] == 0 for r in range(NUM_RAM_IDS))
    for _ in range(4):
        value = rng.getrandbits(32)
        assert await tb.wr(0x468, value) == OKAY
        await ReadOnly()
        assert int(dut.scrub_o.value) == (value & 1) << 16 | value >> 16, "scrub_o"
        assert tb.engine.regs[0x468] == value & 0xFFFF_0001, "engine copy of SCRUB_CTRL"
