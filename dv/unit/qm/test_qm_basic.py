"""hce_qm basic traffic: every queue enabled, random valid descriptors submitted in random
doorbell batches, random AR/R/job/dcpl stalls and R interleaving across IDs; every descriptor
leaves once, in SQ order, unchanged, with its job-table entry; at the end SQ heads equal the
tails, nothing is in flight and idle_o is high."""

import cocotb

from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_qm_basic(dut):
    tb = QmTb(dut, 0xB0_0001, **PARAMS)
    await tb.start()
    enable_all(tb, sq_log2=3 + tb.rng.randrange(3), weight=1)
    for q in range(tb.nq):
        tb.queues[q].feed = valid_descs(tb, 40, q << 16)
    await tb.run_until(tb.all_done, 60000, "all descriptors completed")
    await tb.run(50)
    tb.check_all_done()
    for q in range(tb.nq):
        assert tb.sq_head(q) == tb.queues[q].sq_tail, f"queue {q}: SQ head != tail"
        assert tb.inflight(q) == 0, f"queue {q}: inflight_o not 0"
        assert tb.halted(q) == 0, f"queue {q}: halted"
    assert int(dut.idle_o.value) == 1, "idle_o low after the traffic"
    dut._log.info("jobs %d, max in flight %d, cycles %d", tb.jobs_seen, tb.max_inflight,
                  tb.cycle)
