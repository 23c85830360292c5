"""hce_qm descriptor bus errors: SLVERR or DECERR on chosen descriptors of every queue with the
CONTINUE policy, from one random beat on (often the beat that holds the tag), each erroring beat
carrying random non-zero data. Each such descriptor completes DESC_BUS with the first error
response as detail, tag 0 and its exact SQ index; its neighbours in the same burst are
unaffected and the queues run to the end."""

import cocotb

import qm_model as m
from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_qm_bus_err(dut):
    tb = QmTb(dut, 0xB0_0006, **PARAMS)
    tb.p_doorbell = 0.0
    await tb.start()
    enable_all(tb, sq_log2=4, halt_policy=0)
    for _ in range(12):
        for q in range(tb.nq):
            n = min(tb.rng.randrange(1, 5), tb.sq_room(q))
            if n == 0:
                continue
            errs = {i: tb.rng.choice([2, 3]) for i in range(n) if tb.rng.random() < 0.35}
            tb.submit(q, valid_descs(tb, n, q << 16), bus_err=errs)
        await tb.run(tb.rng.randrange(20, 120))
    await tb.run_until(tb.all_done, 50000, "all descriptors")
    tb.check_all_done()
    n_err = sum(1 for qq in tb.queues for e in qq.subs if e["status"] == m.ST_DESC_BUS)
    assert n_err >= 10, "too few bus errors exercised"
    assert tb.bus_err_cpls == n_err, f"{tb.bus_err_cpls} DESC_BUS completions, {n_err} expected"
    assert tb.bus_err_tag_beat >= 5, \
        f"only {tb.bus_err_tag_beat} bus errors on the beat that holds the tag"
    dut._log.info("%d DESC_BUS completions, %d with an error on the tag's beat", n_err,
                  tb.bus_err_tag_beat)
    assert not any(tb.halted(q) for q in range(tb.nq)), "a CONTINUE queue halted"
