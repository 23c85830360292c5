"""hce_csr access types: random values with random byte strobes into every RW register read
back through the implemented-bit mask (other bytes unchanged); QREG_SIZE saturates to 2..12;
writes to RO registers answer SLVERR and change nothing; write-only registers answer OKAY and
read zero; writes to unmapped offsets answer SLVERR; INTR_RAW is write-1-to-clear."""

import random

import cocotb

from csr_tb import OKAY, SLVERR, CsrTb, register_map, unmapped_offsets


def strobe_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_csr_rw(dut):
    rng = random.Random(0xC5_0001)
    tb = CsrTb(dut)
    await tb.start()
    regs = register_map()
    model = {off: reset for _, off, _, _, reset in regs}
    for rnd in range(3):
        for name, off, access, mask, reset in regs:
            value = rng.getrandbits(32)
            strb = rng.choice([0xF, 0xF, rng.randrange(1, 16)])
            if name.startswith("KEY_") or name.endswith("_CMD") or name in ("ERRLOG_POP",
                                                                             "LOCK"):
                continue  # side effects, covered by their own tests
            if name in ("CTRL",) or name.endswith("_CTRL") and name.startswith("Q"):
                value &= ~0x1  # keep the engine and queues disabled
            if name == "INJECT":
                value &= ~0x20  # no arm here
            resp = await tb.wr(off, value, strb)
            if access in ("RO",):
                assert resp == SLVERR, f"{name}: write to RO answered {resp}"
            else:
                assert resp == OKAY, f"{name}: write answered {resp}"
            sm = strobe_mask(strb)
            if access == "RW":
                model[off] = (model[off] & ~(mask & sm)) | (value & mask & sm)
            elif access == "SIZE":
                old = model[off]
                new = (old & ~sm) | (value & sm)
                sq = min(max(new & 0xF, 2), 12)
                cq = min(max((new >> 8) & 0xF, 2), 12)
                model[off] = sq | cq << 8
            elif access == "RW1C":
                model[off] &= ~(value & sm)
            elif access == "WC":
                model[off] = 0
            got, resp = await tb.rd(off)
            assert resp == OKAY, f"{name}: read answered {resp}"
            dynamic = name.startswith("Q") and name.endswith("_STATUS")  # idle follows the tail
            if model[off] is not None and not dynamic:
                want = 0 if access == "WO" else model[off]
                assert got == want, f"{name} round {rnd}: read {got:#x}, expected {want:#x}" \
                    f" after writing {value:#x} strobes {strb:#x}"
    for off in rng.sample(unmapped_offsets(), 40):
        resp = await tb.wr(off, rng.getrandbits(32))
        assert resp == SLVERR, f"unmapped {off:#x}: write answered {resp}"
