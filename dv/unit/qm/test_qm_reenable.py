"""hce_qm queue enabled again while one of its descriptor reads is in flight (doc/registers.rst
"Queue rules", doc/units/qm.rst "HALT, restart, abort, disable"): a disable drops the queue's
granted and prefetched descriptors, and once its descriptor reads have returned and the launch
stage holds nothing of it, its ring state is reset (SQ head 0, slots empty, HALT and abort
cleared), also when the enable is set again before; the queue fetches only up to its SQ tail.
A halt that drops granted descriptors flushes the prefetch once the reads have returned and
fetches again from the SQ head, also when a restart comes before.

Queue 0 with a 4-entry SQ and CQ, the other queues idle; one descriptor read is held for
HOLD cycles. Rounds:
  disable   two descriptors in one read; 5 cycles after its AR the queue is disabled, software
            gives the descriptors up, returns SQ tail and CQ head to 0 and enables it again;
  abort     the same with an abort written before the disable;
  halt      a HALT queue: a DESC_INVALID descriptor and a valid one in a first read (the
            DESC_INVALID completion held on dcpl until the valid one is granted), a third
            descriptor in a second, held read; once the DESC_INVALID completion has halted the
            queue (dropping the granted descriptor behind it: the flush waits for the held
            read), the same disable and re-enable;
  restart   the halt of the previous round, then a restart once the DESC_INVALID record is
            written, with the read still held.
After a re-enable no descriptor read of the queue is issued (the bench's fetch check: nothing
beyond SQ tail 0) and nothing of it leaves (no submitted entry) until new descriptors are
submitted, also after the held read has returned; SQ head is 0, HALT clear; then two new
descriptors complete. After the restart the dropped descriptors leave in SQ order once the
held read has returned (the flush), and all complete."""

import cocotb

import qm_model as m
from qm_config import PARAMS
from qm_tb import QmTb, valid_descs

Q = 0
HOLD = 1500
DISABLE_AFTER_AR = 5


def staged(tb, q):
    """Entries of queue q in the launch stage (peeked at the queue state)."""
    return int(tb.dut.u_qm.gen_queue[q].u_queue.stage_q.value)


def flush_pending(tb, q):
    """The queue's prefetch flush is pending (peeked at the queue state)."""
    return int(tb.dut.u_qm.gen_queue[q].u_queue.flush_q.value)


def give_up(tb, q):
    """Software drops every entry of the disabled queue and returns its rings to index 0."""
    qq = tb.queues[q]
    qq.feed = []
    qq.sq_tail = qq.cq_tail = qq.cq_head = qq.fetch_idx = 0
    qq.subs.clear()
    qq.next_out = qq.done = 0
    qq.outputs.clear()
    qq.abort_cut = None
    tb.halt_events[q] = 0
    tb.tails_dirty = True
    tb.cfg_dirty = True


async def held_submit(tb, q, descs, lat, what):
    """Submit with one doorbell; the read it starts gets latency lat. Returns the AR cycle."""
    saved = tb.r_latency
    tb.r_latency = (lat, lat + 1)
    n = len(tb.ar_log)
    tb.submit(q, descs)
    await tb.run_until(lambda: len(tb.ar_log) > n, 2000, f"{what}: descriptor read")
    tb.r_latency = saved
    cycle, aq, idx, cnt = tb.ar_log[n]
    assert aq == q, f"{what}: read of queue {aq}"
    return cycle, idx, cnt


async def halt_setup(tb, k, what):
    """A HALT queue with a DESC_INVALID descriptor and a valid one in a 200-cycle read, a third
    descriptor in a held read; returns that read's AR cycle once the queue is halted."""
    qq = tb.queues[Q]
    tb.configure(Q, halt_policy=1)
    await tb.run(2)
    bad, ok = valid_descs(tb, 2, (k << 12) | 0x100)
    bad["rsvd0"] = 1
    assert m.expected(bad, tb.ncx, tb.nkeys, tb.verify)[0] == m.ST_DESC_INVALID
    # The DESC_INVALID completion waits for dcpl ready until the valid descriptor is granted
    # behind it, so the halt drops that one and flushes the prefetch.
    saved = tb.p_dcpl_ready
    tb.p_dcpl_ready = 0.0
    await held_submit(tb, Q, [bad, ok], 200, what)
    await tb.run_until(lambda: int(tb.dut.dcpl_valid_o.value) and staged(tb, Q) >= 2, 2000,
                       f"{what}: the valid descriptor granted behind the DESC_INVALID one")
    t_ar, idx, cnt = await held_submit(tb, Q, valid_descs(tb, 1, (k << 12) | 0x200), HOLD, what)
    assert (idx, cnt) == (2, 1), f"{what}: second read of SQ {idx}, {cnt} descriptors"
    tb.p_dcpl_ready = saved
    await tb.run_until(lambda: tb.halted(Q) == 1, 2000, f"{what}: HALT")
    assert tb.cycle < t_ar + HOLD, f"{what}: halted only after the held read returned"
    assert flush_pending(tb, Q), \
        f"{what}: no flush pending at the halt (nothing granted behind the DESC_INVALID)"
    assert qq.next_out == 1, f"{what}: {qq.next_out} entries left before the halt took effect"
    return t_ar


