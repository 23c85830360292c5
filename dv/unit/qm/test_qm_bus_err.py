"""hce_qm descriptor bus errors: SLVERR or DECERR on chosen descriptors of every queue with the
CONTINUE policy, from one random beat on (often the beat that holds the tag), each erroring beat
carrying random non-zero data. Each such descriptor completes DESC_BUS with the first error
response as detail, tag 0 and its exact SQ index; its neighbours in the same burst are
unaffected and the queues run to the end. Then FENCE of a failed beat: a descriptor whose beat 0
fails with the FENCE bit set in its undefined data completes DESC_BUS without waiting for the
record of an earlier job of its queue (its flags are unknown, so it is not fenced)."""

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

    # FENCE from an erroring beat 0 is not taken: the DESC_BUS completion leaves while the earlier
    # job of the queue is still running.
    q = tb.nq - 1
    qq = tb.queues[q]
    tb.job_latency = (400, 401)
    tb.err_first_beat = 0
    tb.garbage_or = {0: 1 << (m.FIELDS["flags"][0] + 3)}
    early = []

    def on_output(oq, sq_idx, status):
        if oq == q and status == m.ST_DESC_BUS:
            early.append(qq.done < qq.next_out - 1)

    tb.on_output = on_output
    for _ in range(4):
        launched = len(qq.outputs)
        tb.submit(q, valid_descs(tb, 1, q << 16))
        await tb.run_until(lambda: len(qq.outputs) > launched, 2000, "job launch")
        tb.submit(q, valid_descs(tb, 1, q << 16), bus_err={0: tb.rng.choice([2, 3])})
        await tb.run_until(tb.all_done, 5000, "fenced-looking DESC_BUS")
    tb.check_all_done()
    assert early == [True] * 4, f"DESC_BUS with FENCE in failed data waited for a record: {early}"
