"""test_qm_reenable_abort: a queue aborted while its descriptor read is in flight, then
disabled and enabled again, with SQ_TAIL and CQ_HEAD reset, before that read returns.

Rule (doc/registers.rst "Queue rules", CMD, SQ_TAIL): the abort completes ABORTED the
descriptors it grants; a disable drops the queue's granted-but-unmarked and prefetched
descriptors without a record (an abort's already marked entries still leave ABORTED); once the
queue's descriptor reads have returned and nothing of it is left in the queue manager, its ring
state there is reset (SQ head 0, prefetched descriptors dropped, HALT and abort cleared), also
when the enable was set again before; the queue manager fetches descriptors only up to SQ_TAIL.

Stimulus: a queue with a 4-entry SQ and CQ, two SHA-256 HASH descriptors in SQ entries 0 and 1
announced by one doorbell (SQ_TAIL = 2); the memory answers that descriptor read 1,500 aclk
after its AR; 5 aclk after the AR software writes CMD abort, then clears CTRL.enable, reads
STATUS (bits 15:8 must be 0: no descriptor has left), withdraws both descriptors, writes
SQ_TAIL = 0, CQ_HEAD = 0 and sets the enable again (same policy and weight). Nothing was
granted before the disable (the only read was held), so the abort owes no record.

Expected: until software rings the doorbell again, no descriptor read of the queue, no write
into the withdrawn jobs' destinations and no completion record (ABORTED included), also after
the held read has returned; the queue is not halted (the reset ended the abort) and SQ_HEAD
reads 0. Then two fresh SHA-256 descriptors in SQ entries 0 and 1 with one doorbell complete and
their destinations hold hashlib's digests."""

import pyuvm

import hce_tlm as tlm
from hce_reenable_base_test import HceReenableBaseTest


@pyuvm.test()
class test_qm_reenable_abort(HceReenableBaseTest):
    SEED = 1132

    async def body(self):
        rng, what = await self.open_queue(
            "q{q} aborted and re-enabled with its descriptor read in flight")
        old, ar = await self.held_pair_read(what, rng)
        if ar is None:
            return
        await self.env.csr.qwrite(self.q, tlm.QREG_CMD, 2)
        await self.disable_dropping(what, old)
        await self.reenable_before(what, rng, ar, f"AR at cycle {ar}")
