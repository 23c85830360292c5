"""hce_qm prefetch: (1) one doorbell of four descriptors gives one burst of four (two at 64-bit
AXI, 16-beat limit), AR valid 1 cycle after the new tail and the first job 2 cycles after
the last beat of its descriptor (the buffer bypass); (2) a run across the ring end gives one
burst per contiguous part; (3) a run across a 4 KiB page gives one burst per page; (4) random
traffic on all queues: at most four descriptors per queue in flight or buffered (AR descriptors
minus launch grants), every AR asks for the next SQ entries up to the tail, never past the ring
end or a page, and both launch paths (buffer bypass and buffer read) are used."""

import cocotb

from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs


async def directed(tb, q, sq_base, sq_log2, skip, count, want):
    """Completes skip entries, then submits count at once; checks the bursts (index, n)."""
    tb.configure(q, enable=1, sq_base=sq_base, sq_log2=sq_log2, sq_tail=0)
    await tb.run(3)
    qq = tb.queues[q]
    if skip:
        tb.submit(q, valid_descs(tb, skip))
        await tb.run_until(lambda: qq.done == len(qq.subs), 5000, "skip entries")
    start = len(tb.ar_log)
    tb.submit(q, valid_descs(tb, count))
    await tb.run_until(lambda: qq.done == len(qq.subs), 5000, "directed entries")
    got = [(idx, n) for (_, qa, idx, n) in tb.ar_log[start:] if qa == q]
    assert got == want, f"queue {q}: bursts {got}, expected {want}"


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_qm_prefetch(dut):
    tb = QmTb(dut, 0xB0_0003, **PARAMS)
    tb.check_prefetch = True
    tb.p_ar_ready = 1.0
    await tb.start()
    per_burst = min(4, 16 // tb.beats)
    four = [(0, 4)] if per_burst == 4 else [(0, 2), (2, 2)]
    tb.p_job_ready = 1.0
    await directed(tb, 0, 0x10000, 4, 0, 4, four)
    t_bell = tb.doorbell_log[-1][0]
    t_ar = tb.ar_log[-len(four)][0]
    dut._log.info("new SQ tail to AR valid: %d cycles", t_ar - t_bell)
    assert t_ar - t_bell == 1, f"doorbell to AR {t_ar - t_bell} cycles"
    t_last = tb.r_beat_log[-4 * tb.beats + tb.beats - 1]
    t_job = tb.queues[0].outputs[0][0]
    dut._log.info("last descriptor R beat to job_o valid: %d cycles", t_job - t_last)
    assert t_job - t_last == 2, f"last beat to job {t_job - t_last} cycles"
    tb.p_job_ready = 0.7
    # ring of 8: entries 6, 7, 0, 1
    tb.queues[0].fetch_idx = 0
    tb.configure(0, enable=0)
    await tb.run(5)
    tb.queues[0].subs.clear()
    tb.queues[0].next_out = tb.queues[0].done = 0
    await directed(tb, 0, 0x10000, 3, 6, 4, [(6, 2), (0, 2)])
    # page end two entries after the ring start: 0x1F80 + 2 * 64 = 0x2000
    q = 1 % tb.nq
    await directed(tb, q, 0x41F80, 4, 0, 4, [(0, 2), (2, 2)])
    # random traffic on every queue
    for q in range(tb.nq):
        tb.configure(q, enable=0)
    await tb.run(5)
    for qq in tb.queues:
        qq.subs.clear()
        qq.next_out = qq.done = qq.fetch_idx = 0
        qq.sq_tail = 0
        qq.sq_base = 0x100000 + qq.q * 0x10000 - 64 * tb.rng.randrange(0, 64)
    tb.p_ar_ready = 0.6
    tb.p_job_ready = 0.3
    enable_all(tb, sq_log2=5)
    for q in range(tb.nq):
        tb.queues[q].feed = valid_descs(tb, 60, q << 16)
    await tb.run_until(tb.all_done, 100000, "random traffic")
    tb.check_all_done()
    dut._log.info("max in flight or buffered per queue: %s", tb.prefetch_max)
    assert max(tb.prefetch_max) == 4, "prefetch never reached four descriptors"
    assert tb.byp_grants > 0 and tb.rd_grants > 0, "one of the two launch paths never used"
