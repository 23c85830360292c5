"""test_cq_reopen: a failed completion-record write closes its CQ, and a QCMD restart reopens
it at CQ_TAIL with the phase of that entry's pass (completion-writer specification,
"Record-write errors").

Queue 0 (8-entry CQ) completes a few jobs, then an SLVERR is placed on the record write at its
CQ tail and a group of short jobs is submitted with a long write latency, so that records of
the queue are in flight behind the failing one. Checks: the queue halts, CQ_TAIL stays at the
failed record's entry, each lost completion leaves one record-write error record (WRITE_BUS,
address 0xFFFF) and none of them is taken from the CQ. Software then follows the recovery of the
specification: it takes the records up to CQ_TAIL, writes the entries from CQ_TAIL to
CQ_TAIL + 3 with the phase it does not expect there, sets CQ_HEAD to CQ_TAIL and restarts. The
jobs after the restart (twice around the ring) must give correct records from CQ_TAIL on with
the phase of each pass, CQ_TAIL must follow them, and queue 1 runs random traffic throughout.
"""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs
from hce_seq_random import HceSeqRandom
from hce_timing import aclk_cycles

CQ_LOG2 = 3
CPL_PER_QUEUE = 4


@pyuvm.test()
class test_cq_reopen(HceBaseTest):
    SEED = 1818
    MAX_CYCLES = 400_000

    async def body(self):
        env = self.env
        drv = env.driver
        sb = env.sb
        mem = env.mem_agent.mem
        rng = random.Random(self.SEED)
        q = 0
        qm = env.model.queues[q]
        await drv.setup_queue(q, sq_log2=4, cq_log2=CQ_LOG2, irq_mode=True)
        bg = None
        if self.cfg.num_queues > 1:
            await drv.setup_queue(1, sq_log2=3, cq_log2=3, irq_mode=False)
            bg = HceSeqRandom("bg1", queue=1, count=8 if self.small else 16, max_len=1500,
                              rng=rng)

        # 1. a few clean jobs: the tail is inside the first pass
        first = [self._short(rng, q) for _ in range(5)]
        await self.run_seqs([HceSeqJobs("first", items=first, rng=rng)])
        await self.wait_done()

        # 2. SLVERR on the record at the tail, records of the queue in flight behind it
        fail_abs = qm.cq_written_abs
        slot_addr = qm.cq_slot_addr(fail_abs)
        err = tlm.HceErrRange(slot_addr, slot_addr + tlm.CPL_BYTES, 2, on_read=False,
                              on_write=True)
        env.model.add_err_range(err)
        mem.set_latency(rd=(4, 20), wr=(150, 200))
        lost = [self._short(rng, q) for _ in range(CPL_PER_QUEUE)]
        for it in lost:
            it.irq = False
        env.watchdog.paused = True
        await self.run_seqs([HceSeqJobs("lost", items=lost, rng=rng)])
        for _ in range(400):
            st = await env.csr.qread(q, tlm.QREG_STATUS)
            if drv.failed_record_writes and (st & 1) and not (st >> 8) & 0xFF:
                break
            await aclk_cycles(env.dut.aclk, 25)
        env.model.err_ranges.remove(err)
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        if not drv.failed_record_writes:
            sb.error("the failing record write was never attempted")
            env.watchdog.paused = False
            return
        st = await env.csr.qread(q, tlm.QREG_STATUS)
        if not st & 1 or (st >> 8) & 0xFF:
            sb.error(f"after the failed record write: QREG_STATUS 0x{st:08x} (halted and no "
                     f"completion outstanding expected)")
        tail = await env.csr.qread(q, tlm.QREG_CQ_TAIL)
        if tail != fail_abs % qm.cq_size:
            sb.error(f"CQ_TAIL {tail} after the failed record write; "
                     f"{fail_abs % qm.cq_size} (the failed record's entry) expected")
        await aclk_cycles(env.dut.aclk, 200)   # the consumer has taken what is in memory
        sw = drv.qs[q]
        if sw.cq_head_abs != fail_abs:
            sb.error(f"software took {sw.cq_head_abs - fail_abs} records past the failed one "
                     f"(CQ head {sw.cq_head_abs}, failed entry {fail_abs})")
        # every completion of the group is lost and logged with the record-write marker
        marked = await self._drain_log(q)
        want = sorted(it.sq_idx for it in lost)
        if sorted(marked) != want:
            sb.error(f"record-write error records for sq_idx {sorted(marked)}; {want} expected "
                     f"(one per completion released while the CQ was closed)")
        for it in lost:
            qm.outstanding.pop(it.sq_idx, None)
            sb.live.pop((q, it.sq_idx), None)
        self.logger.info("record write at CQ index %d failed; %d records of the queue were in "
                         "memory behind it", fail_abs, len(qm.cq_written_set))

        # 3. recovery: invalidate the failed entry and the ones issued behind it, restart
        for k in range(CPL_PER_QUEUE):
            idx = fail_abs + k
            stale = bytearray(tlm.CPL_BYTES)
            stale[7] = 1 - qm.phase_of(idx, qm.cq_size)
            env.mem_agent.write(qm.cq_slot_addr(idx), bytes(stale))
        qm.cq_written_set = {i for i in qm.cq_written_set if i < fail_abs}
        await env.csr.qwrite(q, tlm.QREG_CQ_HEAD, fail_abs % qm.cq_size)
        await drv.restart_queue(q)
        env.watchdog.paused = False

        # 4. correct records from the tail on, twice around the ring
        after = [self._short(rng, q) for _ in range(2 * qm.cq_size + 3)]
        seqs = [HceSeqJobs("after", items=after, rng=rng)]
        if bg is not None:
            seqs.append(bg)
        await self.run_seqs(seqs)
        await self.wait_done()
        st = await env.csr.qread(q, tlm.QREG_STATUS)
        if st & 1:
            sb.error(f"q{q} still halted after the restart (QREG_STATUS 0x{st:08x})")
        if qm.cq_written_abs != fail_abs + len(after):
            sb.error(f"{qm.cq_written_abs - fail_abs} records written after the restart, "
                     f"{len(after)} expected from CQ index {fail_abs}")
        tail = await env.csr.qread(q, tlm.QREG_CQ_TAIL)
        if tail != (fail_abs + len(after)) % qm.cq_size:
            sb.error(f"CQ_TAIL {tail} after the restart's jobs; "
                     f"{(fail_abs + len(after)) % qm.cq_size} expected")
        self.logger.info("after the restart: %d records from CQ index %d, CQ_TAIL %d",
                         len(after), fail_abs, tail)

    @staticmethod
    def _short(rng, q):
        it = make_item(rng, q, rng.choice(("sha256", "sha512", "sha3_256")),
                       rng.randint(0, 150))
        return it

    async def _drain_log(self, q):
        """Pop the error log; return the SQ indices of queue q's record-write error records."""
        env = self.env
        marked = []
        st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
        if (st >> 8) & 1:
            env.sb.error(f"error log overflowed (0x{st:08x})")
        for _ in range(st & 0xFF):
            d0 = await env.csr.read(tlm.REG_ERRLOG_DATA0)
            d1 = await env.csr.read(tlm.REG_ERRLOG_DATA1)
            d2 = await env.csr.read(tlm.REG_ERRLOG_DATA2)
            await env.csr.write(tlm.REG_ERRLOG_POP, 1)
            rec = tlm.HceTlm.errlog_fields(d0, d1, d2)
            if rec["queue"] != q:
                continue
            if rec["status"] == tlm.ST_WRITE_BUS and \
                    rec["addr"] == tlm.HceTlm.RECORD_WRITE_MARKER:
                marked.append(rec["sq_idx"])
            else:
                env.sb.error(f"unexpected error-log record {rec}")
        await env.csr.write(tlm.REG_INTR_RAW, 1 << tlm.INTR_ERR_BIT)
        return marked
