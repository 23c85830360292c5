"""test_qm_reenable: a queue disabled while its descriptor read is in flight and enabled again,
with SQ_TAIL and CQ_HEAD reset, before that read returns.

Rule (doc/registers.rst "Queue rules", SQ_TAIL): the disable drops the queue's granted and
prefetched descriptors; once its descriptor reads have returned and nothing of it is left in
the queue manager, its ring state there is reset (SQ head 0, prefetched descriptors dropped),
also when the enable was set again before; the queue manager fetches descriptors only up to
SQ_TAIL. Software waits until STATUS shows no job in flight and sets SQ_TAIL and CQ_HEAD to 0
before it enables the queue again.

Stimulus: a queue with a 4-entry SQ and CQ, two SHA-256 HASH descriptors in SQ entries 0 and 1
announced by one doorbell (SQ_TAIL = 2); the memory answers that descriptor read 1,500 aclk
after its AR; 5 aclk after the AR software clears CTRL.enable, reads STATUS (bits 15:8 must be
0: no descriptor has left), withdraws both descriptors, writes SQ_TAIL = 0, CQ_HEAD = 0 and
sets the enable again (same policy and weight).

Expected: until software rings the doorbell again, no descriptor read of the queue, no write
into the withdrawn jobs' destinations and no completion record, also after the held read has
returned; the queue is not halted and SQ_HEAD reads 0. Then two fresh SHA-256 descriptors in
SQ entries 0 and 1 with one doorbell complete (records for entries 0 and 1) and their
destinations hold hashlib's digests."""

import pyuvm

from hce_reenable_base_test import HceReenableBaseTest


@pyuvm.test()
class test_qm_reenable(HceReenableBaseTest):
    SEED = 1131

    async def body(self):
        rng, what = await self.open_queue("q{q} re-enabled with its descriptor read in flight")
        old, ar = await self.held_pair_read(what, rng)
        if ar is None:
            return
        await self.disable_dropping(what, old)
        await self.reenable_before(what, rng, ar, f"AR at cycle {ar}")
