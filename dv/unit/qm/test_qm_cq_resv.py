"""hce_qm CQ reservation: queue 0 has a 4-entry CQ that software does not consume, so exactly
three descriptors leave (entries - 1) and no record is ever written into a full CQ; queue 1 with
the same traffic runs to the end meanwhile (a full CQ blocks only its queue). A slow completion
writer keeps records pending: the reservation counts them. Consuming the CQ lets queue 0 finish."""

import cocotb

from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_qm_cq_resv(dut):
    tb = QmTb(dut, 0xB0_0004, **PARAMS)
    await tb.start()
    enable_all(tb, [0], sq_log2=5, cq_log2=2)
    enable_all(tb, [1], sq_log2=5, cq_log2=2)
    tb.queues[0].cq_frozen = True
    tb.queues[0].feed = valid_descs(tb, 20, 0)
    tb.queues[1].feed = valid_descs(tb, 20, 1 << 16)
    await tb.run_until(lambda: tb.queues[1].done == 20, 20000, "queue 1 completes")
    await tb.run(500)
    assert tb.queues[0].next_out == 3, f"queue 0: {tb.queues[0].next_out} left with a full CQ"
    # one entry consumed while four descriptors wait: exactly one more leaves, although the
    # next descriptor is ready in the cycle after the grant
    q0 = tb.queues[0]
    q0.cq_head = (q0.cq_head + 1) & (q0.cq_size - 1)
    tb.cfg_dirty = True
    tb.pending_pulses["cq_head_wr_i"] |= 1
    await tb.run(300)
    assert q0.next_out == 4, f"queue 0: {q0.next_out} left after one CQ entry was consumed"
    # slow completion writer, CQ of 8 not consumed: still exactly 7
    tb.queues[0].cq_frozen = False
    await tb.run_until(lambda: tb.queues[0].done == 20, 20000, "queue 0 completes")
    q = 2 % tb.nq
    qq = tb.queues[q]
    await tb.reinit_queue(q, sq_log2=5, cq_log2=3)
    qq.cq_frozen = True
    tb.p_cw = 0.05
    base = qq.next_out
    tb.submit(q, valid_descs(tb, 12, 2 << 16))
    await tb.run(3000)
    assert qq.next_out - base == 7, f"queue {q}: {qq.next_out - base} left with a CQ of 8"
    tb.p_cw = 0.8
    qq.cq_frozen = False
    await tb.run_until(tb.all_done, 20000, "all complete")
    tb.check_all_done()
