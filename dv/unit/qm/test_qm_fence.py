"""hce_qm FENCE: descriptors with the FENCE flag mixed into random traffic on every queue; a
FENCE descriptor leaves only after every earlier descriptor of its queue has its completion
record written (jobs and direct completions), while other queues keep launching meanwhile."""

import cocotb

import qm_model as m
from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_qm_fence(dut):
    tb = QmTb(dut, 0xB0_000D, **PARAMS)
    tb.job_latency = (20, 120)
    await tb.start()
    enable_all(tb, sq_log2=5)
    fences = 0
    for q in range(tb.nq):
        descs = valid_descs(tb, max(40, 160 // tb.nq), q << 16)
        for i, d in enumerate(descs):
            if tb.rng.random() < 0.15:
                descs[i] = dict(d, flags=d["flags"] | m.F_FENCE)
                fences += 1
            elif tb.rng.random() < 0.1:
                descs[i] = dict(d, rsvd0=1)
        tb.queues[q].feed = descs
    violations = []

    def on_output(q, sq_idx, status):
        qq = tb.queues[q]
        entry = qq.subs[qq.next_out - 1]
        if entry["desc"].get("flags", 0) & m.F_FENCE:
            earlier = qq.next_out - 1
            if qq.done < earlier:
                violations.append((q, sq_idx, qq.done, earlier))

    tb.on_output = on_output
    await tb.run_until(tb.all_done, 200000, "fenced traffic")
    tb.check_all_done()
    assert fences >= 15, f"too few FENCE descriptors ({fences})"
    assert not violations, f"FENCE launched before earlier records: {violations[:5]}"
