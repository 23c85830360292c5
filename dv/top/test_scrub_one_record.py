"""test_scrub_one_record: one error-log record for a double-bit word that a scrubber finds before
a job reads it (registers page, Error log; common cells page, scrub controller report rule).

Context store: a session saves its first part, then an update with a double-bit injection armed
(the flip lands in a word the update writes; no other traffic). Scrubbing is enabled until
CORR_CNT[RAM_CTX] shows the scrubber's uncorrectable read (+1), then disabled: the error log
stays empty (the find is held). Every core runs a one-shot job (no residency), then the LAST
part restores the context: CTX_ECC (detail = slot, no output), the slot invalid, +1
uncorrectable, and exactly one record, the job's (status, queue, SQ index, tag, RAM_CTX,
detail). A further scrub pass over the invalid slot adds no record and no count.

Context store, no job: the same flip in a second session; the scrubber holds it (+1, no
record); software invalidates the slot (CTX_INVALIDATE); the next scrub read finds the word
without live content and writes the one no-job record: CTX_ECC, RAM_CTX, no-job flag, SQ index
0xFFFF, queue 0, tag 0, a word address inside the slot; no further record on the next pass.

Descriptor buffer: a HALT queue is halted by a DESC_INVALID job (its record drained); a target
descriptor is submitted with a double-bit injection armed, so the prefetch writes the flip into
the buffer, where the descriptor waits while the queue is halted. Scrubbing runs until
CORR_CNT[RAM_DESC_BUF] shows the find (+1), with no record; the restart launches the target:
DESC_ECC (tag 0), the queue halts again, and exactly one record, the job's. Two further scrub
finds of the word (it stays in the buffer, written once) add no record (the job-seen word).
Then the queue is restarted and a clean job completes on it.

Every scrub phase polls the counter, so each count is exact; the scrub interval is chosen so
that one pass over the RAM takes about 4,096 cycles of its clock."""

import random

import pyuvm

import hce_tlm as tlm
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_bulk import make_item
from hce_timing import aclk_cycles