async def reenable_round(tb, k, mode):
    what = f"round {k} ({mode})"
    qq = tb.queues[Q]
    if mode == "halt":
        t_ar = await halt_setup(tb, k, what)
    else:
        t_ar, idx, cnt = await held_submit(tb, Q, valid_descs(tb, 2, k << 12), HOLD, what)
        assert (idx, cnt) == (0, 2), f"{what}: first read of SQ {idx}, {cnt} descriptors"
        await tb.run(DISABLE_AFTER_AR)
        if mode == "abort":
            tb.abort(Q)
            await tb.run(2)
    tb.configure(Q, enable=0)
    await tb.run(3)
    # software waits until no completion is outstanding (the DESC_INVALID record, if any)
    await tb.run_until(lambda: tb.inflight(Q) == 0 and qq.done == qq.next_out, 2000,
                       f"{what}: records of the entries that left")
    give_up(tb, Q)
    await tb.run(2)
    tb.configure(Q, enable=1)
    await tb.step()
    t_en = tb.cycle
    assert t_en < t_ar + HOLD, f"{what}: enabled again only after the held read returned"
    await tb.run(t_ar + HOLD + 200 - tb.cycle)
    late = [a for a in tb.ar_log if a[1] == Q and a[0] >= t_en]
    assert not late, f"{what}: descriptor reads {late} after the re-enable with SQ tail 0"
    assert not qq.outputs, f"{what}: {len(qq.outputs)} entries left after the re-enable"
    assert tb.sq_head(Q) == 0, f"{what}: SQ head {tb.sq_head(Q)} after the ring reset"
    assert tb.halted(Q) == 0, f"{what}: HALT after the ring reset"
    tb.dut._log.info("%s: AR in cycle %d, re-enabled in cycle %d, nothing of the queue since",
                     what, t_ar, t_en)
    tb.submit(Q, valid_descs(tb, 2, (k << 12) | 0x800))
    await tb.run_until(lambda: qq.done == 2, 5000, f"{what}: new descriptors")


async def restart_round(tb, k):
    what = f"round {k} (restart)"
    qq = tb.queues[Q]
    t_ar = await halt_setup(tb, k, what)
    # software restarts once no completion is outstanding (the DESC_INVALID record's error
    # would halt the queue again), with the held read still out
    await tb.run_until(lambda: tb.inflight(Q) == 0 and qq.done == qq.next_out, 2000,
                       f"{what}: the DESC_INVALID record")
    assert flush_pending(tb, Q) and tb.cycle < t_ar + HOLD, \
        f"{what}: the flush was no longer pending at the restart"
    tb.restart(Q)
    await tb.run(2)
    assert tb.halted(Q) == 0, f"{what}: HALT after the restart"
    await tb.run_until(lambda: qq.next_out == 3, t_ar + HOLD + 2000 - tb.cycle,
                       f"{what}: the dropped descriptors after the restart")
    first_after = qq.outputs[1][0]
    assert first_after >= t_ar + HOLD, \
        f"{what}: a dropped descriptor left in cycle {first_after}, before the held read " \
        f"returned (the flush was skipped)"
    await tb.run_until(lambda: qq.done == 3, 5000, f"{what}: records")
    tb.dut._log.info("%s: held AR in cycle %d, the dropped descriptors left from cycle %d",
                     what, t_ar, first_after)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_qm_reenable(dut):
    tb = QmTb(dut, 0xB0_0012, **PARAMS)
    tb.job_latency = (20, 60)
    await tb.start()
    tb.configure(Q, enable=1, sq_log2=2, cq_log2=2)
    await tb.run(10)
    for k, mode in enumerate(("disable", "abort", "halt")):
        await reenable_round(tb, k, mode)
        # the next round starts from index 0 again
        tb.configure(Q, enable=0)
        await tb.run(5)
        give_up(tb, Q)
        await tb.run(2)
        tb.configure(Q, enable=1, halt_policy=0)
        await tb.run(5)
    await restart_round(tb, 3)
    await tb.run_until(tb.all_done, 20000, "all complete")
    tb.check_all_done()
