"""Dispatcher residency, directed: a slot invalidated after the saving job's metadata write (the
store's valid bit of the slot clears) but before the job's ST_OK STATUS word passes the output
arbiter leaves no residency record, so the next part on the slot does not start from the
core's state; likewise while the store's invalidation report still lags the valid bit."""

import cocotb

from disp_tb import DispTb, Job, F_FIRST, ST_OK


async def first_part_then(tb, on_held):
    """Run a first part on slot 7 whose ST_OK word is held in the stand-in cluster while
    on_held() acts on the slot, then an update on slot 7; return the update's accept."""
    tb.end_delay = (20, 20)
    tb.p_out_ready = 0.0
    first = Job(0, 0, "sha256", flags=F_FIRST, ctx=7)
    tb.submit(first)
    for _ in range(200):
        await tb.step()
        if first.end_status == ST_OK:
            break
    assert first.end_status == ST_OK, "first part did not end"
    for _ in range(3):
        await tb.step()
    on_held()
    for _ in range(5):
        await tb.step()
    tb.p_out_ready = 1.0
    await tb.run_until(tb.all_final, 2000, "first part end")
    for _ in range(4):
        await tb.step()
    upd = Job(0, 0, "sha256", flags=0, ctx=7)
    tb.submit(upd)
    await tb.run_until(tb.all_final, 2000, "update end")
    for _ in range(4):
        await tb.step()
    return [a for a in tb.accepts if a[1] is upd][-1]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_disp_res_inval(dut):
    tb = DispTb(dut, 0xD15_0005)
    await tb.start()

    # Invalidation (valid bit and report) between the save and the STATUS word.
    def inval():
        tb.inval = 7
    acc = await first_part_then(tb, inval)
    dut._log.info("update accepted on tgt %d resident=%d", acc[2], acc[3])
    if acc[3]:
        tb.error("update started from a residency recorded after the slot's invalidation")

    # The store's valid bit clears but its report has not come yet (it lags): no hit either.
    def clear_bit_only():
        tb.slot_valid &= ~(1 << 7)
    acc = await first_part_then(tb, clear_bit_only)
    dut._log.info("update accepted on tgt %d resident=%d", acc[2], acc[3])
    if acc[3]:
        tb.error("update started from a residency of a slot the store has not valid")

    # Control: without an invalidation the update is resident.
    acc = await first_part_then(tb, lambda: None)
    if not acc[3]:
        tb.error("update after an undisturbed first part was not resident")
    tb.check()
