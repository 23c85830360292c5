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

import random

import pyuvm

import hce_tlm as tlm
from hce_reenable_base_test import DISABLE_AFTER_AR, HOLD_CYCLES, HceReenableBaseTest
from hce_timing import aclk_cycles


@pyuvm.test()
class test_qm_reenable(HceReenableBaseTest):
    SEED = 1131

    async def body(self):
        env = self.env
        sb = env.sb
        drv = env.driver
        mem = env.mem_agent.mem
        mem.set_latency(rd=(5, 30), wr=(5, 30))
        rng = random.Random(self.SEED)
        q = rng.randrange(self.cfg.num_queues)
        what = f"q{q} re-enabled with its descriptor read in flight"
        await drv.setup_queue(q, sq_log2=2, cq_log2=2, irq_mode=True)
        self.start_watch(q)
        old = self.sha_items(rng, 2)
        self.plan_reads(HOLD_CYCLES)
        await self.submit_and_ring(old)
        ar = await self.wait_read(what)
        if ar is None:
            return
        first, n = self.desc_reads[0][1:]
        if (first, n) != (0, 2):
            sb.error(f"{what}: first descriptor read of SQ entries {first}..{first + n - 1}; "
                     f"one read of entries 0..1 expected (one doorbell for both)")
        await aclk_cycles(env.dut.aclk, max(1, ar + DISABLE_AFTER_AR - drv.now()))
        await drv.enable_queue(q, False)
        st = await env.csr.qread(q, tlm.QREG_STATUS)
        if (st >> 8) & 0xFF:
            sb.error(f"{what}: QREG_STATUS 0x{st:08x} right after the disable; no descriptor "
                     f"has left, so bits 15:8 must read 0")
        self.withdraw(old)
        en = await self.reenable()
        self.logger.info("%s: AR at cycle %d, re-enable written at cycle %d (%d aclk after the "
                         "AR), the held read returns about cycle %d", what, ar, en, en - ar,
                         ar + HOLD_CYCLES)
        if en >= ar + HOLD_CYCLES:
            sb.error(f"{what}: the re-enable came {en - ar} aclk after the AR, not before the "
                     f"held read returned: case not exercised")
        await self.check_quiet(what, en, ar + HOLD_CYCLES + 2_000)
        await self.run_fresh(what, rng)
        await self.wait_done()
