"""Base of the re-enable tests: a queue disabled while one of its descriptor reads is held in
the memory and enabled again, after software has withdrawn its descriptors and reset its ring
indices, before that read returns.

Rule (doc/registers.rst "Queue rules", SQ_TAIL): clearing CTRL.enable drops the queue's
granted and prefetched descriptors without a record; once its descriptor reads have returned
and nothing of it is left in the queue manager, its ring state there is reset (SQ head 0,
prefetched descriptors dropped, HALT and abort cleared), also when the enable was set again
before; software sets SQ_TAIL and CQ_HEAD to 0 before it enables the queue again, and the queue
manager fetches descriptors only up to SQ_TAIL. So after the re-enable nothing of the queue is
read or run until software rings its doorbell again: no descriptor read, no write into the
withdrawn jobs' destinations, no completion record. Fresh descriptors rung in then complete
with the SHA-256 digests of hashlib.

The helpers hold one chosen descriptor read in the memory (its latency drawn as a fixed value,
the other reads keep theirs), record every descriptor read of the queue (ARID class 1, index =
queue) with its cycle, watch writes into withdrawn destinations and records of the queue, and
perform the software steps of the re-enable."""

from __future__ import annotations

import hashlib
import random

from cocotb.triggers import Event

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_seq_bulk import make_item
from hce_seq_qctl import item_done, wait_until
from hce_timing import aclk_cycles

HOLD_CYCLES = 1500      # the held read's first R beat, counted from its AR handshake
DISABLE_AFTER_AR = 5    # the disable is written this many aclk after the held read's AR


