"""hce_csr recomputation registers (CONFIG=dcv, doc/units/verify.rst, Registers): VERIFY_CTRL
[0] mode and [9:8] reserved core and VERIFY_TIMEOUT [23:0] appear on vfy_cfg_o after each write
(byte strobes honoured, other bits read 0); QREG_CTRL[2] is each queue's verify bit on qcfg_o,
independent of the other queues and of the queue's other CTRL fields. Reset values and the
access rules of every word in 0x4A0-0x4BC are in test_csr_rw's register map."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from csr_tb import NQ, OKAY, VERIFY, CsrTb, qcfg, qreg

VERIFY_CTRL, VERIFY_TIMEOUT = 0x4A0, 0x4A4


async def vfy_cfg(dut):
    await FallingEdge(dut.clk_i)
    await ReadOnly()
    v = int(dut.vfy_cfg_o.value)  # hce_vfy_cfg_t: mode [26], core [25:24], tmo [23:0]
    return {"mode": (v >> 26) & 1, "core": (v >> 24) & 3, "tmo": v & 0xFF_FFFF}


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_csr_verify(dut):
    assert VERIFY, "test_csr_verify needs the VERIFY build (CONFIG=dcv)"
    rng = random.Random(0xC5_0E21)
    tb = CsrTb(dut)
    await tb.start()
    assert await vfy_cfg(dut) == {"mode": 0, "core": 0, "tmo": 0x1_0000}, "reset stamp"
    want = {"mode": 0, "core": 0, "tmo": 0x1_0000}
    for _ in range(40):
        value, strb = rng.getrandbits(32), rng.choice([0xF, 0x1, 0x2, 0x3, 0x4, 0xC])
        mask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
        if rng.random() < 0.5:
            assert await tb.wr(VERIFY_CTRL, value, strb) == OKAY
            if mask & 0x1:
                want["mode"] = value & 1
            if mask & 0x300:
                want["core"] = (value >> 8) & 3
        else:
            assert await tb.wr(VERIFY_TIMEOUT, value, strb) == OKAY
            want["tmo"] = (want["tmo"] & ~mask | value & mask) & 0xFF_FFFF
        assert await vfy_cfg(dut) == want, f"vfy_cfg_o after a write of {value:#x}/{strb:#x}"
        ctrl = await tb.rd(VERIFY_CTRL)
        tmo = await tb.rd(VERIFY_TIMEOUT)
        assert ctrl == (want["core"] << 8 | want["mode"], OKAY), f"VERIFY_CTRL read {ctrl}"
        assert tmo == (want["tmo"], OKAY), f"VERIFY_TIMEOUT read {tmo}"
    # Queue policies: each queue's bit alone, then all, beside random weights and policies.
    pols = [0] * NQ
    for step in range(3 * NQ):
        q = rng.randrange(NQ)
        pols[q] = rng.randrange(2)
        ctrl = 1 | rng.randrange(2) << 1 | pols[q] << 2 | rng.getrandbits(8) << 8
        assert await tb.wr(qreg(q, 0x24), ctrl) == OKAY
        await FallingEdge(dut.clk_i)
        for qq in range(NQ):
            assert qcfg(dut, qq)["verify"] == pols[qq], f"queue {qq} verify bit (step {step})"
        got = await tb.rd(qreg(q, 0x24))
        assert got == (ctrl & 0xFF07, OKAY), f"queue {q} CTRL read {got}"
