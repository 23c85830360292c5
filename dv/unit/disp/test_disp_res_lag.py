"""Dispatcher residency, directed: a slot invalidated after its residency record was written.
The context store clears the slot's valid bit at once and reports the invalidation up to tens
of cycles later; a job on the slot that enters the window in between must not start from the
core's state (the record is masked by the cleared bit), nor one that enters in the cycle of the
report. Control: the same part with the slot still valid starts resident."""

import cocotb

from disp_tb import DispTb, Job, F_FIRST, ST_OK


async def resident_then(tb, on_live, inval_with_submit=False):
    """A first part on slot 7 ends ST_OK (its residency record is written), on_live() acts on
    the slot, then an update on slot 7 is submitted (with the invalidation report in its cycle
    when asked); return the update's accept (cycle, job, target, resident)."""
    tb.end_delay = (20, 20)
    first = Job(0, 0, "sha256", flags=F_FIRST, ctx=7)
    tb.submit(first)
    await tb.run_until(tb.all_final, 2000, "first part end")
    for _ in range(6):
        await tb.step()
    on_live()
    upd = Job(0, 0, "sha256", flags=0, ctx=7)
    tb.submit(upd)
    if inval_with_submit:
        tb.inval = 7
    await tb.run_until(tb.all_final, 2000, "update end")
    for _ in range(4):
        await tb.step()
    return [a for a in tb.accepts if a[1] is upd][-1]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_disp_res_lag(dut):
    tb = DispTb(dut, 0xD15_0006)
    await tb.start()

    # Control: the record is live and the slot valid, so the update is resident.
    acc = await resident_then(tb, lambda: None)
    if not acc[3]:
        tb.error("update after an undisturbed first part was not resident")

    # The valid bit clears with the record live; the report has not come when the update
    # enters the window.
    def clear_bit_only():
        tb.slot_valid &= ~(1 << 7)
    acc = await resident_then(tb, clear_bit_only)
    dut._log.info("update accepted on tgt %d resident=%d", acc[2], acc[3])
    if acc[3]:
        tb.error("update started resident on a slot the store no longer holds valid")
    tb.inval = 7  # the lagging report
    for _ in range(4):
        await tb.step()

    # The report arrives in the cycle the update is offered to the window.
    acc = await resident_then(tb, lambda: None, inval_with_submit=True)
    dut._log.info("update accepted on tgt %d resident=%d", acc[2], acc[3])
    if acc[3]:
        tb.error("update started resident on a slot invalidated as it entered")
    tb.check()