class HceReenableBaseTest(HceBaseTest):
    MAX_CYCLES = 120_000

    async def open_queue(self, what: str, **setup):
        """The test's random queue, set up with a 4-entry SQ and CQ (setup: the driver's other
        setup_queue arguments) and watched. Returns the test's random generator and what the
        test names itself (what, with {q} filled in)."""
        env = self.env
        env.mem_agent.mem.set_latency(rd=(5, 30), wr=(5, 30))
        rng = random.Random(self.SEED)
        q = rng.randrange(self.cfg.num_queues)
        await env.driver.setup_queue(q, sq_log2=2, cq_log2=2, irq_mode=True, **setup)
        self.start_watch(q)
        return rng, what.format(q=q)

    async def held_pair_read(self, what: str, rng: random.Random):
        """Two SHA-256 descriptors in SQ entries 0 and 1 with one doorbell, their descriptor
        read held HOLD_CYCLES in the memory; returns them and that read's AR cycle (None on a
        time-out, reported) once DISABLE_AFTER_AR aclk have passed since the AR."""
        env = self.env
        drv = env.driver
        old = self.sha_items(rng, 2)
        self.plan_reads(HOLD_CYCLES)
        await self.submit_and_ring(old)
        ar = await self.wait_read(what)
        if ar is None:
            return old, None
        first, n = self.desc_reads[0][1:]
        if (first, n) != (0, 2):
            env.sb.error(f"{what}: first descriptor read of SQ entries {first}..{first + n - 1}; "
                         f"one read of entries 0..1 expected (one doorbell for both)")
        await aclk_cycles(env.dut.aclk, max(1, ar + DISABLE_AFTER_AR - drv.now()))
        return old, ar

    async def disable_dropping(self, what: str, items):
        """CTRL.enable cleared while no descriptor of the queue has left the queue manager
        (STATUS bits 15:8 read 0), then the items withdrawn."""
        env = self.env
        await env.driver.enable_queue(self.q, False)
        st = await env.csr.qread(self.q, tlm.QREG_STATUS)
        if (st >> 8) & 0xFF:
            env.sb.error(f"{what}: QREG_STATUS 0x{st:08x} right after the disable; no "
                         f"descriptor has left, so bits 15:8 must read 0")
        self.withdraw(items)

    async def reenable_before(self, what: str, rng: random.Random, held_ar: int, note: str):
        """The re-enable, which must come before the read held since held_ar returns; then
        nothing of the queue until the next doorbell, and fresh descriptors complete (note:
        the test's cycles for the log)."""
        en = await self.reenable()
        self.logger.info("%s: %s, re-enable written at cycle %d (%d aclk after the held read's "
                         "AR), the held read returns about cycle %d", what, note, en,
                         en - held_ar, held_ar + HOLD_CYCLES)
        if en >= held_ar + HOLD_CYCLES:
            self.env.sb.error(f"{what}: the re-enable came {en - held_ar} aclk after the held "
                              f"read's AR, not before it returned: case not exercised")
        await self.check_quiet(what, en, held_ar + HOLD_CYCLES + 2_000)
        await self.run_fresh(what, rng)
        await self.wait_done()

    def start_watch(self, q: int):
        env = self.env
        mem = env.mem_agent.mem
        self.q = q
        self.desc_reads = []        # (cycle, first SQ index, descriptors) of q's descriptor reads
        self.hold_next = []         # latency of each next descriptor read of q (None: as set)
        self.read_seen = Event()
        self.withdrawn = []         # expectations software withdrew
        self.bad_writes = []        # (cycle, addr, len) of writes into withdrawn destinations
        self.records = []           # (cycle, sq_idx, status, tag) of records of q
        self.lat_saved = mem.rd_lat
        mem.read_callbacks.insert(0, self._on_read)
        mem.write_callbacks.append(self._on_write)
        env.driver.record_observers.append(self._on_record)

    def _on_read(self, rid, addr, beats, cycle):
        if (rid >> 4) != 1 or (rid & 0xF) != self.q:
            return
        mem = self.env.mem_agent.mem
        qm = self.env.model.queues[self.q]
        first = (addr - qm.sq_base) // tlm.DESC_BYTES
        self.desc_reads.append((cycle, first, beats * mem.beat_bytes // tlm.DESC_BYTES))
        # The burst's latency was drawn before the callbacks: the next one's is set here.
        if self.hold_next:
            lat = self.hold_next.pop(0)
            mem.rd_lat = self.lat_saved if lat is None else (lat, lat)
        else:
            mem.rd_lat = self.lat_saved
        self.read_seen.set()

    def plan_reads(self, *lats):
        """Latencies of the next descriptor reads of the queue (None: the normal latency)."""
        mem = self.env.mem_agent.mem
        lats = list(lats)
        first = lats.pop(0)
        mem.rd_lat = self.lat_saved if first is None else (first, first)
        self.hold_next = lats

    def _on_write(self, awid, writes, resp, cycle):
        """One entry per write burst and withdrawn destination it touches (guards included)."""
        for exp in self.withdrawn:
            hit = [(a, len(d)) for a, d in writes
                   if a < exp.dst_guard_hi and exp.dst_guard_lo < a + len(d)]
            if hit:
                lo = min(a for a, _ in hit)
                hi = max(a + n for a, n in hit)
                self.bad_writes.append((cycle, lo, hi - lo, exp.sq_idx))

    def _on_record(self, q, cpl, cycle):
        if q == self.q:
            self.records.append((cycle, cpl.sq_idx, cpl.status, cpl.tag))

    def sha_items(self, rng: random.Random, count: int):
        items = []
        for _ in range(count):
            it = make_item(rng, self.q, "sha256", rng.randint(1, 300))
            it.out_len = 0
            items.append(it)
        return items

    async def submit_and_ring(self, items):
        """The descriptors into the SQ, then one doorbell for all of them (one read)."""
        drv = self.env.driver
        for it in items:
            await drv.submit(it, ring=False)
        self.read_seen.clear()
        drv.ring_doorbell(self.q)

    async def wait_read(self, what: str, limit: int = 5_000):
        """The cycle of the next descriptor read of the queue (None on time-out, reported)."""
        n = len(self.desc_reads)
        if not await wait_until(self.env, lambda: len(self.desc_reads) > n, limit, step=1):
            self.env.sb.error(f"{what}: no descriptor read of q{self.q} within {limit} cycles")
            return None
        return self.desc_reads[n][0]

    def withdraw(self, items):
        """Software gives the descriptors up: no record and no write may come for them."""
        env = self.env
        for it in items:
            exp = it.expect
            env.model.queues[self.q].outstanding.pop(exp.sq_idx, None)
            env.sb.live.pop((self.q, exp.sq_idx), None)
            self.withdrawn.append(exp)

    async def reenable(self):
        """SQ_TAIL = 0, CQ_HEAD = 0 (software's own ring indices with them; the CQ ring cleared,
        as the re-enabled queue writes its first record to entry 0 with phase 1), then CTRL
        with the enable, the same policy and weight. Returns the cycle after the enable's
        write."""
        env = self.env
        drv = env.driver
        q = self.q
        qm = env.model.queues[q]
        sw = drv.qs[q]
        await env.csr.qwrite(q, tlm.QREG_SQ_TAIL, 0)
        await env.csr.qwrite(q, tlm.QREG_CQ_HEAD, 0)
        env.mem_agent.fill(qm.cq_base, qm.cq_size * tlm.CPL_BYTES, 0)
        qm.configure(qm.sq_base, qm.cq_base, qm.sq_log2, qm.cq_log2, qm.halt_policy, qm.weight)
        qm.enabled = False
        sw.sq_tail_abs = 0
        sw.doorbell_written_abs = 0
        sw.cq_head_abs = 0
        await drv.enable_queue(q, True)
        return env.driver.now()

    async def check_quiet(self, what: str, enable_cycle: int, until_cycle: int):
        """Nothing of the queue between the re-enable and until_cycle (past the held read's
        return): no descriptor read, no write into a withdrawn destination, no record."""
        env = self.env
        sb = env.sb
        wait = until_cycle - env.driver.now()
        if wait > 0:
            await aclk_cycles(env.dut.aclk, wait)
        late = [r for r in self.desc_reads if r[0] >= enable_cycle]
        for cycle, first, n in late:
            sb.error(f"{what}: descriptor read of q{self.q} SQ entries {first}..{first + n - 1} "
                     f"{cycle - enable_cycle} aclk after the re-enable, with SQ_TAIL 0 and no "
                     f"doorbell since")
        for cycle, a, n, idx in self.bad_writes:
            sb.error(f"{what}: write at 0x{a:x}+{n} into the destination of the withdrawn "
                     f"descriptor at SQ index {idx} (cycle {cycle})")
        for cycle, idx, status, tag in (r for r in self.records if r[0] >= enable_cycle):
            sb.error(f"{what}: record of q{self.q} (SQ index {idx}, status "
                     f"{tlm.STATUS_NAME.get(status, hex(status))}, tag 0x{tag:08x}) at cycle "
                     f"{cycle}, after the re-enable and before any doorbell")
        st = await env.csr.qread(self.q, tlm.QREG_STATUS)
        if st & 1:
            sb.error(f"{what}: q{self.q} halted after the re-enable (QREG_STATUS 0x{st:08x}); "
                     f"the ring reset clears HALT")
        head = await env.csr.qread(self.q, tlm.QREG_SQ_HEAD)
        if head:
            sb.error(f"{what}: SQ_HEAD reads {head} after the ring reset; 0 expected")
        self.logger.info("%s: %d descriptor reads of q%d after the re-enable, %d writes into "
                         "withdrawn destinations, %d records since, STATUS 0x%08x, SQ_HEAD %d",
                         what, len(late), self.q, len(self.bad_writes),
                         sum(r[0] >= enable_cycle for r in self.records), st, head)

    async def run_fresh(self, what: str, rng: random.Random, count: int = 2):
        """Fresh SHA-256 descriptors from SQ index 0 with one doorbell: they complete and their
        destinations hold hashlib's digests."""
        env = self.env
        sb = env.sb
        self.records.clear()
        items = self.sha_items(rng, count)
        await self.submit_and_ring(items)
        if not await wait_until(env, lambda: all(item_done(env, it) for it in items), 20_000):
            left = [it.sq_idx for it in items if not item_done(env, it)]
            sb.error(f"{what}: fresh descriptors at SQ indices {left} did not complete after the "
                     f"doorbell")
            self.withdraw([it for it in items if not item_done(env, it)])
            return
        for it in items:
            exp = it.expect
            want = hashlib.sha256(it.msg).digest()
            got = env.mem_agent.read(exp.dst_buf, len(want))
            if got != want:
                sb.error(f"{what}: SQ index {it.sq_idx}: destination {got.hex()}, hashlib "
                         f"SHA-256 {want.hex()}")
        idx = sorted(r[1] for r in self.records)
        if idx != list(range(count)):
            sb.error(f"{what}: records of SQ indices {idx} after the doorbell; "
                     f"{list(range(count))} expected")
