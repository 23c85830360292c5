"""test_reliability_matrix: the reliability acceptance of the requirements, row by row, for every
injection point the build has, plus the AXI errors, scrubbing and the error interrupt.

Injection points: read reorder buffer (RAM 0) and descriptor prefetch buffer (RAM 1), armed
with no other traffic so that the flip lands in the target job's first written beat; state-bank
parity (RAM 5), armed into the core the lane monitor shows running the target; midstate
parity (RAM 6), armed into the one core that long SHA-512 jobs leave free, the target a CHAIN
job from a midstate saved just before (the flip lands on its first restore; single: the next
pass reloads the midstate from the context store, double: STATE_PARITY with the midstate
detail). Context store (RAM 2), key store (RAM 3) and node stacks (RAM 4): the test asks the
engine registers whether the context store answers (REG_CTX_VALID_LO) and lists every RAM it
cannot exercise as not present (INFO lines in the perf file).

Per row: a single-bit flip is corrected and counted (CORR_CNT corrected + 1) with a correct
result and no error-log record; a double-bit flip poisons only the target (DATA_ECC for the
read buffer, DESC_ECC with tag 0 for the descriptor buffer, STATE_PARITY for the state bank
and the midstate),
with its completion status, one error-log record naming the RAM, CORR_CNT uncorrectable + 1,
the error interrupt (raw, status, mask, output, RW1C clear) and the queue's policy: on a HALT
queue the jobs submitted after the halt wait until software restarts the queue and then
complete; on a CONTINUE queue later jobs complete. The same for an AXI error on a descriptor
read (DESC_BUS), a data read (DATA_BUS) and a data write (WRITE_BUS). Random traffic on every
other queue runs after each flip has fired and must finish correctly. Scrubbing (SCRUB_CTRL)
must find and repair a single-bit flip in an idle engine RAM (counted, no record), and a
double-bit flip that a job has read gives only the job's record, however often the scrubber
finds the word afterwards (descriptor and read buffers). Last, the
error log is filled past its 16 records: overflow flag, the dropped record raises the error
interrupt again, POP with bit 8 clears the flag."""

import random

import cocotb
import pyuvm

import hce_tlm as tlm
from hce_cts_items import chain_item, midstate_item, random_chain, require_cts
from hce_lane_base_test import HceLaneBaseTest
from hce_midstate import hold_other_cores, mid_detail
from hce_seq_bulk import make_item
from hce_seq_random import HceSeqRandom
from hce_timing import aclk_cycles

FEAT_KEY_STORE = 8  # FEATURE bit: the key store is built


