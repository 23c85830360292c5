"""test_qm_reenable_halt: a HALT-policy queue halted by a direct error completion while one of
its descriptor reads is in flight (the prefetch flush of the halt waits for it), then disabled
and enabled again, with SQ_TAIL and CQ_HEAD reset, before that read returns.

Rule (doc/registers.rst "Queue rules", CTRL halt policy, SQ_TAIL; doc/units/qm.rst "HALT,
restart, abort, disable"): a DESC_INVALID completion of a HALT queue halts it, and nothing
granted behind it leaves; the disable drops the queue's granted and prefetched descriptors;
once the queue's descriptor reads have returned and nothing of it is left in the queue manager,
its ring state there is reset (SQ head 0, prefetched descriptors dropped, HALT cleared), also
when the enable was set again before; the queue manager fetches descriptors only up to SQ_TAIL.

Stimulus: a HALT-policy queue with a 4-entry SQ and CQ; a descriptor with a reserved byte set
(DESC_INVALID) in SQ entry 0 and a SHA-256 HASH descriptor in entry 1, announced by one doorbell
(SQ_TAIL = 2, that read answered after 200 aclk); once it is issued, a second SHA-256 descriptor
in entry 2 and SQ_TAIL = 3, whose read the memory answers 1,500 aclk after its AR. Once STATUS
shows HALT, software clears CTRL.enable, waits until STATUS shows no job in flight (the
DESC_INVALID record written), takes that record, withdraws the other two descriptors, writes
SQ_TAIL = 0, CQ_HEAD = 0 and sets the enable again (same policy and weight), all before the
held read returns.

Expected: until software rings the doorbell again, no descriptor read of the queue, no write
into the withdrawn jobs' destinations and no completion record, also after the held read has
returned; the queue is not halted and SQ_HEAD reads 0. Then two fresh SHA-256 descriptors in
SQ entries 0 and 1 with one doorbell complete and their destinations hold hashlib's
digests."""

import pyuvm

import hce_tlm as tlm
from hce_reenable_base_test import HOLD_CYCLES, HceReenableBaseTest
from hce_seq_qctl import item_done, wait_no_inflight, wait_until

FIRST_READ_CYCLES = 200   # the read of entries 0..1: the second read is issued before it returns


@pyuvm.test()
class test_qm_reenable_halt(HceReenableBaseTest):
    SEED = 1133

    async def body(self):
        env = self.env
        sb = env.sb
        drv = env.driver
        rng, what = await self.open_queue(
            "q{q} halted and re-enabled with a descriptor read in flight", halt_policy=True)
        q = self.q
        bad, first_ok = self.sha_items(rng, 2)
        bad.desc_overrides = {"rsvd0": 0x01}
        self.plan_reads(FIRST_READ_CYCLES, HOLD_CYCLES)
        await self.submit_and_ring([bad, first_ok])
        ar1 = await self.wait_read(what)
        if ar1 is None:
            return
        late = self.sha_items(rng, 1)
        await self.submit_and_ring(late)
        ar2 = await self.wait_read(what)
        if ar2 is None:
            return
        reads = [r[1:] for r in self.desc_reads]
        if reads != [(0, 2), (2, 1)]:
            sb.error(f"{what}: descriptor reads (first entry, count) {reads}; (0, 2) then (2, 1) "
                     f"expected")
        if ar2 >= ar1 + FIRST_READ_CYCLES:
            sb.error(f"{what}: the read of entry 2 was issued {ar2 - ar1} aclk after the first, "
                     f"not while that was held: case not exercised")
        if not await wait_until(env, lambda: item_done(env, bad), 5_000):
            sb.error(f"{what}: no DESC_INVALID record for SQ entry 0")
            return
        st = await env.csr.qread(q, tlm.QREG_STATUS)
        if not st & 1:
            sb.error(f"{what}: QREG_STATUS 0x{st:08x} after the DESC_INVALID record of a HALT "
                     f"queue; HALT expected")
        halt_cycle = drv.now()
        await drv.enable_queue(q, False)
        await wait_no_inflight(env, q)
        self.withdraw([first_ok] + late)
        await self.reenable_before(what, rng, ar2,
                                   f"ARs at cycles {ar1} and {ar2}, HALT seen at {halt_cycle}")
