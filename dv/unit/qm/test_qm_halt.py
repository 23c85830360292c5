"""hce_qm HALT and CONTINUE: the engine fails one job of queue 0 (HALT) and of queue 1
(CONTINUE). From the cycle after the cw_err of queue 0 no descriptor of queue 0 leaves until
restart, except one job already offered on job_o and waiting for ready (granted descriptors go
back to the SQ and are fetched again); queue 1 runs to the end. A DESC_INVALID descriptor in
queue 2 (HALT) halts it as it leaves, before its record is written: nothing granted behind it
follows; a failed record write (cw_halt) halts queue 3 although its policy is CONTINUE. Restart
resumes each queue with its next SQ entry and all complete once. The scoreboard checks in every
cycle that no job or DESC_* completion of a halted queue is offered."""

import cocotb

import qm_model as m
from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs


def outputs_after(qq, cycle):
    return sum(1 for c, _ in qq.outputs if c > cycle)


def held_offers(tb, q, cycle):
    """1 if a job of queue q was offered on job_o and waiting for ready in the given cycle."""
    return int((cycle, q) in tb.job_offer_log)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_qm_halt(dut):
    tb = QmTb(dut, 0xB0_0008, **PARAMS)
    tb.job_latency = (20, 40)
    await tb.start()
    nq = tb.nq
    q_halt, q_cont = 0, 1
    q_inv = 2 % nq
    q_wh = 3 % nq
    enable_all(tb, sq_log2=6)
    tb.configure(q_halt, halt_policy=1)
    tb.configure(q_cont, halt_policy=0)
    fail = {(q_halt, 5), (q_cont, 5)}
    tb.job_status = lambda q, idx: 0x04 if (q, idx) in fail else m.ST_OK
    tb.queues[q_halt].feed = valid_descs(tb, 40, 0)
    tb.queues[q_cont].feed = valid_descs(tb, 40, 1 << 16)
    await tb.run_until(lambda: q_halt in tb.cw_err_at, 20000, "error of queue 0")
    t_err = tb.cw_err_at[q_halt][0]
    await tb.run_until(lambda: tb.queues[q_cont].done == 40, 20000, "queue 1 completes")
    await tb.run(300)
    qq = tb.queues[q_halt]
    assert tb.halted(q_halt) == 1, "queue 0 not halted"
    assert tb.halted(q_cont) == 0, "CONTINUE queue halted"
    assert outputs_after(qq, t_err) <= held_offers(tb, q_halt, t_err), \
        f"{outputs_after(qq, t_err)} left after the halt"
    assert tb.refetches[q_halt] <= 1, "more than one refill after one halt"
    assert qq.next_out < 40, "queue 0 ran to the end while halted"
    stuck = qq.next_out
    await tb.run(200)
    assert qq.next_out == stuck, "queue 0 launched while halted"
    tb.restart(q_halt)
    await tb.run_until(lambda: qq.done == 40, 20000, "queue 0 after restart")
    assert tb.halted(q_halt) == 0, "queue 0 still halted after restart"
    if nq > 2:
        # DESC_INVALID in a HALT queue
        tb.configure(q_inv, halt_policy=1)
        descs = valid_descs(tb, 20, 2 << 16)
        descs[3] = dict(descs[3], rsvd0=1)
        tb.queues[q_inv].feed = descs
        inv = tb.queues[q_inv]
        tb.p_cw = 0.01  # the record, and with it cw_err, comes late: the halt is immediate
        await tb.run_until(lambda: inv.next_out > 3, 20000, "invalid descriptor")
        t_inv = inv.outputs[3][0]
        await tb.run(300)
        tb.p_cw = 0.8
        assert tb.halted(q_inv) == 1, "queue 2 not halted by DESC_INVALID"
        # nothing granted behind it follows
        assert outputs_after(inv, t_inv) == 0, \
            f"queue 2: {outputs_after(inv, t_inv)} left after DESC_INVALID"
        tb.restart(q_inv)
        await tb.run_until(lambda: inv.done == 20, 20000, "queue 2 after restart")
        # record write failure halts a CONTINUE queue
        wh = tb.queues[q_wh]
        tb.configure(q_wh, halt_policy=0)
        wh.feed = valid_descs(tb, 30, 3 << 16)
        await tb.run_until(lambda: wh.next_out >= 5, 20000, "queue 3 running")
        tb.halt_pulse = q_wh
        t_wh = tb.cycle + 1
        await tb.run(300)
        assert tb.halted(q_wh) == 1, "cw_halt did not halt queue 3"
        assert outputs_after(wh, t_wh) <= held_offers(tb, q_wh, t_wh), \
            "queue 3 kept launching after cw_halt"
        tb.restart(q_wh)
        await tb.run_until(lambda: wh.done == 30, 20000, "queue 3 after restart")
    await tb.run_until(tb.all_done, 20000, "all complete")
    tb.check_all_done()
