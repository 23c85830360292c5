"""Dispatcher residency and affinity, directed: session parts on one context submitted one at a
time. A later part goes to the core-lane that holds the context with ctx_resident set, also
lane 1 of an idle core (a SHA-256 session whose previous part ran paired on lane 1) and lane 0
of a SHA3-256 session's core; a one-shot job of another class on that core, a job on another
core-lane of the same context, or an invalidation of the slot drops the residency; a part that
ends with an error leaves none."""

import cocotb

from disp_tb import DispTb, Job, F_FIRST, F_LAST, ST_DATA_BUS


async def run_one(tb, job, limit=2000):
    """Submit one job on an otherwise quiet engine and wait until it has ended and its lane
    is free again."""
    tb.submit(job)
    await tb.run_until(tb.all_final, limit, f"job seq {job.seq}")
    for _ in range(4):
        await tb.step()
    return [a for a in tb.accepts if a[1] is job][-1]


async def start_long(tb, job, cycles):
    tb.end_delay = (cycles, cycles)
    tb.submit(job)
    for _ in range(5):
        await tb.step()
    tb.end_delay = (10, 20)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_disp_residency(dut):
    tb = DispTb(dut, 0xD15_0002)
    await tb.start()
    tb.end_delay = (10, 20)
    def check(label, acc, tgt, resident):
        _, job, got_tgt, got_res = acc
        if (tgt is not None and got_tgt != tgt) or got_res != resident:
            tb.error(f"{label}: job on lane {got_tgt} resident={got_res}, expected lane "
                     f"{tgt} resident={resident}")

    # SHA-256 session on slot 7: first part lands on core 0 lane 0 (lowest idle core).
    a = await run_one(tb, Job(0, 0, "sha256", flags=F_FIRST, ctx=7))
    check("first part", a, 0, 0)
    a = await run_one(tb, Job(0, 0, "sha256", flags=0, ctx=7))
    check("update on the resident lane", a, 0, 1)
    # A SHA-512 one-shot job takes core 0 (lowest idle core) and drops the record.
    await run_one(tb, Job(0, 1, "sha512"))
    a = await run_one(tb, Job(0, 0, "sha256", flags=0, ctx=7))
    check("update after a 64-bit job on the core", a, 0, 0)
    # An invalidation of the slot drops the record written by the previous part.
    tb.inval = 7
    a = await run_one(tb, Job(0, 0, "sha256", flags=0, ctx=7))
    check("update after an invalidation", a, 0, 0)
    # A part that ends with an error leaves no record.
    tb.status_for = lambda j: ST_DATA_BUS
    await run_one(tb, Job(0, 0, "sha256", flags=0, ctx=7))
    tb.status_for = None
    a = await run_one(tb, Job(0, 0, "sha256", flags=0, ctx=7))
    check("update after a failed part", a, 0, 0)
    if tb.ncores > 1:
        # A SHA-256 job on core 0 lane 0 drops the record there (overlap); the part pairs on
        # lane 1 beside it, saves there, and the next part prefers lane 1 of the idle core 0.
        await start_long(tb, Job(0, 1, "sha256"), 200)
        a = await run_one(tb, Job(0, 0, "sha256", flags=0, ctx=7))
        check("update paired on lane 1", a, 1, 0)
        await tb.run_until(tb.all_final, 2000, "long job")
        a = await run_one(tb, Job(0, 0, "sha256", flags=0, ctx=7))
        check("update on lane 1 of the idle core", a, 1, 1)
        # SHA3-256 session on slot 9: core 0 is busy, the first part runs on core 1; the next
        # part prefers core 1 over the lowest idle core.
        await start_long(tb, Job(0, 3, "sha512"), 300)
        a = await run_one(tb, Job(0, 2, "sha3_256", flags=F_FIRST, ctx=9))
        check("SHA3 first part", a, 2, 0)
        await tb.run_until(tb.all_final, 2000, "long job")
        a = await run_one(tb, Job(0, 2, "sha3_256", flags=0, ctx=9))
        check("SHA3 update on its core", a, 2, 1)
        # A SHA-256 job beside nothing takes the lowest idle core (0), not the SHA3 core.
        a = await run_one(tb, Job(0, 1, "sha256"))
        check("one-shot job", a, 0, 0)
        a = await run_one(tb, Job(0, 2, "sha3_256", flags=0, ctx=9))
        check("SHA3 update still resident", a, 2, 1)
    # The last part of a fixed-output session saves nothing: the next session's first part is
    # not resident, and a later update of it is.
    a = await run_one(tb, Job(0, 0, "sha256", flags=F_LAST, ctx=7))
    a = await run_one(tb, Job(0, 0, "sha256", flags=0, ctx=7))
    check("update after the last part", a, None, 0)
    tb.check()
    dut._log.info("resident accepts %d", tb.resident_accepts)
