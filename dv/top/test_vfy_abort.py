"""test_vfy_abort: the error ends of verified jobs at the top level (datacenter_rot_verify;
doc/units/verify.rst, Ends, One read stream, Compare unit: STATUS, Mismatch).

1. Poison on the shared source read: verified jobs (queue 0, VERIFY policy, CONTINUE; and queue
   3 with the descriptor flag) whose source read gets SLVERR or DECERR end DATA_BUS with no
   output, one error-log record each, beside clean verified and unverified traffic; then a
   double-bit read-buffer flip (RAM_RD_BUF) in a verified job's first source beat on the
   otherwise idle engine: DATA_ECC, no output, one record; a verified HMAC on an empty key
   slot: KEY_EMPTY, no output, one record. (The final status is checked; which run saw the
   error is not visible at the top level.)
2. Queue abort with verified jobs running: long verified jobs on queue 1 (VERIFY policy); the
   abort is written once the monitor has seen a job's primary and copy both taken and the job
   not ended (both runs active). Every job of the queue ends ABORTED or, if its STATUS word was
   already on its way, as predicted; the queue halts, a later descriptor waits until the
   restart and then completes; the other queues finish correctly.
3. Kill in the middle: a verified SHAKE256 job with a 4,000-byte output alone on the engine; once
   both runs are taken and output bytes have been written, a silent state-bank fault
   (INJECT[6]) is armed into the primary's core (row 1) or the copy's core (row 2). The next
   squeeze permutation of that run differs: the compare unit finds a mismatch at a middle word
   while both runs still run, kills them and ends the job ST_FAULT (detail kind 0). Expected
   from the specification and the model: the destination holds a prefix of the model's output
   (whole matched words, at most detail-index words) and nothing else, the record's byte count
   is that prefix, one error-log record (ST_FAULT, RAM_NONE, addr = detail), VFY_FAULT_CNT of
   the primary's core counts one, VFY_FAULT_LAST names both lanes, ERR_CAUSE_FAULT is set; the
   fault fired (INJECT.arm clear).
4. Parity retry of one run: a single-group state-bank parity flip armed into the copy's core:
   the whole job is retried (two attempts, each a primary and a copy) and ends ST_OK with the
   model's digest, written once.
Afterwards verified and unverified jobs on every queue complete correctly (the lanes were
released)."""

import random

import pyuvm
from pyuvm import uvm_factory

import hce_tlm as tlm
from hce_job_item import HceJobItem
from hce_scoreboard import HceScoreboard
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs
from hce_seq_qctl import drain_error_log, item_done, wait_doorbells, wait_until
from hce_timing import aclk_cycles
from hce_vfy_base_test import (ERR_CAUSE_FAULT, EREG_VFY_FAULT_LAST, INJ_SILENT, ST_FAULT,
                               HceVfyBaseTest)
from hce_vfy_monitor import ROLE_COPY, ROLE_PRIMARY
from hce_vfy_scoreboard import HceVfyScoreboard

BG_ALGS = ("sha256", "sha512", "sha3_256", "shake128", "sha224")


