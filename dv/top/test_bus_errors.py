"""test_bus_errors: SLVERR and DECERR on descriptor reads, source and cSHAKE N/S reads and
destination writes give DESC_BUS, DATA_BUS and WRITE_BUS completions (CONTINUE policy: later
jobs of the queue finish), while other queues run random traffic that must finish correctly.
Erroring read beats carry random non-zero data, and descriptor reads err on every beat, on the
tag's beat only, or on two later beats only: a DESC_BUS record and its error-log record must
carry tag 0 and the exact SQ index, with the first error response as detail.

Then a HALT-policy queue, twice. (A) A DATA_BUS job with short jobs behind it in the SQ: the
jobs launched before its completion reached the queue manager may run (at most
DISPATCH_WINDOW - 1), the others stay in the SQ; once the queue holds no job in flight, SQ_HEAD
is the first descriptor without a completion, and nothing completes while the queue stays
halted. (B) A DESC_BUS descriptor with jobs behind it and one more submitted after the halt:
nothing behind a direct error completion leaves, SQ_HEAD is the descriptor after it. After each
restart the held descriptors are read again and complete. Every error must leave one error-log
record (status, queue, SQ index, tag, detail). Last, an SLVERR on a completion-record write
must be logged, raise the error interrupt and halt the queue. The error log is read only once
the engine has taken the BRESP of every record written so far: a job's error record is written
at its record's BRESP (write DMA page), which comes after software may have taken the record,
and the record-write error record at the failing BRESP."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_seq_bulk import make_item
from hce_seq_bus_errors import HceSeqBusErrors
from hce_seq_jobs import HceSeqJobs
from hce_seq_qctl import ERR_IRQ_EDGES, wait_records_logged
from hce_seq_random import HceSeqRandom
from hce_timing import aclk_cycles


@pyuvm.test()
class test_bus_errors(HceBaseTest):
    SEED = 404
    MAX_CYCLES = 600_000

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 50), wr=(4, 50))
        mem.set_backpressure(0.15, 0.15, 0.15, 0.15, 0.15)
        mem.reorder = True
        mem.set_error_read_data(True, seed=self.SEED)
        mem.start_b_tracking()
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3, irq_mode=(q % 2 == 1))
        seqs = []
        if nq >= 4:
            seqs.append(HceSeqBusErrors("err_desc", queue=0, kinds=("desc",), rng=rng))
            seqs.append(HceSeqBusErrors("err_src", queue=1, kinds=("src", "aux"), rng=rng))
            seqs.append(HceSeqBusErrors("err_dst", queue=2, kinds=("dst",), rng=rng))
            for q in range(3, nq):
                seqs.append(HceSeqRandom(f"bg{q}", queue=q, count=6, max_len=2000, rng=rng))
        else:
            seqs.append(HceSeqBusErrors("err_all", queue=0, rng=rng, good_between=1,
                                        kinds=("desc", "src", "aux", "dst")))
            for q in range(1, nq):
                seqs.append(HceSeqRandom(f"bg{q}", queue=q, count=6, max_len=1500, rng=rng))
        await self.run_seqs(seqs)
        await self.wait_done()
        await self.halt_and_restart(nq - 1, rng)
        await self.check_error_log()
        await self.record_write_error(0, rng)

    async def record_write_error(self, q, rng):
        """SLVERR on a completion-record write: the error is logged, the error interrupt
        rises and the queue halts (the record is lost; the queue is left halted)."""
        env = self.env
        drv = env.driver
        sb = env.sb
        qm = env.model.queues[q]
        await env.csr.write(tlm.REG_INTR_RAW, 1 << tlm.INTR_ERR_BIT)
        slot_addr = qm.cq_slot_addr(qm.cq_written_abs)
        rng_err = tlm.HceErrRange(slot_addr, slot_addr + tlm.CPL_BYTES, 2, on_read=False,
                                  on_write=True)
        env.model.add_err_range(rng_err)
        job = make_item(rng, q, "sha256", 64)
        job.irq = False
        await self.run_seqs([HceSeqJobs("rec_err", items=[job], rng=rng)])
        env.watchdog.paused = True
        for _ in range(200):
            if drv.failed_record_writes:
                break
            await aclk_cycles(env.dut.aclk, 25)
        env.model.err_ranges.remove(rng_err)
        if not drv.failed_record_writes:
            sb.error("record-write error case: the record write was never attempted")
            env.watchdog.paused = False
            return
        # the failing BRESP closes the CQ, halts the queue and logs the record-write error; the
        # error interrupt is up ERR_IRQ_EDGES after that handshake
        await wait_records_logged(env, "record-write error", edges=ERR_IRQ_EDGES)
        raw = await env.csr.read(tlm.REG_INTR_RAW)
        if not (raw >> tlm.INTR_ERR_BIT) & 1 or not int(env.dut.irq_err_o.value):
            sb.error(f"record-write error: error interrupt not raised (INTR_RAW 0x{raw:08x}, "
                     f"irq_err_o {env.dut.irq_err_o.value})")
        st = await env.csr.qread(q, tlm.QREG_STATUS)
        if not st & 1:
            sb.error(f"record-write error: q{q} not halted (QREG_STATUS 0x{st:08x})")
        tail = await env.csr.qread(q, tlm.QREG_CQ_TAIL)
        if tail != qm.cq_written_abs % qm.cq_size:
            sb.error(f"record-write error: CQ_TAIL {tail} moved (the failed record's slot is "
                     f"{qm.cq_written_abs % qm.cq_size})")
        log = await env.csr.read(tlm.REG_ERRLOG_STATUS)
        found = False
        for _ in range(log & 0xFF):
            d0 = await env.csr.read(tlm.REG_ERRLOG_DATA0)
            d1 = await env.csr.read(tlm.REG_ERRLOG_DATA1)
            d2 = await env.csr.read(tlm.REG_ERRLOG_DATA2)
            await env.csr.write(tlm.REG_ERRLOG_POP, 1)
            rec = tlm.HceTlm.errlog_fields(d0, d1, d2)
            if rec["queue"] == q and rec["sq_idx"] == job.sq_idx:
                found = True
                if rec["status"] != tlm.ST_WRITE_BUS or rec["tag"] != job.tag or \
                        rec["addr"] != tlm.HceTlm.RECORD_WRITE_MARKER:
                    sb.error(f"record-write error: log record {rec}; status WRITE_BUS, tag "
                             f"0x{job.tag:08x} and address 0xFFFF expected")
        if not found:
            sb.error(f"record-write error: no error-log record for q{q} sq_idx {job.sq_idx}")
        # the job's record is lost by design: drop its expectation
        qm.outstanding.pop(job.sq_idx, None)
        sb.live.pop((q, job.sq_idx), None)
        env.watchdog.paused = False

    async def halt_and_restart(self, q, rng):
        env = self.env
        # switch the (idle) queue to the HALT policy, keeping its rings and indices
        env.model.queues[q].halt_policy = True
        await env.driver.enable_queue(q)
        # (A) an error the engine reports at completion: a window of jobs may still run
        good = make_item(rng, q, "sha256", 100)
        bad = make_item(rng, q, "sha3_256", 600)
        bad.err_kind = "src"
        behind = [self._short_item(rng, q) for _ in range(4)]
        await self.halt_case("A (DATA_BUS)", q, [good, bad] + behind, bad, [],
                             max_behind=self.cfg.dispatch_window - 1)
        # (B) a direct error completion: nothing behind it leaves, not even a descriptor
        # submitted after the halt
        bad = make_item(rng, q, "sha256", 300)
        bad.err_kind = "desc"
        bad.err_resp = 3
        bad.err_desc_beats = "tag_beat"
        behind = [self._short_item(rng, q) for _ in range(3)]
        await self.halt_case("B (DESC_BUS)", q, [bad] + behind, bad,
                             [self._short_item(rng, q)], max_behind=0)

    @staticmethod
    def _short_item(rng, q):
        it = make_item(rng, q, rng.choice(("sha256", "sha512", "sha3_256", "shake128")),
                       rng.randint(0, 200))
        it.out_len = min(it.out_len, 64) if it.alg == "shake128" else it.out_len
        return it

    def _done(self, q, item) -> bool:
        """The item's record has been popped and checked (its expectation left the model)."""
        return item.expect is not None and \
            self.env.model.queues[q].outstanding.get(item.sq_idx) is not item.expect

    async def _wait_until(self, cond, limit, step=16):
        waited = 0
        while not cond():
            if waited >= limit:
                return False
            await aclk_cycles(self.env.dut.aclk, step)
            waited += step
        return True

    async def halt_case(self, name, q, items, bad, late, max_behind):
        """Submit items (bad among them) on the HALT-policy queue q; after bad's error record
        the queue must halt, at most max_behind of the items after bad may complete, SQ_HEAD
        must name the first descriptor without a completion once no job is in flight, and
        nothing may complete while halted (late items are submitted after the halt). Then
        restart: every held descriptor completes."""
        env = self.env
        drv = env.driver
        sb = env.sb
        qm = env.model.queues[q]
        sw = drv.qs[q]
        await self.run_seqs([HceSeqJobs(f"halt_{name[0]}", items=items, rng=random.Random(1))])
        env.watchdog.paused = True
        try:
            if not await self._wait_until(lambda: self._done(q, bad), 60_000):
                sb.error(f"q{q} halt case {name}: the failing job never completed")
                return
            halted = False
            for _ in range(100):
                st = await env.csr.qread(q, tlm.QREG_STATUS)
                if st & 1:
                    halted = True
                    break
                await aclk_cycles(env.dut.aclk, 10)
            if not halted:
                sb.error(f"q{q} halt case {name}: HALT policy, error completion seen, but "
                         f"QREG_STATUS.halted never set")
            if late:
                await self.run_seqs([HceSeqJobs(f"late_{name[0]}", items=late,
                                                rng=random.Random(2))])
                await self._wait_until(lambda: all(it.expect is not None for it in late),
                                       5_000)
            # jobs launched in the window finish; then nothing may move until the restart
            st = 0
            for _ in range(400):
                st = await env.csr.qread(q, tlm.QREG_STATUS)
                if not (st >> 8) & 0xFF:
                    break
                await aclk_cycles(env.dut.aclk, 25)
            if (st >> 8) & 0xFF:
                sb.error(f"q{q} halt case {name}: jobs still in flight 10,000 cycles after the "
                         f"halt (QREG_STATUS 0x{st:08x})")
            await aclk_cycles(env.dut.aclk, 1500)   # the consumer pops the last records
            after = items[items.index(bad) + 1:] + late
            done_before = [it for it in after if self._done(q, it)]
            await aclk_cycles(env.dut.aclk, 2000)
            moved = [it for it in after if self._done(q, it) and it not in done_before]
            if moved:
                sb.error(f"q{q} halt case {name}: {len(moved)} descriptors completed while the "
                         f"queue was halted with no job in flight (sq_idx "
                         f"{[it.sq_idx for it in moved]})")
            if len(done_before) > max_behind or any(it in done_before for it in late):
                sb.error(f"q{q} halt case {name}: {len(done_before)} of the descriptors behind "
                         f"the failing one completed before the restart (sq_idx "
                         f"{[it.sq_idx for it in done_before]}); at most {max_behind} may, and "
                         f"none submitted after the halt")
            pending = [it for it in items + late if not self._done(q, it)]
            want = pending[0].sq_idx if pending else sw.doorbell_written_abs % qm.sq_size
            head = await env.csr.qread(q, tlm.QREG_SQ_HEAD)
            if head != want:
                sb.error(f"q{q} halt case {name}: SQ_HEAD {head} while halted with no job in "
                         f"flight; {want} expected (the first descriptor without a "
                         f"completion)")
            self.logger.info("q%d halt case %s: %d of %d behind completed before the restart, "
                             "SQ_HEAD %d", q, name, len(done_before), len(after), head)
        finally:
            env.watchdog.paused = False
        await drv.restart_queue(q)
        await self.wait_done()
        st = await env.csr.qread(q, tlm.QREG_STATUS)
        if st & 1:
            sb.error(f"q{q} halt case {name}: still halted after restart "
                     f"(QREG_STATUS 0x{st:08x})")

    async def check_error_log(self):
        """Each non-OK completion leaves one error-log record with its status, queue, SQ
        index, tag and detail (the completion writer's specification)."""
        env = self.env
        sb = env.sb
        await wait_records_logged(env, "error log", edges=ERR_IRQ_EDGES)
        errs = list(sb.error_completions)
        st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
        entries = st & 0xFF
        overflow = (st >> 8) & 1
        if entries == 0:
            sb.error(f"error log empty after {len(errs)} error completions")
            return
        if not overflow and entries != len(errs):
            sb.error(f"error log holds {entries} records for {len(errs)} error completions")
        unmatched = list(errs)
        for _ in range(entries):
            d0 = await env.csr.read(tlm.REG_ERRLOG_DATA0)
            d1 = await env.csr.read(tlm.REG_ERRLOG_DATA1)
            d2 = await env.csr.read(tlm.REG_ERRLOG_DATA2)
            await env.csr.write(tlm.REG_ERRLOG_POP, 1)
            rec = tlm.HceTlm.errlog_fields(d0, d1, d2)
            match = None
            for k, (exp, cpl) in enumerate(unmatched):
                if exp.queue == rec["queue"] and exp.sq_idx == rec["sq_idx"] and \
                        cpl.status == rec["status"] and cpl.tag == rec["tag"]:
                    match = k
                    break
            if match is None:
                sb.error(f"error-log record {rec} matches no error completion")
                continue
            exp, cpl = unmatched.pop(match)
            for e in env.model.errlog_mismatch(exp, cpl, rec):
                sb.error(f"error-log record of {exp.describe()}: {e}")
        if not overflow:
            for exp, cpl in unmatched:
                sb.error(f"no error-log record for {exp.describe()} [{cpl}]")
        st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
        if st & 0xFF:
            sb.error(f"error log not empty after popping every record (0x{st:08x})")
        if overflow:
            await env.csr.write(tlm.REG_ERRLOG_POP, 1 << 8)
        raw = await env.csr.read(tlm.REG_INTR_RAW)
        if not (raw >> tlm.INTR_ERR_BIT) & 1 or not int(env.dut.irq_err_o.value):
            sb.error(f"error records were logged but the error interrupt is not raised "
                     f"(INTR_RAW 0x{raw:08x}, irq_err_o {env.dut.irq_err_o.value})")
        self.logger.info("error log: %d records (overflow %d), INTR_RAW 0x%08x", entries,
                         overflow, raw)
