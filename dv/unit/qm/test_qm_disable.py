"""hce_qm queue disable with descriptors granted but not yet offered (doc/units/qm.rst, "HALT,
restart, abort, disable"): clearing a queue's CTRL.enable stops fetching and launching as a
halt does. From the cycle after the disable no descriptor of the queue leaves, except one that
was already offered on its port and waiting for ready in the disable's cycle; the entries in
the launch stage that were granted but not offered are dropped and return their CQ
reservation; nothing prefetched is launched later, also when the engine is enabled again.
Once its reads have returned and the launch stage holds nothing of it, the queue's ring state
is reset (SQ head 0, HALT clear) and its reservations are only those of records still to be
written. Three rounds on queue 0 while the other queues run traffic: the engine frozen and the
job port stalled (the launch FIFO full behind an offered head, as software freezes before a
disable), the job ids used up (the head is not offered, so it is dropped too; the other queues
drain before this round and run again from its disable on), and a plain
disable under traffic. After each round software rewinds the rings, enables the queue again
with a CQ of 4 entries (a lost reservation would block it) and new jobs complete."""

import cocotb

from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs

Q = 0


def resv(tb, q):
    return int(tb.dut.u_qm.gen_queue[q].u_queue.resv_q.value)


def granted_not_offered(tb, q):
    """Entries of queue q granted, not offered and not marked (peeked at the queue state)."""
    return int(tb.dut.u_qm.gen_queue[q].u_queue.keep.value)


def offered_at(tb, q, cycle):
    """1 if an offer of queue q on job_o or dcpl_o was waiting for ready in the given cycle."""
    return int((cycle, q) in tb.job_offer_log or (cycle, q) in tb.dcpl_offer_log)


async def rewind(tb, q, cq_log2):
    """Software and the completion writer return the drained queue to index 0 (disabling it
    first if it is enabled; the descriptors that never left are given up) and enable it again
    with the given CQ size."""
    qq = tb.queues[q]
    qq.feed = []
    if qq.enable:
        assert qq.done == len(qq.subs), f"queue {q} not drained"
        tb.configure(q, enable=0)
        await tb.run(5)
    qq.sq_tail = qq.cq_tail = qq.cq_head = qq.fetch_idx = 0
    qq.subs.clear()
    qq.next_out = qq.done = 0
    qq.outputs.clear()
    tb.tails_dirty = True
    tb.cfg_dirty = True
    await tb.run(2)
    tb.configure(q, enable=1, cq_log2=cq_log2)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_qm_disable(dut):
    tb = QmTb(dut, 0xB0_0011, **PARAMS)
    tb.job_latency = (20, 60)
    await tb.start()
    enable_all(tb, sq_log2=5, cq_log2=6)
    # queue 0 takes most grants, so the launch stage holds several of its entries
    tb.configure(Q, weight=8)
    for q in range(1, tb.nq):
        tb.queues[q].feed = valid_descs(tb, 60, q << 16)
    qq = tb.queues[Q]
    dropped_total = 0
    for k, mode in enumerate(("frozen", "no_ids", "plain")):
        qq.feed = valid_descs(tb, 24, (Q << 16) | (k << 12))
        await tb.run_until(lambda: qq.next_out >= 3, 20000, f"round {k}: queue 0 running")
        if mode == "frozen":
            # Freeze the job port until the launch FIFO holds two entries of queue 0 behind
            # the offered head; queues without credit may take the FIFO while queue 0 waits for
            # a descriptor (they borrow from their next round), so thaw and freeze again.
            for _ in range(200):
                tb.p_job_ready = 0.0
                for _ in range(40):
                    if granted_not_offered(tb, Q) >= 2:
                        break
                    await tb.step()
                if granted_not_offered(tb, Q) >= 2:
                    break
                tb.p_job_ready = 1.0
                await tb.run(tb.rng.randrange(1, 12))
            assert granted_not_offered(tb, Q) >= 2, \
                f"round {k}: queue 0 entries in the launch stage not reached"
            tb.eng_enable = 0
            await tb.run(60)
        elif mode == "no_ids":
            # The other queues drain first: the work-conserving arbiter lets them fill the
            # launch stage whenever queue 0 waits for a descriptor, and with every id held the
            # stage would stay full of their entries.
            for q in range(1, tb.nq):
                tb.queues[q].feed = []
            await tb.run_until(lambda: all(x.done == len(x.subs) for x in tb.queues[1:]),
                               20000, f"round {k}: other queues drained")
            # enough of queue 0 to use up every id and leave entries in the launch stage
            qq.feed += valid_descs(tb, tb.window + 8, (Q << 16) | (k << 12) | 0x800)
            tb.job_latency = (3000, 3001)
            tb.p_job_ready = 1.0
            await tb.run_until(lambda: len(tb.jobs) >= tb.window and
                               granted_not_offered(tb, Q) >= 1, 20000,
                               f"round {k}: job ids used up")
            await tb.run(60)
        else:
            await tb.run(tb.rng.randrange(5, 40))
        if mode == "no_ids":
            for q in range(1, tb.nq):
                tb.queues[q].feed = valid_descs(tb, 60, (q << 16) | 0x8000)
        head = tb.sq_head(Q)
        left_before = qq.next_out
        qq.feed = []
        tb.configure(Q, enable=0)
        await tb.step()
        t_dis = tb.cycle
        held = offered_at(tb, Q, t_dis)
        # granted, not offered and not marked in the disable's cycle: to be dropped
        pending = granted_not_offered(tb, Q)
        tb.eng_enable = 1
        await tb.run(30)
        tb.p_job_ready = 0.7
        tb.job_latency = (20, 60)
        if mode == "no_ids":
            # the long jobs end now: the ids come back
            for jid, (q, idx, _, status) in list(tb.jobs.items()):
                tb.jobs[jid] = (q, idx, tb.cycle + tb.rng.randrange(5, 30), status)
        await tb.run(400)
        after = sum(1 for c, _ in qq.outputs if c > t_dis)
        dut._log.info("round %d (%s): disable in cycle %d with SQ head %d, %d of %d submitted "
                      "had left, %d granted and not offered, %d left after it (offer held: %d)", k,
                      mode, t_dis, head, left_before, len(qq.subs), pending, after, held)
        assert after <= held, \
            f"round {k} ({mode}): {after} descriptors of the disabled queue left after the " \
            f"disable (at most {held}, an offer already waiting for ready)"
        if mode != "plain":
            assert pending > 0, f"round {k} ({mode}): no entry of the queue granted and not " \
                "offered at the disable: case not exercised"
        await tb.run_until(lambda: qq.done == qq.next_out and tb.inflight(Q) == 0, 20000,
                           f"round {k}: records of the jobs that left")
        await tb.run(20)
        assert tb.sq_head(Q) == 0, f"round {k}: SQ head {tb.sq_head(Q)} after the reset"
        assert tb.halted(Q) == 0, f"round {k}: HALT after the reset"
        assert resv(tb, Q) == 0, \
            f"round {k}: {resv(tb, Q)} CQ reservations kept with no record to write"
        dropped_total += len(qq.subs) - qq.next_out
        await rewind(tb, Q, 2)
        qq.feed = valid_descs(tb, 12, (Q << 16) | 0x800 | (k << 12))
        await tb.run_until(lambda: not qq.feed and qq.done == len(qq.subs), 20000,
                           f"round {k}: queue 0 after the re-enable")
        await rewind(tb, Q, 6)
    dut._log.info("descriptors dropped by the disables: %d", dropped_total)
    await tb.run_until(tb.all_done, 40000, "all complete")
    tb.check_all_done()
