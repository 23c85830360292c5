"""hce_qm HALT, restart and abort under random traffic: every queue gets random descriptors
(some invalid, some with descriptor-read errors), random HALT or CONTINUE policies, engine
errors on some jobs, a slow and bursty job port (so jobs wait on job_o when a halt arrives),
failed record writes (cw_halt), random restarts of halted queues and aborts. Checked every
cycle by the scoreboard: each descriptor leaves once, in SQ order, with its expected status; no
job or DESC_* completion of a halted queue is offered; the descriptors dropped by a halt are
read again from the first one that has not left. At the end every queue drains and every
descriptor has completed."""

import cocotb
from cocotb.triggers import FallingEdge

import qm_model as m
from qm_config import PARAMS
from qm_tb import QmTb, valid_descs

PER_QUEUE = 300
ST_DATA_BUS = 0x04  # an engine-reported job error


def make_descs(tb, q, count):
    descs = valid_descs(tb, count, q << 16)
    for i in range(count):
        if tb.rng.random() < 0.06:
            descs[i] = m.random_mutation(tb.rng, descs[i])
    return descs


SEEDS = [0xB0_000E, 0xB0_000F, 0xB0_0010]


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_qm_halt_random(dut):
    refills = aborts = 0
    for n, seed in enumerate(SEEDS):
        r, a = await one_run(dut, seed, clock=(n == 0))
        refills += r
        aborts += a
    assert refills > 0, "no halt dropped a granted descriptor"
    assert aborts > 0, "no abort"


async def one_run(dut, seed, clock):
    tb = QmTb(dut, seed, **PARAMS)
    tb.p_job_ready = 0.35
    tb.job_latency = (5, 40)
    tb.p_doorbell = 0.0  # the test submits itself (bus errors are chosen per descriptor)
    if not clock:
        await FallingEdge(dut.clk_i)  # leave the previous run's read-only phase
    await tb.start(clock=clock)
    rng = tb.rng
    nq = tb.nq
    fail_rate = 0.05
    tb.job_status = lambda q, idx: (ST_DATA_BUS if rng.random() < fail_rate else m.ST_OK)
    pending = {q: make_descs(tb, q, PER_QUEUE) for q in range(nq)}
    aborting = set()
    stats = {"restarts": 0, "aborts": 0, "cw_halts": 0}
    for q in range(nq):
        tb.configure(q, enable=1, sq_log2=5, cq_log2=6, weight=rng.randrange(4),
                     halt_policy=int(rng.random() < 0.7))

    def actions():
        for q in range(nq):
            qq = tb.queues[q]
            if q in aborting:
                # wait until everything submitted before the abort has completed
                if qq.done == len(qq.subs) and tb.halted(q):
                    aborting.discard(q)
                    qq.abort_cut = None
                    qq.aborted_seen = False
                    tb.restart(q)
                continue
            if pending[q] and rng.random() < 0.3:
                n = min(len(pending[q]), tb.sq_room(q), rng.randrange(1, 6))
                if n > 0:
                    batch = pending[q][:n]
                    del pending[q][:n]
                    bus = {i: rng.choice([2, 3]) for i in range(n) if rng.random() < 0.03}
                    tb.submit(q, batch, bus_err=bus)
            if tb.halted(q) and rng.random() < 0.02:
                tb.restart(q)
                stats["restarts"] += 1
            if rng.random() < 0.0005 and tb.outstanding(q) > 4:
                tb.abort(q)
                aborting.add(q)
                stats["aborts"] += 1
        if tb.halt_pulse is None and rng.random() < 0.001:
            tb.halt_pulse = rng.randrange(nq)
            stats["cw_halts"] += 1

    tb.on_cycle = actions
    await tb.run_until(lambda: not aborting and all(not pending[q] for q in range(nq)) and
                       all(tb.queues[q].done == len(tb.queues[q].subs) for q in range(nq)),
                       400000, "random traffic with halts and aborts")
    tb.on_cycle = None
    dut._log.info("seed %#x: %d cycles, restarts %d, aborts %d, cw_halt pulses %d, refills"
                  " after a halt %s", seed, tb.cycle, stats["restarts"], stats["aborts"],
                  stats["cw_halts"], tb.refetches)
    tb.check_all_done()
    return sum(tb.refetches), stats["aborts"]