@pyuvm.test()
class test_reliability_matrix(HceLaneBaseTest):
    SEED = 844
    MAX_CYCLES = 1_200_000

    async def main(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        mem.set_backpressure(0.05, 0.05, 0.05, 0.05, 0.05)
        self.rng = rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        self.qh, self.qc = 0, 1
        await env.driver.setup_queue(self.qh, sq_log2=3, cq_log2=3, halt_policy=True)
        await env.driver.setup_queue(self.qc, sq_log2=5, cq_log2=5)
        for q in range(2, nq):
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3, irq_mode=q % 2 == 0)
        await self.clear_counters()
        self.err_first = 0
        self.matrix = []
        self.features = await self.read_features()
        if self.features is not None:
            ctx_present = bool(self.features >> tlm.FEAT_SESSIONS & 1)
        else:
            ctx_present = await self.ctx_store_present()
        rows = [
            ("RAM_RD_BUF single", self.qc, tlm.RAM_RD_BUF, False),
            ("RAM_RD_BUF double HALT", self.qh, tlm.RAM_RD_BUF, True),
            ("RAM_RD_BUF double CONTINUE", self.qc, tlm.RAM_RD_BUF, True),
            ("RAM_DESC_BUF single", self.qc, tlm.RAM_DESC_BUF, False),
            ("RAM_DESC_BUF double HALT", self.qh, tlm.RAM_DESC_BUF, True),
            ("RAM_DESC_BUF double CONTINUE", self.qc, tlm.RAM_DESC_BUF, True),
            ("RAM_STATE_BANK single", self.qc, tlm.RAM_STATE_BANK, False),
            ("RAM_STATE_BANK double HALT", self.qh, tlm.RAM_STATE_BANK, True),
            ("RAM_STATE_BANK double CONTINUE", self.qc, tlm.RAM_STATE_BANK, True),
        ]
        for name, q, ram, dbl in rows:
            await self.ram_row(name, q, ram, dbl)
        for name, q, kind in (("AXI desc read HALT", self.qh, "desc"),
                              ("AXI data read HALT", self.qh, "src"),
                              ("AXI data write HALT", self.qh, "dst"),
                              ("AXI desc read CONTINUE", self.qc, "desc"),
                              ("AXI data read CONTINUE", self.qc, "src"),
                              ("AXI data write CONTINUE", self.qc, "dst")):
            await self.axi_row(name, q, kind)
        if ctx_present:
            for name, q, dbl in (("RAM_CTX single", self.qc, False),
                                 ("RAM_CTX double HALT", self.qh, True),
                                 ("RAM_CTX double CONTINUE", self.qc, True)):
                await self.ctx_row(name, q, dbl)
            if (self.features or 0) >> tlm.FEAT_CHAIN & 1:
                for name, q, dbl in (("RAM_MIDSTATE single", self.qc, False),
                                     ("RAM_MIDSTATE double HALT", self.qh, True),
                                     ("RAM_MIDSTATE double CONTINUE", self.qc, True)):
                    await self.mid_row(name, q, dbl)
            else:
                self.record_perf(f"matrix {tlm.RAM_NAME[tlm.RAM_MIDSTATE]} (RAM "
                                 f"{tlm.RAM_MIDSTATE}): not exercised, FEATURE shows no CHAIN "
                                 f"jobs INFO")
            await self.ctx_refresh()
        if not ctx_present:
            self.record_perf(f"matrix {tlm.RAM_NAME[tlm.RAM_CTX]} (RAM {tlm.RAM_CTX}): not "
                             f"exercised, FEATURE shows no sessions (no job saves a context) "
                             f"INFO")
        if (self.features or 0) >> FEAT_KEY_STORE & 1:
            self.record_perf(f"matrix {tlm.RAM_NAME[tlm.RAM_KEY]} (RAM {tlm.RAM_KEY}): present; "
                             f"no job of this build reads a key, so no job row; its injection "
                             f"and scrub rows are in test_key_load INFO")
        else:
            self.record_perf(f"matrix {tlm.RAM_NAME[tlm.RAM_KEY]} (RAM {tlm.RAM_KEY}): not "
                             f"present in this build, not exercised INFO")
        self.record_perf(f"matrix {tlm.RAM_NAME[tlm.RAM_NODE_STACK]} (RAM "
                         f"{tlm.RAM_NODE_STACK}): not present in this build, not exercised INFO")
        await self.scrub_rows(ctx_present)
        await self.overflow_row()
        for line in self.matrix:
            self.record_perf(f"matrix {line}")

    async def read_features(self):
        """FEATURE (0x018), or None where the register map has no FEATURE register (the
        offset answers SLVERR)."""
        rsp = await self.env.csr.master.read(tlm.REG_FEATURE, 4)
        if int(rsp.resp):
            return None
        return int.from_bytes(rsp.data, "little")

    async def ctx_store_present(self) -> bool:
        """REG_CTX_VALID_LO answers OKAY only with a context store behind it."""
        rsp = await self.env.csr.master.read(0x584, 4)
        return int(rsp.resp) == 0

    # -- helpers ------------------------------------------------------------------------------
    def item(self, q, alg=None, length=None):
        rng = self.rng
        alg = alg or rng.choice(("sha256", "sha512", "sha3_256", "shake256", "sha384"))
        it = make_item(rng, q, alg, length if length is not None else rng.randint(300, 1500))
        if alg in tlm.XOF_ALGS:
            it.out_len = rng.randint(1, 200)
        return it

    def background(self, skip_q):
        """Random traffic on every queue but skip_q: it must finish correctly."""
        return [cocotb.start_soon(HceSeqRandom(f"bg{q}", queue=q, count=2, max_len=1200,
                                               rng=self.rng, max_gap_ns=300)
                                  .start(self.env.seqr))
                for q in range(self.cfg.num_queues) if q != skip_q and q in self.env.driver.qs]

    async def finish_row(self, name, q, target, failed: bool, bg):
        """Policy, background, counters, error log and the error interrupt of one row."""
        env = self.env
        if not await self.wait_until(lambda: self.done(target), 80_000):
            env.sb.error(f"{name}: the target job never completed")
        behind = [self.item(q, length=self.rng.randint(0, 400)) for _ in range(2)]
        if failed and q == self.qh:
            await self.wait_halted(q, name)
            for it in behind:
                await env.driver.submit(it)
            await self.check_held_then_restart(q, behind, name)
        else:
            for it in behind:
                await env.driver.submit(it)
        for t in bg:
            await t
        await self.wait_done()
        await self.check_counters(name)
        first = self.err_first
        self.err_first = await self.drain_log(name, self.err_first)
        await self.check_err_irq(name, expect_set=self.err_first > first)
        self.matrix.append(f"{name}: target {tlm.STATUS_NAME.get(target.expect.status)}")

    # -- rows -----------------------------------------------------------------------------------
    async def ram_row(self, name, q, ram, dbl):
        env = self.env
        drv = env.driver
        rng = self.rng
        await self.wait_done()
        if ram == tlm.RAM_STATE_BANK:
            alg = rng.choice(("sha512", "sha3_256", "sha384")) if dbl else \
                rng.choice(("sha512", "sha3_512", "sha256"))
            target = self.item(q, alg, 4096)
            target.out_len = 0
            await drv.submit(target)
            loc = await self.wait_running(target)
            if loc is None:
                return
            # a bank lane the job reads after every write (SHA-2 working variables a..g,
            # Keccak rate lanes): a flip into a dead write is, as specified, never reported
            bit_a = rng.randrange(21) if alg.startswith("sha3") else rng.randrange(16, 23)
            bit_b = rng.randrange(64) if alg != "sha256" else rng.randrange(32) + 32 * loc[1]
            if dbl:
                tlm.expect_poisoned(target.expect, tlm.ST_STATE_PARITY,
                                    tlm.state_parity_detail(0b11, bit_a, False))
            await self.inject(ram, bit_a, bit_b, dbl=dbl, core=loc[0])
        else:
            # no other traffic: the flip lands in the target's first written beat
            await self.inject(ram, rng.randrange(8), rng.randrange(8, 64), dbl=dbl)
            target = self.item(q, length=rng.randint(500, 1500))
            await drv.submit(target)
            if dbl and ram == tlm.RAM_RD_BUF:
                tlm.expect_poisoned(target.expect, tlm.ST_DATA_ECC, None)
            elif dbl:
                env.model.expect_desc_ecc(target.expect)
        if await self.wait_fired(name):
            self.ras.count(ram, uncorr=1 if dbl else 0, corr=0 if dbl else 1)
        bg = self.background(q)
        await self.finish_row(name, q, target, dbl, bg)

    async def ctx_row(self, name, q, dbl):
        """Context store: a session saves its first part; an update is saved with the
        injection armed (the flip lands in the first word it writes, no other traffic); the
        cores run one-shot SHA3-512 jobs so that no core-lane keeps the context resident; the
        last part restores it: corrected and counted (single, correct digest) or CTX_ECC with
        the slot as detail, the slot invalid, one record naming the context store (double)."""
        env = self.env
        drv = env.driver
        rng = self.rng
        probe = make_item(rng, q, "sha256", 1)
        if not hasattr(env.model, "ctx") or not hasattr(probe, "session_flags"):
            env.sb.error(f"{name}: FEATURE shows the context store, but the model or the driver "
                         f"has no session support, so the row cannot run")
            return
        env.model.sessions_supported = True
        await self.wait_done()
        self.ctx_slot = (getattr(self, "ctx_slot", -1) + 1) % self.cfg.num_contexts
        slot = self.ctx_slot

        def part(flags, length):
            it = make_item(rng, q, "sha256", length)
            it.out_len = 0
            it.session_flags = flags
            it.ctx_slot = slot
            return it
        await drv.submit(part(tlm.FLAG_FIRST, rng.randint(64, 300)))
        await self.wait_done()
        await self.inject(tlm.RAM_CTX, rng.randrange(64), rng.randrange(64), dbl=dbl)
        await drv.submit(part(0, rng.randint(1, 200)))
        if await self.wait_fired(name):
            env.model.ctx.flip(slot, double=dbl)
            self.ras.count(tlm.RAM_CTX, uncorr=1 if dbl else 0, corr=0 if dbl else 1)
        await self.wait_done()
        flood = [self.item((q + 1 + i) % self.cfg.num_queues, "sha3_512", rng.randint(500, 900))
                 for i in range(2 * self.cfg.num_cores + 1)]
        for it in flood:
            await drv.submit(it)
        # every core has taken one of them (which drops any residency record) before the last
        # part is submitted
        await self.wait_until(lambda: all(self.lanemon.runs.get(it.tag) for it in flood),
                              40_000)
        target = part(tlm.FLAG_LAST, rng.randint(0, 100))
        await drv.submit(target)
        bg = self.background(q)
        await self.finish_row(name, q, target, dbl, bg)

    async def mid_row(self, name, q, dbl):
        """Midstate store: a one-block midstate is saved (SHA-512 or SHAKE256); long SHA-512
        jobs hold every core but one; the injection is armed into that core; a CHAIN job of 3..8
        steps restores the midstate there (the flip lands on its word). Single: the next pass
        reloads it from the context store, correct output, corrected + 1, no record. Double:
        STATE_PARITY (halves 11, the word, DET_PAR_MID_BIT), no output, one record naming
        RAM_MIDSTATE, uncorrectable + 1."""
        env = self.env
        rng = self.rng
        await self.wait_done()
        env.model.sessions_supported = True
        await require_cts(env, tlm.OP_CHAIN)
        self.ctx_slot = (getattr(self, "ctx_slot", -1) + 1) % self.cfg.num_contexts
        slot = self.ctx_slot
        alg = rng.choice(("sha512", "shake256"))
        await env.driver.submit(midstate_item(q, alg, slot,
                                              rng.randbytes(tlm.BLOCK_BYTES[alg])))
        await self.wait_done()
        others = [x for x in range(self.cfg.num_queues) if x != q] or [q]
        core, fillers = await hold_other_cores(self, rng, others)
        if core is None:
            return
        word = rng.randrange(25 if alg == "shake256" else 8)
        await self.inject(tlm.RAM_MIDSTATE, word, rng.randrange(64), dbl=dbl, core=core)
        template, cp, out_len = random_chain(rng, alg, steps=rng.randint(3, 8))
        target = chain_item(q, alg, slot, template, cp, out_len, rng=rng)
        await env.driver.submit(target)
        if dbl:
            tlm.expect_poisoned(target.expect, tlm.ST_STATE_PARITY, mid_detail(0b11, word))
        if await self.wait_fired(name):
            self.ras.count(tlm.RAM_MIDSTATE, uncorr=1 if dbl else 0, corr=0 if dbl else 1)
        bg = self.background(q)
        await self.finish_row(name, q, target, dbl, bg)

    def ctx_part(self, q, slot, flags, length):
        it = make_item(self.rng, q, "sha256", length)
        it.out_len = 0
        it.session_flags = flags
        it.ctx_slot = slot
        return it

    async def ctx_flood(self, q):
        """One-shot SHA3-512 jobs until every core has taken one (no residency record
        survives)."""
        drv = self.env.driver
        flood = [self.item((q + 1 + i) % self.cfg.num_queues, "sha3_512",
                           self.rng.randint(500, 900))
                 for i in range(2 * self.cfg.num_cores + 1)]
        for it in flood:
            await drv.submit(it)
        await self.wait_until(lambda: all(self.lanemon.runs.get(it.tag) for it in flood),
                              40_000)

    async def ctx_refresh(self):
        """The context rows leave flipped words in the store (a single flip corrected on read
        is not written back; a double-bit slot is invalidated with its words as they are). A
        first part saved to each slot they used writes those words again, so that the scrub
        rows find only the flips they inject."""
        await self.wait_done()
        for slot in range(self.ctx_slot + 1):
            await self.env.driver.submit(self.ctx_part(self.qc, slot, tlm.FLAG_FIRST, 64))
        await self.wait_done()

    async def ctx_scrub_row(self):
        """Engine-domain scrubbing of the context store: a single flip in a saved update, then
        scrubbing at interval 1 for two passes over the store: found once (corrected + 1) and
        written back, no record; the last part then restores a clean context (no further
        count) and gives the one-shot digest."""
        env = self.env
        drv = env.driver
        rng = self.rng
        name = "scrub context store"
        q = self.qc
        await self.wait_done()
        self.ctx_slot = (self.ctx_slot + 1) % self.cfg.num_contexts
        slot = self.ctx_slot
        await drv.submit(self.ctx_part(q, slot, tlm.FLAG_FIRST, rng.randint(64, 300)))
        await self.wait_done()
        await self.inject(tlm.RAM_CTX, rng.randrange(64), 0, dbl=False)
        await drv.submit(self.ctx_part(q, slot, 0, rng.randint(1, 200)))
        if not await self.wait_fired(name):
            return
        await self.wait_done()
        await env.csr.write(tlm.REG_SCRUB_CTRL, 1 | (1 << 16))
        words = self.cfg.num_contexts * tlm.CTX_SLOT_WORDS
        # two passes in eclk cycles (2.5 ns) as aclk cycles (2 ns), and margin
        await aclk_cycles(env.dut.aclk, (2 * words * 5) // 4 + 500)
        await env.csr.write(tlm.REG_SCRUB_CTRL, tlm.SCRUB_CTRL_RESET)
        self.ras.count(tlm.RAM_CTX, corr=1)
        await self.check_counters(f"{name}: after two scrub passes")
        await self.ctx_flood(q)
        target = self.ctx_part(q, slot, tlm.FLAG_LAST, rng.randint(0, 100))
        await drv.submit(target)
        await self.wait_done()
        await self.check_counters(f"{name}: after the restore of the repaired context")
        first = self.err_first
        self.err_first = await self.drain_log(name, self.err_first)
        await self.check_err_irq(name, expect_set=self.err_first > first)
        self.matrix.append(f"{name}: single-bit flip in a saved context found once and "
                           f"repaired, the restore is clean: target "
                           f"{tlm.STATUS_NAME.get(target.expect.status)}")

    async def axi_row(self, name, q, kind):
        await self.wait_done()
        target = self.item(q, length=self.rng.randint(300, 1200))
        target.err_kind = kind
        target.err_resp = self.rng.choice((2, 3))
        if kind == "desc":
            target.err_desc_beats = "all"
        await self.env.driver.submit(target)
        bg = self.background(q)
        await self.finish_row(name, q, target, True, bg)

    async def scrub_rows(self, ctx_present):
        """Scrubbing (SCRUB_CTRL) of the SECDED RAMs that have a scrubber: the descriptor and
        read buffers where FEATURE bit 11 is set. A single-bit flip is injected into the only
        word that one small job writes (no other traffic): the job's read corrects it (counted
        once) and leaves the flipped word in the idle RAM; with scrubbing on, the scrubber
        finds it (counted once more) and writes it back, so further passes count nothing; no
        error-log record. The engine-domain RAMs (FEATURE bit 12) need a saved context to flip
        and are listed as not exercised. No scrubbed RAM at all: the check cannot run and
        fails."""
        env = self.env
        sb = env.sb
        feat = self.features or 0
        rows = []
        if feat >> tlm.FEAT_SCRUB_BUS & 1:
            rows = [("read buffer", tlm.RAM_RD_BUF), ("descriptor buffer", tlm.RAM_DESC_BUF)]
        if feat >> tlm.FEAT_SCRUB_ENG & 1 and feat >> tlm.FEAT_SESSIONS & 1:
            await self.ctx_scrub_row()
        elif feat >> tlm.FEAT_SCRUB_ENG & 1:
            self.record_perf("matrix scrubbing of the engine-domain RAMs: present, not "
                             "exercised (FEATURE shows no sessions) INFO")
        if not rows:
            sb.error(f"scrubbing: FEATURE {'absent' if self.features is None else hex(feat)}: "
                     f"no scrubber of the descriptor or read buffer, and no engine-domain "
                     f"SECDED RAM with one (context store, key store, node stacks), so the "
                     f"scrub check cannot run")
            return
        depth = {tlm.RAM_RD_BUF: self.cfg.rd_buf_bytes // self.cfg.beat_bytes,
                 tlm.RAM_DESC_BUF: self.cfg.num_queues * self.cfg.prefetch_per_queue}
        interval = 4
        for name, ram in rows:
            await self.wait_done()
            q = self.qc
            await self.inject(ram, self.rng.randrange(8), 0, dbl=False)
            # one beat of source (and the descriptor's own beats for the descriptor buffer)
            target = self.item(q, "sha256", self.rng.randint(1, self.cfg.beat_bytes))
            target.src_offset = 0
            await env.driver.submit(target)
            if await self.wait_fired(f"scrub {name}"):
                self.ras.count(ram, corr=1)
            await self.wait_done()
            await self.check_counters(f"scrub {name}: the job's read")
            await env.csr.write(tlm.REG_SCRUB_CTRL, 1 | (interval << 16))
            # three passes over the RAM (aclk RAMs: interval cycles per word)
            await aclk_cycles(env.dut.aclk, 3 * interval * depth[ram] + 200)
            self.ras.count(ram, corr=1)
            await self.check_counters(f"scrub {name}: after three scrub passes")
            await env.csr.write(tlm.REG_SCRUB_CTRL, tlm.SCRUB_CTRL_RESET)
            first = self.err_first
            self.err_first = await self.drain_log(f"scrub {name}", self.err_first)
            await self.check_err_irq(f"scrub {name}", expect_set=self.err_first > first)
            self.matrix.append(f"scrub {name}: single-bit flip in an idle word found once and "
                               f"repaired")
        for name, ram in rows:
            await self.scrub_double_row(name, ram, depth[ram])
        # The double-bit words stay in the two buffers (written once, so live) until a later
        # job's write replaces them; the counters restart from zero for the rows after these.
        await self.clear_counters()

    async def scrub_double_row(self, name, ram, depth):
        """A double-bit flip in the only word one small job writes: the job's read ends it
        (DATA_ECC or DESC_ECC) with its one record; the word stays in the buffer, and two scrub
        finds of it afterwards (uncorrectable + 2, polled) add no record: the scrubber's
        job-seen word (the last word a job read as uncorrectable) is not reported again."""
        env = self.env
        sb = env.sb
        q = self.qc
        what = f"scrub {name} double"
        await self.wait_done()
        await self.inject(ram, self.rng.randrange(8), 8 + self.rng.randrange(56), dbl=True)
        target = self.item(q, "sha256", self.rng.randint(1, self.cfg.beat_bytes))
        target.src_offset = 0
        await env.driver.submit(target)
        if ram == tlm.RAM_RD_BUF:
            tlm.expect_poisoned(target.expect, tlm.ST_DATA_ECC, None)
        else:
            env.model.expect_desc_ecc(target.expect)
        fired = await self.wait_fired(what)
        await self.wait_done()
        base = (await self.read_counter(ram))[1]
        first = self.err_first
        self.err_first = await self.drain_log(what, self.err_first)
        if self.err_first - first != 1:
            sb.error(f"{what}: {self.err_first - first} error completions, the target's one "
                     f"expected")
        if not fired:
            return
        interval = max(1, 4096 // depth)
        env.watchdog.paused = True
        await env.csr.write(tlm.REG_SCRUB_CTRL, 1 | (interval << 16))
        got, waited = base, 0
        while got - base < 2 and waited < 40_000:
            await aclk_cycles(env.dut.aclk, 32)
            waited += 48
            got = (await self.read_counter(ram))[1]
        await env.csr.write(tlm.REG_SCRUB_CTRL, tlm.SCRUB_CTRL_RESET)
        env.watchdog.paused = False
        if got - base < 2:
            sb.error(f"{what}: the scrubber found the word {got - base} times, 2 expected")
        st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
        if st & 0xFF:
            sb.error(f"{what}: {st & 0xFF} error-log records after the scrub finds of a word "
                     f"the job's record reported, none expected")
        self.matrix.append(f"scrub {name}: double-bit flip: one record (the job's "
                           f"{tlm.STATUS_NAME.get(target.expect.status)}), none from the "
                           f"scrubber's finds after it")

    async def overflow_row(self):
        """Fill the error log with DESC_INVALID completions on the CONTINUE queue: 16 records,
        no overflow; the 17th is dropped, sets the overflow flag and raises the error
        interrupt again; the 16 records pop in order; POP with bit 8 clears the flag."""
        env = self.env
        sb = env.sb
        drv = env.driver
        q = self.qc
        await self.wait_done()
        first = self.err_first
        bad = []
        for k in range(tlm.ERRLOG_DEPTH + 1):
            it = self.item(q, "sha256", self.rng.randint(0, 100))
            it.desc_overrides = {"rsvd0": 1 + k}
            bad.append(it)
        for it in bad[:tlm.ERRLOG_DEPTH]:
            await drv.submit(it)
        await self.wait_done()
        await self.settle_writes()
        st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
        if st != tlm.ERRLOG_DEPTH:
            sb.error(f"error log after 16 records: ERRLOG_STATUS 0x{st:08x}, 0x10 expected")
        await self.check_err_irq("16th record", True)
        await drv.submit(bad[-1])
        await self.wait_done()
        await self.settle_writes()
        # the register map with FEATURE also counts the dropped records in [31:16]
        dropped = (1 << 16) if self.features is not None else 0
        st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
        if st != tlm.ERRLOG_DEPTH | 0x100 | dropped:
            sb.error(f"error log after a 17th record: ERRLOG_STATUS 0x{st:08x}, "
                     f"0x{tlm.ERRLOG_DEPTH | 0x100 | dropped:x} expected (16 records, the "
                     f"overflow flag{', one dropped' if dropped else ''})")
        await self.check_err_irq("dropped 17th record", True)
        if self.features is not None:
            cause = await env.csr.read(tlm.REG_ERR_CAUSE)
            if cause & 0b101 != 0b101:
                sb.error(f"ERR_CAUSE 0x{cause:08x} after logged and dropped records: bits 0 "
                         f"(record logged) and 2 (record dropped) expected")
            await env.csr.write(tlm.REG_ERR_CAUSE, 0x7)
            cause = await env.csr.read(tlm.REG_ERR_CAUSE)
            if cause & 0x7:
                sb.error(f"ERR_CAUSE 0x{cause:08x} after its RW1C clear")
        errs = sb.error_completions[first:]
        for k in range(tlm.ERRLOG_DEPTH):
            d0 = await env.csr.read(tlm.REG_ERRLOG_DATA0)
            d1 = await env.csr.read(tlm.REG_ERRLOG_DATA1)
            d2 = await env.csr.read(tlm.REG_ERRLOG_DATA2)
            await env.csr.write(tlm.REG_ERRLOG_POP, 1)
            rec = tlm.HceTlm.errlog_fields(d0, d1, d2)
            match = [(e, c) for e, c in errs if e.queue == rec["queue"] and
                     e.sq_idx == rec["sq_idx"] and c.status == rec["status"]]
            if not match:
                sb.error(f"overflow row: record {k} {rec} matches no DESC_INVALID completion")
            else:
                for e in env.model.errlog_mismatch(match[0][0], match[0][1], rec):
                    sb.error(f"overflow row: record {k}: {e}")
        st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
        if st != 0x100 | dropped:
            sb.error(f"error log popped empty: ERRLOG_STATUS 0x{st:08x}, 0x{0x100 | dropped:x} "
                     f"expected (the overflow flag stays until POP bit 8)")
        await env.csr.write(tlm.REG_ERRLOG_POP, 1 << 8)
        st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
        if st != 0:
            sb.error(f"ERRLOG_STATUS 0x{st:08x} after POP with bit 8, 0 expected")
        self.err_first = len(sb.error_completions)
        self.matrix.append("error log overflow: 16 records, 17th dropped with the flag and the "
                           "interrupt")