@pyuvm.test()
class test_vfy_abort(HceVfyBaseTest):
    SEED = 7272
    MAX_CYCLES = 1_500_000
    STALL_CYCLES = 80_000

    def build_phase(self):
        uvm_factory().set_type_override_by_type(HceScoreboard, HceVfyScoreboard)
        super().build_phase()

    def _bg(self, rng, queues, count, name):
        items = []
        for q in queues:
            for k in range(count):
                it = make_item(rng, q, rng.choice(BG_ALGS), rng.randint(0, 1500))
                items.append(self.mark(it, q in (0, 1, 2), False))
        return items

    async def main(self):
        env = self.env
        rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 40), wr=(4, 30))
        mem.set_backpressure(0.15, 0.15, 0.15, 0.15, 0.15)
        for q in range(8):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4)
        for q in (0, 1, 2):
            await self.set_policy(q, True)
        self.err_first = 0
        await self.poison(rng)
        await self.abort(rng)
        mem.set_backpressure(0, 0, 0, 0, 0)
        self.faults = [await self.fault_count(c) for c in range(self.cfg.num_cores)]
        await self.kill(rng, "primary")
        await self.kill(rng, "copy")
        await self.retry(rng)
        # afterwards: every queue, verified and unverified, all correct
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        items = self._bg(rng, range(8), 3, "after")
        await self.run_seqs([HceSeqJobs(f"after_q{q}", items=[i for i in items if i.queue == q])
                             for q in range(8)])
        await self.wait_done()
        self.note_submitted()

    # -- 1. poison on the shared read ------------------------------------------------------------
    async def poison(self, rng):
        env = self.env
        sb = env.sb
        items = []
        for k, (q, resp, alg) in enumerate(((0, 2, "sha256"), (0, 3, "shake256"),
                                            (3, 2, "sha512"), (3, 3, "sha3_384"),
                                            (0, 2, "sha224"))):
            it = make_item(rng, q, alg, rng.randint(400, 2000))
            it.err_kind, it.err_resp = "src", resp
            items.append(self.mark(it, q == 0, q == 3))
        # a key error on both runs: a verified HMAC on an empty key slot ends KEY_EMPTY
        key_it = HceJobItem("vfy_key_empty")
        key_it.queue = 0
        key_it.op = tlm.OP_HMAC
        key_it.alg = "sha256"
        key_it.key_slot = self.cfg.num_keys - 1
        key_it.msg = rng.randbytes(300)
        self.mark(key_it, True, False)
        items += self._bg(rng, (1, 4, 5), 3, "poison_bg")
        items.append(key_it)
        await self.run_seqs([HceSeqJobs(f"poison_q{q}", items=[i for i in items if i.queue == q])
                             for q in sorted({i.queue for i in items})])
        await self.wait_done()
        self.note_submitted()
        for it in items[:5]:
            if it.expect.status != tlm.ST_DATA_BUS:
                sb.error(f"{it}: poisoned source read predicted {it.expect.status}")
            j = self.vmon.by_tag.get(it.tag)
            roles = sorted(t[3] for t in j[-1].takes) if j else []
            if roles != [ROLE_PRIMARY, ROLE_COPY]:
                sb.error(f"{it}: poisoned verified job ran as roles {roles} (primary and copy "
                         f"expected)")
        if key_it.expect.status != tlm.ST_KEY_EMPTY:
            sb.error(f"{key_it}: predicted {tlm.STATUS_NAME.get(key_it.expect.status)}, "
                     f"KEY_EMPTY expected (model)")
        self.err_first = await drain_error_log(env, self.err_first, "poison on the shared read")
        # an uncorrectable read-buffer error in the verified job's first source beat (the
        # engine otherwise idle, so the armed flip lands there): DATA_ECC, no output
        csr = env.csr
        await aclk_cycles(env.dut.aclk, 300)
        await csr.write(tlm.REG_INJECT_BITS, tlm.inject_bits_word(rng.randrange(8),
                                                                  rng.randrange(8, 64)))
        await csr.write(tlm.REG_INJECT, tlm.inject_word(tlm.RAM_RD_BUF, True, True, 0))
        it = self.mark(make_item(rng, 0, "sha512", rng.randint(500, 1500)), True, False)
        await env.driver.submit(it)
        tlm.expect_poisoned(it.expect, tlm.ST_DATA_ECC, None)
        await self.wait_done()
        v = await csr.read(tlm.REG_INJECT)
        if v & tlm.INJ_ARM:
            sb.error(f"read-buffer double flip never fired (INJECT 0x{v:08x})")
            await csr.write(tlm.REG_INJECT, 0)
        self.note_submitted()
        self.err_first = await drain_error_log(env, self.err_first, "read-buffer double flip")

    # -- 2. queue abort with both runs active ----------------------------------------------------
    def _both_running(self, items):
        for it in items:
            for j in self.vmon.by_tag.get(it.tag, []):
                roles = {t[3] for t in j.takes}
                if j.status is None and ROLE_PRIMARY in roles and ROLE_COPY in roles:
                    return j
        return None

    async def abort(self, rng):
        env = self.env
        sb = env.sb
        drv = env.driver
        qa = 1
        qm = env.model.queues[qa]
        items = []
        for k in range(6):
            alg = rng.choice(("sha512", "shake256", "sha256", "sha3_512"))
            it = make_item(rng, qa, alg, rng.randint(4096, 8192))
            if alg == "shake256":
                it.out_len = rng.randint(500, 2000)
            items.append(self.mark(it, True, False))
        bg = self._bg(rng, (2, 5, 6), 3, "abort_bg")
        await self.run_seqs([HceSeqJobs("abort_q1", items=items)] +
                            [HceSeqJobs(f"abort_bg{q}", items=[i for i in bg if i.queue == q])
                             for q in (2, 5, 6)])
        await wait_doorbells(env, qa)
        hit = None
        if not await wait_until(env, lambda: self._both_running(items) is not None, 60_000,
                                step=4):
            sb.error("queue abort: no verified job of the queue seen with both runs active")
        else:
            hit = self._both_running(items)
        env.watchdog.paused = True
        tail_abs = drv.qs[qa].doorbell_written_abs
        for exp in list(qm.outstanding.values()):
            env.model.expect_abort_or_ok(exp)
        await env.csr.qwrite(qa, tlm.QREG_CMD, 2)
        if not await wait_until(env, lambda: all(item_done(env, it) for it in items), 80_000):
            sb.error(f"queue abort: jobs never completed "
                     f"(sq_idx {[it.sq_idx for it in items if not item_done(env, it)]})")
        env.watchdog.paused = False
        if hit is not None and hit.status != tlm.ST_ABORTED:
            sb.error(f"queue abort: {hit} (both runs active at the abort) ended "
                     f"{tlm.STATUS_NAME.get(hit.status)}, ABORTED expected")
        n_ab = sum(1 for it in items if it.expect.status == tlm.ST_ABORTED)
        self.logger.info("queue abort: %d of %d verified jobs ABORTED; both runs active at "
                         "the abort: %s", n_ab, len(items), hit)
        await aclk_cycles(env.dut.aclk, 200)
        st = await env.csr.qread(qa, tlm.QREG_STATUS)
        if not st & 1:
            sb.error(f"queue abort: q{qa} not halted (QREG_STATUS 0x{st:08x})")
        h = await env.csr.qread(qa, tlm.QREG_SQ_HEAD)
        if h != tail_abs % qm.sq_size:
            sb.error(f"queue abort: SQ_HEAD {h}, {tail_abs % qm.sq_size} expected")
        late = [self.mark(make_item(rng, qa, "sha256", rng.randint(0, 600)), True, False)
                for _ in range(2)]
        await self.run_seqs([HceSeqJobs("abort_late", items=late)])
        await wait_doorbells(env, qa)
        await aclk_cycles(env.dut.aclk, 2000)
        if any(item_done(env, it) for it in late):
            sb.error("queue abort: a descriptor submitted after the abort ran while halted")
        await drv.restart_queue(qa)
        await self.wait_done()
        self.note_submitted()
        self.err_first = await drain_error_log(env, self.err_first, "queue abort")

    # -- 4. parity retry of one run --------------------------------------------------------------
    async def retry(self, rng):
        """A single-group state-bank parity flip in the copy's core (armed on the idle engine,
        core 1 runs the copy): the copy's run ends ST_RETRY, the whole job is placed again (a
        primary and a copy per attempt, hce_vfy_monitor) and ends ST_OK with the model's
        digest, written once."""
        env = self.env
        sb = env.sb
        csr = env.csr
        await aclk_cycles(env.dut.aclk, 300)
        await csr.write(tlm.REG_INJECT_BITS, tlm.inject_bits_word(rng.randrange(17),
                                                                  rng.randrange(64)))
        await csr.write(tlm.REG_INJECT, tlm.inject_word(tlm.RAM_STATE_BANK, False, True, 1))
        it = self.mark(make_item(rng, 0, "sha3_256", rng.randint(200, 600)), True, False)
        it.out_len = 0
        await env.driver.submit(it)
        await self.wait_done()
        v = await csr.read(tlm.REG_INJECT)
        if v & tlm.INJ_ARM:
            sb.error(f"retry: the parity flip never fired (INJECT 0x{v:08x})")
            await csr.write(tlm.REG_INJECT, 0)
        self.note_submitted()
        js = self.vmon.by_tag.get(it.tag, [])
        roles = [t[3] for j in js for t in j.takes]
        if sorted(roles) != [ROLE_PRIMARY, ROLE_PRIMARY, ROLE_COPY, ROLE_COPY]:
            sb.error(f"retry: the verified job ran as roles {roles}; two attempts of a primary "
                     f"and a copy expected")
        self.logger.info("retry: roles of the runs %s", roles)

    # -- 3. kill in the middle by a silent fault -------------------------------------------------
    async def kill(self, rng, side):
        env = self.env
        sb = env.sb
        csr = env.csr
        ma = env.mem_agent
        await aclk_cycles(env.dut.aclk, 300)
        it = HceJobItem(f"kill_{side}")
        it.queue = 0
        it.alg = "shake256"
        it.msg = rng.randbytes(100)
        it.out_len = 4000
        self.mark(it, True, False)
        lane_bit = (rng.randrange(17), rng.randrange(64))
        await csr.write(tlm.REG_INJECT_BITS, tlm.inject_bits_word(*lane_bit))
        await env.driver.submit(it)
        exp = it.expect
        good = exp.out_data
        tlm.expect_poisoned(exp, ST_FAULT, None)
        exp.out_bytes = None     # a matched prefix may have been written (checked below)
        exp.fault_prefix = True  # HceVfyScoreboard: exactly that prefix of the model's output
        exp.fault_good = good
        sb_first = len(sb.error_completions)
        # both runs taken and the first bursts written: the squeeze is under way
        if not await wait_until(env, lambda: len(self.vmon.runs_of(it.tag)) >= 2 and
                                self.dst_written.get(it.tag, 0) >= 256, 40_000, step=2):
            sb.error(f"kill ({side}): the job never ran on two cores with output written")
            return
        runs = {t[3]: t for t in self.vmon.runs_of(it.tag)}
        pcore, plane = runs[ROLE_PRIMARY][1], runs[ROLE_PRIMARY][2]
        ccore, clane = runs[ROLE_COPY][1], runs[ROLE_COPY][2]
        core = pcore if side == "primary" else ccore
        await csr.write(tlm.REG_INJECT, tlm.inject_word(tlm.RAM_STATE_BANK, False, True, core) |
                        INJ_SILENT)
        await self.wait_done()
        await aclk_cycles(env.dut.aclk, 200)
        v = await csr.read(tlm.REG_INJECT)
        if v & tlm.INJ_ARM:
            sb.error(f"kill ({side}): the silent fault never fired (INJECT 0x{v:08x})")
            await csr.write(tlm.REG_INJECT, 0)
        cpl = sb.error_completions[sb_first][1] if len(sb.error_completions) > sb_first \
            else None
        if exp.status != ST_FAULT or cpl is None:
            sb.error(f"kill ({side}): status {tlm.STATUS_NAME.get(exp.status)}, ST_FAULT "
                     f"expected")
            return
        det = cpl.detail
        idx, kind = det & 0xFFF, (det >> 12) & 3
        n = self.dst_written.get(it.tag, 0)
        if ma.read(exp.dst_addr, n) != good[:n]:
            sb.error(f"kill ({side}): the {n} bytes written are not the model's output")
        if kind != 0 or not 0 < idx < (it.out_len + 7) // 8 or n > 8 * idx:
            sb.error(f"kill ({side}): ST_FAULT detail 0x{det:04x} (index {idx}, kind {kind}): "
                     f"a data mismatch at a middle word at or after the {n} bytes written "
                     f"expected")
        if cpl.out_bytes != n:
            sb.error(f"kill ({side}): record counts {cpl.out_bytes} bytes, {n} written")
        self.faults[pcore] += 1
        for c in range(self.cfg.num_cores):
            got_c = await self.fault_count(c)
            if got_c != self.faults[c]:
                sb.error(f"kill ({side}): VFY_FAULT_CNT core {c} = {got_c}, {self.faults[c]} "
                         f"expected")
        last = await csr.read(tlm.REG_ENG_BASE + EREG_VFY_FAULT_LAST)
        want = (1 << 31) | pcore | (plane << 2) | (ccore << 4) | (clane << 6)
        if last != want:
            sb.error(f"kill ({side}): VFY_FAULT_LAST 0x{last:08x}, 0x{want:08x} expected")
        cause = await csr.read(tlm.REG_ERR_CAUSE)
        if not cause & ERR_CAUSE_FAULT:
            sb.error(f"kill ({side}): ERR_CAUSE 0x{cause:02x} without ERR_CAUSE_FAULT")
        await csr.write(tlm.REG_ERR_CAUSE, 0xFF)
        await csr.write(tlm.REG_INTR_RAW, 1 << tlm.INTR_ERR_BIT)
        first = self.err_first
        self.err_first = await drain_error_log(env, first, f"kill ({side})")
        self.logger.info("kill (%s): fault on core %d; ST_FAULT at word %d, %d bytes written "
                         "before it", side, core, idx, n)
        self.record_perf(f"INFO kill_{side}: mismatch at word {idx} of {(it.out_len + 7) // 8}, "
                         f"{n} bytes written before it")
