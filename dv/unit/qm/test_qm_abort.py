"""hce_qm abort: queue 0 has a deep backlog behind a slow engine; an abort makes every queued,
prefetched and granted descriptor complete ABORTED (each SQ index once; only a job or direct
completion already offered and waiting for ready when the abort arrives still goes out), sends
eng_abort with the queue's bit after every job of the queue that leaves, and leaves the queue
halted; queue 1 is unaffected. Restart and new doorbells run normally. An abort of an empty
queue only halts it and sends eng_abort. Every fourth descriptor of queue 0's backlog has a
failing read (SLVERR or DECERR): its ABORTED completion, like its DESC_BUS one, carries tag 0
(the scoreboard checks the tag of every completion)."""

import cocotb

import qm_model as m
from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_qm_abort(dut):
    tb = QmTb(dut, 0xB0_0009, **PARAMS)
    tb.p_job_ready = 0.1
    await tb.start()
    enable_all(tb, [0, 1], sq_log2=6)
    q0, q1 = tb.queues[0], tb.queues[1]
    bus = {i: tb.rng.choice([2, 3]) for i in range(3, 40, 4)}
    tb.submit(0, valid_descs(tb, 40, 0x5A00), bus_err=bus)
    q1.feed = valid_descs(tb, 40, 1 << 16)
    await tb.run_until(lambda: q0.next_out >= 6, 20000, "queue 0 running")
    cut = q0.next_out
    tb.abort(0)
    t_abort = tb.cycle + 1
    await tb.run_until(lambda: q0.done == 40 and q1.done == 40, 40000, "abort drains")
    after = [st for c, st in q0.outputs if c > t_abort]
    normal = sum(1 for st in after if st == m.ST_OK)
    direct = sum(1 for st in after if st not in (m.ST_OK, m.ST_ABORTED))
    aborted = sum(1 for st in after if st == m.ST_ABORTED)
    dut._log.info("after abort: %d normal, %d direct errors, %d aborted", normal, direct,
                  aborted)
    held = int((t_abort, 0) in tb.job_offer_log)
    held_direct = int((t_abort, 0) in tb.dcpl_offer_log)
    assert normal <= held, f"{normal} jobs launched after the abort"
    assert direct <= held_direct, f"{direct} DESC_* completions after the abort"
    assert aborted >= 40 - cut - 1 - normal - direct, "too few ABORTED completions"
    assert all(st != m.ST_ABORTED for _, st in q1.outputs), "queue 1 saw ABORTED"
    assert tb.halted(0) == 1, "queue 0 not halted after the abort"
    assert tb.bus_err_aborted >= 3, \
        f"only {tb.bus_err_aborted} ABORTED completions of descriptors whose read failed"
    assert any(mask & 1 for _, mask in tb.eng_aborts), "no eng_abort for queue 0"
    assert all(mask == 1 for _, mask in tb.eng_aborts), f"eng_abort masks {tb.eng_aborts}"
    t_eng = tb.eng_aborts[0][0]
    late = [c for c, st in q0.outputs if c > t_abort and st == m.ST_OK and c >= t_eng]
    assert not late, f"eng_abort at {t_eng} before jobs granted earlier left (at {late})"
    # restart and continue
    q0.abort_cut = None
    tb.restart(0)
    await tb.run(3)
    tb.submit(0, valid_descs(tb, 10, 0x100))
    await tb.run_until(lambda: q0.done == 50, 20000, "queue 0 after restart")
    assert all(st == m.ST_OK for _, st in q0.outputs[-10:]), "restarted queue not normal"
    # abort of an empty queue
    n_aborts = len(tb.eng_aborts)
    tb.abort(1)
    await tb.run(50)
    assert tb.halted(1) == 1, "empty queue not halted by abort"
    assert len(tb.eng_aborts) == n_aborts + 1, "no eng_abort for the empty queue"
    tb.check_all_done()
