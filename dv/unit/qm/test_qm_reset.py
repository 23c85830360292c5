"""hce_qm reset under traffic: reset is asserted in the middle of traffic on every queue with
descriptor reads, jobs and direct completions in flight; after reset every queue is idle
(SQ head 0, not halted, nothing in flight, no request on any port) and a new round of traffic
on a fresh configuration completes normally."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import qm_model as m
from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_qm_reset(dut):
    tb = QmTb(dut, 0xB0_000B, **PARAMS)
    await tb.start()
    enable_all(tb, sq_log2=5)
    for q in range(tb.nq):
        descs = valid_descs(tb, 30, q << 16)
        descs[7] = dict(descs[7], rsvd1=1)
        tb.queues[q].feed = descs
    await tb.run(400 + tb.rng.randrange(200))
    assert any(q.next_out for q in tb.queues), "no traffic before the reset"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    await ReadOnly()
    for name in ("desc_ar_valid_o", "job_valid_o", "dcpl_valid_o", "eng_abort_valid_o",
                 "jt_wr_valid_o", "sq_head_o", "halted_o", "inflight_o"):
        assert int(getattr(dut, name).value) == 0, f"{name} not 0 in reset"
    await FallingEdge(dut.clk_i)
    tb2 = QmTb(dut, 0xB0_000C, **PARAMS)
    await tb2.start(clock=False)
    await tb2.run(5)
    assert int(dut.idle_o.value) == 1, "not idle after reset"
    enable_all(tb2, sq_log2=4)
    for q in range(tb2.nq):
        tb2.queues[q].feed = valid_descs(tb2, 20, q << 16)
    await tb2.run_until(tb2.all_done, 40000, "traffic after reset")
    tb2.check_all_done()
    assert all(e["status"] == m.ST_OK for q in tb2.queues for e in q.subs)
