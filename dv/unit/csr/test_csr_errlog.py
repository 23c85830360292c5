"""hce_csr error log: records pushed by the completion writer read back in order through
ERRLOG_DATA0..2 with the entry count in ERRLOG_STATUS; a write to ERRLOG_POP removes the head;
the 17th record finds the log full, is dropped, sets the overflow flag and counts one dropped
record (the 16 kept records are intact); POP with bit 8 clears the flag and the count; an empty
log reads zero; err_rec_ready_o is high."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from csr_tb import OKAY, CsrTb

# hce_err_rec_t from the most significant field: status 8, queue 3, sq_idx 16, tag 32, ram 4,
# addr 16.


def pack_rec(r):
    return (r["status"] << 71) | (r["queue"] << 68) | (r["sq_idx"] << 52) | (r["tag"] << 20) | \
        (r["ram"] << 16) | r["addr"]


async def push(dut, rec):
    await FallingEdge(dut.clk_i)
    dut.err_rec_valid_i.value = 1
    dut.err_rec_i.value = pack_rec(rec)
    await ReadOnly()
    assert int(dut.err_rec_ready_o.value) == 1, "err_rec_ready_o low"
    await FallingEdge(dut.clk_i)
    dut.err_rec_valid_i.value = 0


async def check_head(tb, rec):
    d0, _ = await tb.rd(0x404)
    d1, _ = await tb.rd(0x408)
    d2, _ = await tb.rd(0x40C)
    want0 = rec["status"] | rec["ram"] << 8 | rec["queue"] << 12
    assert d0 == want0, f"DATA0 {d0:#x}, expected {want0:#x}"
    assert d1 == rec["tag"], f"DATA1 {d1:#x}, expected {rec['tag']:#x}"
    want2 = rec["sq_idx"] | rec["addr"] << 16
    assert d2 == want2, f"DATA2 {d2:#x}, expected {want2:#x}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_csr_errlog(dut):
    rng = random.Random(0xC5_0004)
    tb = CsrTb(dut)
    await tb.start()
    recs = [{"status": rng.randrange(1, 17), "queue": rng.randrange(8),
             "sq_idx": rng.getrandbits(12), "tag": rng.getrandbits(32), "ram": rng.randrange(6),
             "addr": rng.getrandbits(16)} for _ in range(17)]
    for rec in recs[:5]:
        await push(dut, rec)
    status, _ = await tb.rd(0x400)
    assert status == 5, f"ERRLOG_STATUS {status:#x}"
    for i, rec in enumerate(recs[:5]):
        await check_head(tb, rec)
        assert await tb.wr(0x410, 0) == OKAY
        status, _ = await tb.rd(0x400)
        assert status == 4 - i, f"ERRLOG_STATUS {status:#x} after pop {i}"
    for off in (0x404, 0x408, 0x40C):
        value, _ = await tb.rd(off)
        assert value == 0, "empty log does not read zero"
    assert await tb.wr(0x410, 0) == OKAY  # pop of an empty log
    for rec in recs:
        await push(dut, rec)
    status, _ = await tb.rd(0x400)
    assert status == 16 | 1 << 8 | 1 << 16, f"ERRLOG_STATUS {status:#x} with overflow"
    for i, rec in enumerate(recs[:16]):
        await check_head(tb, rec)
        assert await tb.wr(0x410, 0x100 if i == 3 else 0) == OKAY
        status, _ = await tb.rd(0x400)
        ovf = 0 if i >= 3 else 1 << 8 | 1 << 16
        assert status == (15 - i) | ovf, f"ERRLOG_STATUS {status:#x} after pop {i}"
