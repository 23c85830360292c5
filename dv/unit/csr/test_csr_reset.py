"""hce_csr reset values: every local register reads its specified reset value with OKAY
(write-only registers read zero, CFG0..CFG3 give the build parameters); every unmapped offset
below the engine window reads zero with SLVERR."""

import cocotb

from csr_tb import OKAY, SLVERR, CsrTb, register_map, unmapped_offsets


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_csr_reset(dut):
    tb = CsrTb(dut)
    await tb.start()
    for name, off, access, _, reset in register_map():
        value, resp = await tb.rd(off)
        assert resp == OKAY, f"{name} ({off:#x}): read response {resp}"
        if reset is not None:
            assert value == reset, f"{name} ({off:#x}): reset {value:#x}, expected {reset:#x}"
    for off in unmapped_offsets():
        value, resp = await tb.rd(off)
        assert resp == SLVERR, f"unmapped {off:#x}: read response {resp}"
        assert value == 0, f"unmapped {off:#x}: read data {value:#x}"
