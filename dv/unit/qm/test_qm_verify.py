"""hce_qm recomputation selection (build option VERIFY, CONFIG=dcv): the descriptor's verify
flag (byte 2 bit 7) is legal and the masked flag (bit 6) still gives DESC_INVALID; a job is
verified when its flag or its queue's VERIFY policy (QREG_CTRL[2]) is set; every job carries
the placement mode and reserved core of VERIFY_CTRL, a verified job also VERIFY_TIMEOUT, an
unverified one a time-out of zero (doc/units/verify.rst, Selection and placement). Three
phases on every queue with random stalls: policies on two queues and RESERVED on core 2; other
policies and a VERIFY_CTRL / VERIFY_TIMEOUT change under traffic (a job decoded before the
change keeps the old stamp); every queue verified by policy with the largest time-out."""

import cocotb

import qm_model as m
from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs


def mixed_descs(tb, count, tag_base):
    """Valid descriptors, about half with the verify flag, one in ten with the masked flag."""
    out = []
    for d in valid_descs(tb, count, tag_base):
        r = tb.rng.random()
        if r < 0.1:
            d["flags_rsvd"] = m.FLAG_MASKED | (m.FLAG_VERIFY if tb.rng.random() < 0.5 else 0)
        elif r < 0.55:
            d["flags_rsvd"] = m.FLAG_VERIFY
        out.append(d)
    return out


async def drain(tb, what):
    await tb.run_until(tb.all_done, 80000, what)
    await tb.run(50)
    tb.check_all_done()
    tb.vfy_cfg_prev = None


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_qm_verify(dut):
    assert PARAMS.get("verify"), "test_qm_verify needs the VERIFY build (CONFIG=dcv)"
    tb = QmTb(dut, 0xB0_0E21, **PARAMS)
    tb.vfy_cfg = {"mode": 1, "core": 2, "tmo": 0x1234}
    await tb.start()
    enable_all(tb, sq_log2=4, weight=1)
    # Phase 1: policies on queues 1 and 5, RESERVED mode on core 2.
    for q in (1, 5):
        tb.configure(q, verify=1)
    for q in range(tb.nq):
        tb.queues[q].feed = mixed_descs(tb, 30, q << 16)
    await drain(tb, "phase 1 completed")
    n1 = tb.vfy_jobs
    assert n1 > 0, "no verified job in phase 1"
    # Phase 2: other policies; VERIFY_CTRL and VERIFY_TIMEOUT change under traffic.
    tb.configure(1, verify=0)
    tb.configure(2, verify=1)
    for q in range(tb.nq):
        tb.queues[q].feed = mixed_descs(tb, 30, (q << 16) | 0x1000)
    await tb.run(400)
    tb.set_vfy_cfg(mode=0, core=1, tmo=0)
    await drain(tb, "phase 2 completed")
    # Phase 3: every queue verified by policy, largest time-out.
    tb.set_vfy_cfg(mode=1, core=3, tmo=0xFFFFFF)
    tb.vfy_cfg_prev = None  # set while idle: no job can carry the old stamp
    for q in range(tb.nq):
        tb.configure(q, verify=1)
        tb.queues[q].feed = valid_descs(tb, 10, (q << 16) | 0x2000)
    await drain(tb, "phase 3 completed")
    assert int(dut.idle_o.value) == 1, "idle_o low after the traffic"
    dut._log.info("jobs %d, verified %d (phase 1: %d), cycles %d", tb.jobs_seen, tb.vfy_jobs, n1,
                  tb.cycle)
