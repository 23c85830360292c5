"""hce_csr error-log records of scrub reports and the error causes: an uncorrectable word
reported by the read-buffer scrubber, the descriptor-buffer scrubber or the engine (a RAS event
word with neither corr nor uncorr set) writes one no-job record each (the RAM's ECC status, RAM
id, word address, SQ index 0xFFFF, queue 0, tag the core of the engine word; DATA0 bit 15 set)
and is not counted; reports and a completion-writer record in one cycle give four records,
completion writer first, then read buffer, descriptor buffer, engine; ERR_CAUSE collects job,
RAM and overflow causes, and only enabled causes set INTR_RAW[16]; a report that finds the log
full waits in its holding register, a second one is dropped and counted."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from csr_tb import OKAY, CsrTb
from test_csr_errlog import pack_rec

ST_DESC_ECC, ST_DATA_ECC, ST_STACK_ECC, ST_CTX_ECC = 0x03, 0x05, 0x07, 0x08
RAM_RD_BUF, RAM_DESC_BUF, RAM_CTX, RAM_NODE_STACK = 0, 1, 2, 4
NO_JOB = 0xFFFF


def ras_word(ram, core, corr, uncorr, addr):
    return ram << 20 | core << 18 | corr << 17 | uncorr << 16 | addr


def no_job(status, ram, addr, tag=0):
    return {"status": status, "ram": ram, "queue": 0, "sq_idx": NO_JOB, "tag": tag, "addr": addr}


async def pop_all(tb):
    recs = []
    while True:
        st, _ = await tb.rd(0x400)
        if st & 0xFF == 0:
            return recs, st
        d0, _ = await tb.rd(0x404)
        d1, _ = await tb.rd(0x408)
        d2, _ = await tb.rd(0x40C)
        recs.append({"status": d0 & 0xFF, "ram": d0 >> 8 & 0xF, "queue": d0 >> 12 & 7,
                     "no_job": d0 >> 15 & 1, "tag": d1, "sq_idx": d2 & 0xFFFF,
                     "addr": d2 >> 16})
        assert await tb.wr(0x410, 0) == OKAY


def same(got, want):
    for k, v in want.items():
        assert got[k] == v, f"record field {k}: {got[k]:#x}, expected {v:#x} ({got})"
    assert got["no_job"] == int(want["sq_idx"] == NO_JOB), f"DATA0 bit 15 {got}"


async def pulse(dut, **sig):
    await FallingEdge(dut.clk_i)
    for name, value in sig.items():
        getattr(dut, name).value = value
    await FallingEdge(dut.clk_i)
    for name in sig:
        if name.endswith("valid_i"):
            getattr(dut, name).value = 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_csr_rasrec(dut):
    tb = CsrTb(dut)
    await tb.start()
    # one report of each source, one at a time
    await pulse(dut, rdbuf_scrub_valid_i=1, rdbuf_scrub_addr_i=0x0123)
    await pulse(dut, descbuf_scrub_valid_i=1, descbuf_scrub_addr_i=0x0044)
    await pulse(dut, ras_evt_valid_i=1, ras_evt_i=ras_word(RAM_CTX, 0, 0, 0, 0x0FC1))
    await pulse(dut, ras_evt_valid_i=1, ras_evt_i=ras_word(RAM_NODE_STACK, 3, 0, 0, 0x0017))
    await ClockCycles(dut.clk_i, 4)
    recs, _ = await pop_all(tb)
    want = [no_job(ST_DATA_ECC, RAM_RD_BUF, 0x0123), no_job(ST_DESC_ECC, RAM_DESC_BUF, 0x0044),
            no_job(ST_CTX_ECC, RAM_CTX, 0x0FC1), no_job(ST_STACK_ECC, RAM_NODE_STACK, 0x17, 3)]
    assert len(recs) == len(want), f"{len(recs)} records, expected {len(want)}"
    for got, exp in zip(recs, want):
        same(got, exp)
    for ram in (RAM_CTX, RAM_NODE_STACK):
        value, _ = await tb.rd(0x420 + 4 * ram)
        assert value == 0, f"a scrub report was counted in CORR_CNT{ram}: {value:#x}"
    cause, _ = await tb.rd(0x04C)
    assert cause == 0b010, f"ERR_CAUSE {cause:#x} after no-job records"
    raw, _ = await tb.rd(0x040)
    assert raw >> 16 & 1, "no-job record did not set INTR_RAW[16]"
    assert await tb.wr(0x04C, 0x7) == OKAY
    assert await tb.wr(0x040, 1 << 16) == OKAY
    # all four sources in one cycle
    job = {"status": 0x06, "queue": 5, "sq_idx": 0x0321, "tag": 0xCAFE_0001, "ram": 0xF,
           "addr": 0x0009}
    await FallingEdge(dut.clk_i)
    dut.err_rec_valid_i.value = 1
    dut.err_rec_i.value = pack_rec(job)
    dut.rdbuf_scrub_valid_i.value = 1
    dut.rdbuf_scrub_addr_i.value = 0x00AA
    dut.descbuf_scrub_valid_i.value = 1
    dut.descbuf_scrub_addr_i.value = 0x0010
    dut.ras_evt_valid_i.value = 1
    dut.ras_evt_i.value = ras_word(RAM_CTX, 1, 0, 0, 0x0002)
    await FallingEdge(dut.clk_i)
    for name in ("err_rec_valid_i", "rdbuf_scrub_valid_i", "descbuf_scrub_valid_i",
                 "ras_evt_valid_i"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk_i, 6)
    recs, _ = await pop_all(tb)
    want = [job, no_job(ST_DATA_ECC, RAM_RD_BUF, 0xAA), no_job(ST_DESC_ECC, RAM_DESC_BUF, 0x10),
            no_job(ST_CTX_ECC, RAM_CTX, 0x2, 1)]
    assert len(recs) == 4, f"{len(recs)} records from one cycle, expected 4"
    for got, exp in zip(recs, want):
        same(got, exp)
    cause, _ = await tb.rd(0x04C)
    assert cause == 0b011, f"ERR_CAUSE {cause:#x}, expected job and RAM"
    # a disabled cause sets ERR_CAUSE but not INTR_RAW[16]
    assert await tb.wr(0x04C, 0x7) == OKAY
    assert await tb.wr(0x040, 1 << 16) == OKAY
    assert await tb.wr(0x050, 0b101) == OKAY
    await pulse(dut, rdbuf_scrub_valid_i=1, rdbuf_scrub_addr_i=0x0001)
    await ClockCycles(dut.clk_i, 4)
    cause, _ = await tb.rd(0x04C)
    raw, _ = await tb.rd(0x040)
    assert cause == 0b010 and not raw >> 16 & 1, f"ERR_CAUSE {cause:#x}, INTR_RAW {raw:#x}"
    await pop_all(tb)
    assert await tb.wr(0x050, 0x7) == OKAY
    assert await tb.wr(0x04C, 0x7) == OKAY
    # a full log: the first report waits, the second is dropped
    fill = [{"status": 0x04, "queue": q % 8, "sq_idx": q, "tag": q, "ram": 0xF, "addr": 0}
            for q in range(16)]
    for rec in fill:
        await FallingEdge(dut.clk_i)
        dut.err_rec_valid_i.value = 1
        dut.err_rec_i.value = pack_rec(rec)
    await FallingEdge(dut.clk_i)
    dut.err_rec_valid_i.value = 0
    await pulse(dut, descbuf_scrub_valid_i=1, descbuf_scrub_addr_i=0x0008)
    await pulse(dut, descbuf_scrub_valid_i=1, descbuf_scrub_addr_i=0x000C)
    await ClockCycles(dut.clk_i, 4)
    st, _ = await tb.rd(0x400)
    assert st == 16 | 1 << 8 | 1 << 16, f"ERRLOG_STATUS {st:#x}: full, one dropped expected"
    cause, _ = await tb.rd(0x04C)
    assert cause == 0b101, f"ERR_CAUSE {cause:#x}, expected job and overflow"
    assert await tb.wr(0x410, 0x100) == OKAY  # pop one, clear overflow and count
    await ClockCycles(dut.clk_i, 3)
    recs, st = await pop_all(tb)
    assert st == 0, f"ERRLOG_STATUS {st:#x} after draining"
    assert len(recs) == 16, f"{len(recs)} records after one pop, expected 15 + the held one"
    for got, exp in zip(recs[:15], fill[1:]):
        same(got, exp)
    same(recs[15], no_job(ST_DESC_ECC, RAM_DESC_BUF, 0x0008))