@pyuvm.test()
class test_scrub_one_record(HceLaneBaseTest):
    SEED = 4711
    MAX_CYCLES = 900_000

    async def main(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 20), wr=(4, 20))
        self.rng = random.Random(self.SEED)
        self.qh, self.qc = 0, 1 % self.cfg.num_queues
        await env.driver.setup_queue(self.qh, sq_log2=3, cq_log2=3, halt_policy=True)
        if self.qc != self.qh:
            await env.driver.setup_queue(self.qc, sq_log2=4, cq_log2=4)
        for q in range(2, self.cfg.num_queues):
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3)
        await self.clear_counters()
        self.err_first = 0
        feat = await env.csr.read(tlm.REG_FEATURE)
        if feat >> tlm.FEAT_SESSIONS & 1 and feat >> tlm.FEAT_SCRUB_ENG & 1:
            env.model.sessions_supported = True
            await self.ctx_job_row()
            await self.ctx_no_job_row()
        else:
            env.sb.error(f"FEATURE 0x{feat:08x}: no sessions or no engine-domain scrubbing, so "
                         f"the context-store rows cannot run")
        if feat >> tlm.FEAT_SCRUB_BUS & 1:
            await self.desc_row()
        else:
            env.sb.error(f"FEATURE 0x{feat:08x}: no bus-domain scrubbing, so the "
                         f"descriptor-buffer row cannot run")

    # -- helpers ------------------------------------------------------------------------------
    def ctx_part(self, q, slot, flags, length):
        it = make_item(self.rng, q, "sha256", length)
        it.out_len = 0
        it.session_flags = flags
        it.ctx_slot = slot
        return it

    async def ctx_flood(self, q):
        """One-shot SHA3-512 jobs until every core has taken one (no residency record)."""
        flood = [make_item(self.rng, (q + 1 + i) % self.cfg.num_queues, "sha3_512",
                           self.rng.randint(500, 900))
                 for i in range(2 * self.cfg.num_cores + 1)]
        for it in flood:
            await self.env.driver.submit(it)
        await self.wait_until(lambda: all(self.lanemon.runs.get(it.tag) for it in flood),
                              40_000)
        await self.wait_done()

    async def uncorr_count(self, ram):
        return (await self.read_counter(ram))[1]

    async def scrub_until_count(self, ram, depth, what, finds=1, limit=60_000):
        """Scrub (interval for about 4,096 RAM cycles per pass) until the RAM's uncorrectable
        counter has risen by finds, then stop scrubbing. Returns False on a time-out."""
        env = self.env
        interval = max(1, 4096 // depth)
        base = await self.uncorr_count(ram)
        env.watchdog.paused = True
        await env.csr.write(tlm.REG_SCRUB_CTRL, 1 | (interval << 16))
        waited, ok = 0, False
        while waited < limit:
            got = await self.uncorr_count(ram)
            if got - base >= finds:
                ok = got - base == finds
                break
            await aclk_cycles(env.dut.aclk, 32)
            waited += 48
        await env.csr.write(tlm.REG_SCRUB_CTRL, tlm.SCRUB_CTRL_RESET)
        env.watchdog.paused = False
        got = await self.uncorr_count(ram)
        if got - base != finds:
            env.sb.error(f"{what}: the uncorrectable count of {tlm.RAM_NAME[ram]} rose by "
                         f"{got - base}, {finds} scrub finds expected")
        self.ras.uncorr[ram] += got - base
        return ok

    async def scrub_pass(self, depth, passes=1):
        """Scrub for the given number of passes (about 4,096 eclk each) and stop."""
        env = self.env
        interval = max(1, 4096 // depth)
        env.watchdog.paused = True
        await env.csr.write(tlm.REG_SCRUB_CTRL, 1 | (interval << 16))
        await aclk_cycles(env.dut.aclk, passes * (interval * depth * 5) // 4 + 400)
        await env.csr.write(tlm.REG_SCRUB_CTRL, tlm.SCRUB_CTRL_RESET)
        env.watchdog.paused = False

    async def log_count(self):
        return (await self.env.csr.read(tlm.REG_ERRLOG_STATUS)) & 0xFF

    async def expect_empty_log(self, what):
        n = await self.log_count()
        if n:
            self.env.sb.error(f"{what}: the error log holds {n} records, none expected (the "
                              f"scrubber's find is held while a job may still read the word)")

    async def pop_record(self):
        env = self.env
        d0 = await env.csr.read(tlm.REG_ERRLOG_DATA0)
        d1 = await env.csr.read(tlm.REG_ERRLOG_DATA1)
        d2 = await env.csr.read(tlm.REG_ERRLOG_DATA2)
        await env.csr.write(tlm.REG_ERRLOG_POP, 1)
        return tlm.HceTlm.errlog_fields(d0, d1, d2)

    # -- rows ---------------------------------------------------------------------------------
    async def ctx_job_row(self):
        env = self.env
        sb = env.sb
        drv = env.driver
        name = "context store, scrub find then the job's restore"
        q = self.qc
        slot = 0
        depth = self.cfg.num_contexts * tlm.CTX_SLOT_WORDS
        await drv.submit(self.ctx_part(q, slot, tlm.FLAG_FIRST, self.rng.randint(64, 300)))
        await self.wait_done()
        await self.inject(tlm.RAM_CTX, self.rng.randrange(64), 64 + self.rng.randrange(8),
                          dbl=True)
        await drv.submit(self.ctx_part(q, slot, 0, self.rng.randint(1, 200)))
        if not await self.wait_fired(name):
            return
        env.model.ctx.flip(slot, double=True)
        await self.wait_done()
        await self.scrub_until_count(tlm.RAM_CTX, depth, name)
        await self.expect_empty_log(f"{name}: after the scrub find")
        await self.ctx_flood(q)
        target = self.ctx_part(q, slot, tlm.FLAG_LAST, self.rng.randint(0, 100))
        await drv.submit(target)
        await self.wait_done()
        self.ras.count(tlm.RAM_CTX, uncorr=1)
        if target.expect.status != tlm.ST_CTX_ECC:
            sb.error(f"{name}: the LAST part was predicted "
                     f"{tlm.STATUS_NAME.get(target.expect.status)}, CTX_ECC expected")
        got = await self.read_counter(tlm.RAM_CTX)
        if got != (self.ras.corr[tlm.RAM_CTX], self.ras.uncorr[tlm.RAM_CTX]):
            sb.error(f"{name}: CORR_CNT[RAM_CTX] {got}, expected "
                     f"{(self.ras.corr[tlm.RAM_CTX], self.ras.uncorr[tlm.RAM_CTX])}")
        n = await self.log_count()
        if n != 1:
            sb.error(f"{name}: the error log holds {n} records, exactly one (the job's) "
                     f"expected")
        self.err_first = await self.drain_log(name, self.err_first)
        # The slot is invalid now: a further pass reads no live word, no record, no count.
        base = await self.uncorr_count(tlm.RAM_CTX)
        await self.scrub_pass(depth)
        if await self.uncorr_count(tlm.RAM_CTX) != base:
            sb.error(f"{name}: the scrubber counted the word of the invalidated slot")
        await self.expect_empty_log(f"{name}: a pass after the job's record")
        self.record_perf(f"scrub one record: {name}: one record (the job's CTX_ECC) INFO")

    async def ctx_no_job_row(self):
        env = self.env
        sb = env.sb
        drv = env.driver
        name = "context store, scrub find, slot invalidated unread"
        q = self.qc
        slot = 1 % self.cfg.num_contexts
        depth = self.cfg.num_contexts * tlm.CTX_SLOT_WORDS
        await drv.submit(self.ctx_part(q, slot, tlm.FLAG_FIRST, self.rng.randint(64, 300)))
        await self.wait_done()
        await self.inject(tlm.RAM_CTX, self.rng.randrange(64), 64 + self.rng.randrange(8),
                          dbl=True)
        await drv.submit(self.ctx_part(q, slot, 0, self.rng.randint(1, 200)))
        if not await self.wait_fired(name):
            return
        env.model.ctx.flip(slot, double=True)
        await self.wait_done()
        await self.scrub_until_count(tlm.RAM_CTX, depth, name)
        await self.expect_empty_log(f"{name}: after the scrub find")
        await env.csr.write(tlm.REG_CTX_INVALIDATE, (1 << 31) | slot)
        env.model.ctx.invalidate(slot)
        await aclk_cycles(env.dut.aclk, 50)
        await self.scrub_pass(depth)
        n = await self.log_count()
        if n != 1:
            sb.error(f"{name}: the error log holds {n} records, exactly one (the scrubber's "
                     f"no-job record) expected")
        if n:
            rec = await self.pop_record()
            want = {"status": tlm.ST_CTX_ECC, "ram": tlm.RAM_CTX, "no_job": 1, "queue": 0,
                    "tag": 0, "sq_idx": 0xFFFF}
            bad = {k: rec[k] for k in want if rec[k] != want[k]}
            lo, hi = slot * tlm.CTX_SLOT_WORDS, (slot + 1) * tlm.CTX_SLOT_WORDS
            if bad or not lo <= rec["addr"] < hi:
                sb.error(f"{name}: no-job record {rec}; expected {want} and a word address in "
                         f"{lo}..{hi - 1}")
            for _ in range(n - 1):
                await self.pop_record()
        await self.scrub_pass(depth)
        await self.expect_empty_log(f"{name}: a pass after the no-job record")
        # the invalidated slot: reads of it are dead, so nothing is counted any more
        self.record_perf(f"scrub one record: {name}: one no-job record INFO")

    async def desc_row(self):
        env = self.env
        sb = env.sb
        drv = env.driver
        name = "descriptor buffer, scrub find then the job's launch"
        q = self.qh
        depth = self.cfg.num_queues * self.cfg.prefetch_per_queue
        await self.wait_done()
        stopper = make_item(self.rng, q, "sha256", 10)
        stopper.desc_overrides = {"rsvd0": 1}
        await drv.submit(stopper)
        await self.wait_done()
        await self.wait_halted(q, name)
        self.err_first = await self.drain_log(f"{name}: the halting DESC_INVALID",
                                              self.err_first)
        base_corr, base_unc = await self.read_counter(tlm.RAM_DESC_BUF)
        await self.inject(tlm.RAM_DESC_BUF, self.rng.randrange(8), 8 + self.rng.randrange(56),
                          dbl=True)
        target = make_item(self.rng, q, "sha256", self.rng.randint(1, 200))
        await drv.submit(target)
        if not await self.wait_fired(name):
            return
        env.model.expect_desc_ecc(target.expect)
        await aclk_cycles(env.dut.aclk, 100)
        if self.done(target):
            sb.error(f"{name}: the target completed while its queue was halted")
        await self.scrub_until_count(tlm.RAM_DESC_BUF, depth, name)
        await self.expect_empty_log(f"{name}: after the scrub find")
        await drv.restart_queue(q)
        if not await self.wait_until(lambda: self.done(target), 40_000):
            sb.error(f"{name}: the target never completed after the restart")
        await self.wait_halted(q, name)
        self.ras.uncorr[tlm.RAM_DESC_BUF] += 1
        got = await self.read_counter(tlm.RAM_DESC_BUF)
        if got != (base_corr, base_unc + 2):
            sb.error(f"{name}: CORR_CNT[RAM_DESC_BUF] {got}, {(base_corr, base_unc + 2)} "
                     f"expected (the scrubber's find and the launch's read)")
        n = await self.log_count()
        if n != 1:
            sb.error(f"{name}: the error log holds {n} records, exactly one (the job's) "
                     f"expected")
        self.err_first = await self.drain_log(name, self.err_first)
        # The word stays in the buffer (written once, so live); the scrubber finds it again
        # twice, and the job-seen word keeps it from a second record.
        await self.scrub_until_count(tlm.RAM_DESC_BUF, depth, f"{name}: after the job",
                                     finds=2)
        await self.expect_empty_log(f"{name}: two finds after the job's record")
        await drv.restart_queue(q)
        clean = make_item(self.rng, q, "sha256", self.rng.randint(1, 300))
        await drv.submit(clean)
        await self.wait_done()
        await self.expect_empty_log(f"{name}: a clean job after the restart")
        self.record_perf(f"scrub one record: {name}: one record (the job's DESC_ECC) INFO")
