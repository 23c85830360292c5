"""test_bus_errors: SLVERR and DECERR on descriptor reads, source and cSHAKE N/S reads and
destination writes give DESC_BUS, DATA_BUS and WRITE_BUS completions (CONTINUE policy: later
jobs of the queue finish), while other queues run random traffic that must finish correctly.
Then a HALT-policy queue: an error halts it, a later descriptor does not start until software
restarts the queue, and then completes. Every error must leave one error-log record (status,
queue, SQ index). Last, an SLVERR on a completion-record write must be logged, raise the error
interrupt and halt the queue."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_seq_bulk import make_item
from hce_seq_bus_errors import HceSeqBusErrors
from hce_seq_jobs import HceSeqJobs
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
        await aclk_cycles(env.dut.aclk, 300)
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
        drv = env.driver
        sb = env.sb
        # switch the (idle) queue to the HALT policy, keeping its rings and indices
        env.model.queues[q].halt_policy = True
        await drv.enable_queue(q)
        good = make_item(rng, q, "sha256", 100)
        bad = make_item(rng, q, "sha3_256", 600)
        bad.err_kind = "src"
        await self.run_seqs([HceSeqJobs("halt_a", items=[good, bad], rng=rng)])
        await self.wait_done()
        halted = False
        for _ in range(50):
            st = await env.csr.qread(q, tlm.QREG_STATUS)
            if st & 1:
                halted = True
                break
            await aclk_cycles(env.dut.aclk, 10)
        if not halted:
            sb.error(f"q{q}: HALT policy, DATA_BUS completion seen, but QREG_STATUS.halted "
                     f"never set")
        late = make_item(rng, q, "sha512", 300)
        await self.run_seqs([HceSeqJobs("halt_b", items=[late], rng=rng)])
        env.watchdog.paused = True
        await aclk_cycles(env.dut.aclk, 3000)
        env.watchdog.paused = False
        if late.expect is None:
            sb.error(f"q{q}: the descriptor for after the halt was never submitted")
        elif (q, late.sq_idx) not in sb.live:
            sb.error(f"q{q}: a descriptor submitted after the queue halted completed before "
                     f"the restart")
        await drv.restart_queue(q)
        await self.wait_done()
        st = await env.csr.qread(q, tlm.QREG_STATUS)
        if st & 1:
            sb.error(f"q{q}: still halted after restart (QREG_STATUS 0x{st:08x})")

    async def check_error_log(self):
        """Each non-OK completion leaves one error-log record with its status, queue, SQ
        index, tag and detail (the completion writer's specification)."""
        env = self.env
        sb = env.sb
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
