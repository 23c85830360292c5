"""test_csr_periphery: the CSR block's periphery against the register map.

- Identification and configuration: ID, VERSION, CFG0..CFG2 from the build's parameters, CFG3
  (AXI ID width 6, address width 48), FEATURE bits 31:18 zero but bit 21 (idle clock gating,
  set) and bit 22 (locks, set in every build: test_locks checks them), bit 16 (SAMPLE) as the
  build has it, bit 17 (two SHA-2 rounds per cycle) set exactly in a build with that option,
  bit 18 (masked Keccak) set exactly in a build with MASKED_KECCAK,
  bit 19 (AXI4-Stream inline path) set exactly in a build with INLINE_EN,
  and bits 0..2 set (SHA-2, SHA-3/SHAKE and cSHAKE jobs run); FEATURE against what the build does:
  bit 7 (sessions) set exactly when a FIRST session part does not end UNSUPPORTED, bits 3 to 6
  clear exactly when HMAC, KMAC, CHAIN and TREE jobs end UNSUPPORTED, bit 8 (key store) clear
  exactly when KEY_STATUS answers SLVERR; bits 14 and 15 must be set for the coalescing and
  counter checks below to apply (the build has the registers).
- Interrupt coalescing per CQ (QREG_IRQ_COAL, polling queue, irq-flagged jobs one at a time,
  irq_cq_o watched every aclk): threshold 0 and 1 raise the interrupt for every record;
  threshold 4 with no timer raises it only at every fourth record; threshold 8 with timer T
  raises it T cycles after the first pending record (its BRESP) when fewer than 8 come;
  threshold 3 with timer, 3 records together, raises it at the third before the timer; a write
  of IRQ_COAL clears the pending count (two records, the write, two more: no interrupt, one
  more: interrupt).
- Per-queue counters (QREG_CPL_CNT, QREG_ERR_CNT, write clears): on two queues, OK jobs and
  DESC_INVALID descriptors; CPL_CNT counts every record written, ERR_CNT the non-OK ones; a
  write clears both; they count again from 0."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem
from hce_seq_session import wait_completed
from hce_timing import aclk_cycles

REG_FEATURE = 0x018
QREG_IRQ_COAL = 0x30
QREG_CPL_CNT = 0x34
QREG_ERR_CNT = 0x38
REG_KEY_STATUS = 0x548
FEAT_SHA2, FEAT_SHA3, FEAT_CSHAKE, FEAT_HMAC, FEAT_KMAC, FEAT_CHAIN, FEAT_TREE = range(7)
FEAT_SESSIONS, FEAT_KEY_STORE = 7, 8
FEAT_IRQ_COAL, FEAT_QUEUE_CNT = 14, 15
FEAT_SHA2_2R = 17
FEAT_MASKED = 18
FEAT_INLINE = 19
FEAT_CLK_GATE = 21
FEAT_LOCKS = 22
# the CQ interrupt rises one cycle after the record's BRESP pulse (INTR_RAW) and one more for
# the registered output: a rise counts for a record within this many cycles of its BRESP
RISE_WINDOW = 8


@pyuvm.test()
class test_csr_periphery(HceBaseTest):
    SEED = 2909
    MAX_CYCLES = 300_000

    async def _monitor(self, q):
        dut = self.env.dut
        now = self.env.mem_agent.mem.now
        prev = 0
        while True:
            await RisingEdge(dut.aclk)
            c = now()
            try:
                bit = (int(dut.irq_cq_o.value) >> q) & 1
            except ValueError:
                bit = 0
            if bit and not prev:
                self.rises.append(c)
            prev = bit
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value) and \
                    int(dut.m_axi_bid.value) == (0x10 | q):
                self.rec_b.append(c)

    def _job(self, rng, q, irq=True, invalid=False, alg="sha256", **kw):
        it = HceJobItem(f"p{q}")
        it.queue = q
        it.alg = alg
        it.msg = rng.randbytes(rng.randint(0, 100))
        if irq:
            # on a polling queue the driver clears the irq flag; set it in the descriptor
            it.desc_overrides["flags"] = lambda f: f | tlm.FLAG_IRQ
        if invalid:
            it.desc_overrides["rsvd0"] = 1
        it.desc_overrides.update(kw)
        return it

    async def _run(self, items, together=False):
        drv = self.env.driver
        if together:
            for it in items:
                await drv.submit(it, ring=False)
            drv.ring_doorbell(items[0].queue)
            for it in items:
                await wait_completed(self.env, it)
        else:
            for it in items:
                await drv.submit(it)
                await wait_completed(self.env, it)
        # the record's BRESP comes after software popped it
        while self.env.mem_agent.mem.pending_b:
            await aclk_cycles(self.env.dut.aclk, 4)
        await aclk_cycles(self.env.dut.aclk, 20)

    async def _clear_raw(self, q):
        await self.env.csr.write(tlm.REG_INTR_RAW, 1 << q)
        await aclk_cycles(self.env.dut.aclk, 4)

    def _rises_after(self, c0):
        return [r for r in self.rises if r > c0]

    async def body(self):
        env = self.env
        rng = random.Random(self.SEED)
        feat = await self.check_ids()
        nq = self.cfg.num_queues
        q = nq - 1
        await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=False)
        env.driver.poll_interval = 4
        await self.check_features(rng, q, feat)
        if not (feat >> FEAT_IRQ_COAL) & 1:
            env.sb.error(f"FEATURE 0x{feat:08x}: bit {FEAT_IRQ_COAL} (CQ interrupt "
                         f"coalescing) clear")
        if not (feat >> FEAT_QUEUE_CNT) & 1:
            env.sb.error(f"FEATURE 0x{feat:08x}: bit {FEAT_QUEUE_CNT} (per-queue counters) "
                         f"clear")
        self.rises, self.rec_b = [], []
        mon = cocotb.start_soon(self._monitor(q))
        await self.coalescing(rng, q)
        mon.cancel()
        await self.counters(rng, [0, q] if nq > 1 else [0])

    async def check_ids(self):
        env = self.env
        sb = env.sb
        cfg0, cfg1, cfg2 = self.cfg.cfg_words()
        for name, addr, want in (("ID", tlm.REG_ID, tlm.HCE_ID_VALUE),
                                 ("VERSION", tlm.REG_VERSION, tlm.HCE_VERSION_VALUE),
                                 ("CFG0", tlm.REG_CFG0, cfg0), ("CFG1", tlm.REG_CFG1, cfg1),
                                 ("CFG2", tlm.REG_CFG2, cfg2),
                                 ("CFG3", tlm.REG_CFG3, tlm.HCE_CFG3_VALUE)):
            got = await env.csr.read(addr)
            if got != want:
                sb.error(f"{name} reads 0x{got:08x}, 0x{want:08x} expected for "
                         f"{self.cfg.name}")
        feat = await env.csr.read(REG_FEATURE)
        want_2r = getattr(self.cfg, "sha2_rounds_per_cycle", 1) == 2
        want_inl = getattr(self.cfg, "inline_en", False)
        want_masked = getattr(self.cfg, "masked_keccak", False)
        if feat & ~((1 << 18) - 1) & ~(1 << FEAT_CLK_GATE) & ~(1 << FEAT_LOCKS) & \
                ~(1 << FEAT_INLINE) & ~(1 << FEAT_MASKED):
            sb.error(f"FEATURE 0x{feat:08x}: bits 31:18 other than {FEAT_MASKED}, "
                     f"{FEAT_CLK_GATE}, {FEAT_INLINE} and {FEAT_LOCKS} not 0")
        if bool((feat >> FEAT_INLINE) & 1) != want_inl:
            sb.error(f"FEATURE 0x{feat:08x}: bit {FEAT_INLINE} (inline path) "
                     f"{'clear' if want_inl else 'set'} in {self.cfg.name}")
        if bool((feat >> FEAT_MASKED) & 1) != want_masked:
            sb.error(f"FEATURE 0x{feat:08x}: bit {FEAT_MASKED} (masked Keccak) "
                     f"{'clear' if want_masked else 'set'} in {self.cfg.name}")
        if not (feat >> FEAT_CLK_GATE) & 1:
            sb.error(f"FEATURE 0x{feat:08x}: bit {FEAT_CLK_GATE} (idle clock gating) clear, but "
                     f"every build gates its clusters")
        if not (feat >> FEAT_LOCKS) & 1:
            sb.error(f"FEATURE 0x{feat:08x}: bit {FEAT_LOCKS} (injection and key-load locks) "
                     "clear")
        if bool((feat >> FEAT_SHA2_2R) & 1) != want_2r:
            sb.error(f"FEATURE 0x{feat:08x}: bit {FEAT_SHA2_2R} (two SHA-2 rounds per cycle) "
                     f"{'clear' if want_2r else 'set'} in {self.cfg.name}")
        for bit, name in ((FEAT_SHA2, "SHA-2"), (FEAT_SHA3, "SHA-3/SHAKE"),
                          (FEAT_CSHAKE, "cSHAKE")):
            if not (feat >> bit) & 1:
                sb.error(f"FEATURE 0x{feat:08x}: bit {bit} ({name}) clear, but every "
                         f"test runs {name} jobs")
        resp = await env.csr.write(REG_FEATURE, 0xFFFFFFFF, expect_ok=False)
        if resp != 2 or await env.csr.read(REG_FEATURE) != feat:
            sb.error(f"FEATURE is RO: a write answered {resp} (SLVERR expected) or changed it")
        self.logger.info("FEATURE 0x%08x", feat)
        return feat

    async def check_features(self, rng, q, feat):
        """Each function's FEATURE bit against what a job of it does in this build."""
        env = self.env
        sb = env.sb
        model = env.model
        supported = {OP: (feat >> bit) & 1 for OP, bit in ((tlm.OP_HMAC, FEAT_HMAC),
                                                            (tlm.OP_KMAC, FEAT_KMAC),
                                                            (tlm.OP_CHAIN, FEAT_CHAIN),
                                                            (tlm.OP_TREE, FEAT_TREE))}
        model.sessions_supported = bool((feat >> FEAT_SESSIONS) & 1)
        probes = []
        for op, alg in ((tlm.OP_HMAC, "sha256"), (tlm.OP_KMAC, "cshake128"),
                        (tlm.OP_CHAIN, "sha256"), (tlm.OP_TREE, "sha256")):
            if supported[op]:
                self.logger.info("op %d supported (FEATURE); no UNSUPPORTED probe", op)
                continue
            params = bytes(16)
            if op == tlm.OP_CHAIN:
                params = bytes([1, 0, 0xFF, 1]) + bytes(12)
            elif op == tlm.OP_TREE:
                params = bytes([1, 0]) + bytes(14)
            probes.append(self._job(rng, q, op=op, alg=alg, params=params))
        sess = self._job(rng, q)
        sess.session_flags = tlm.FLAG_FIRST
        sess.ctx_slot = 0
        probes.append(sess)
        # the model predicts UNSUPPORTED for each probe whose FEATURE bit is clear (and OK for
        # the FIRST part when bit 7 is set); the scoreboard checks every record against it
        await self._run(probes)
        for it in probes:
            self.logger.info("feature probe %s: %s expected", it,
                             tlm.STATUS_NAME.get(it.expect.status))
        r = await env.csr.master.read(REG_KEY_STATUS, 4)
        has_keys = int(r.resp) == 0
        if has_keys != bool((feat >> FEAT_KEY_STORE) & 1):
            sb.error(f"FEATURE bit {FEAT_KEY_STORE} (key store) is "
                     f"{(feat >> FEAT_KEY_STORE) & 1} but KEY_STATUS answers resp "
                     f"{int(r.resp)}")

    async def coalescing(self, rng, q):
        env = self.env
        sb = env.sb
        csr = env.csr
        # threshold 0 and 1: every record raises the interrupt
        for n in (0, 1):
            await csr.qwrite(q, QREG_IRQ_COAL, n)
            await self._clear_raw(q)
            c0 = env.mem_agent.mem.now()
            b0 = len(self.rec_b)
            await self._run([self._job(rng, q) for _ in range(3)])
            bs = self.rec_b[b0:]
            for b in bs:
                if not any(b <= r <= b + RISE_WINDOW for r in self.rises):
                    sb.error(f"IRQ_COAL threshold {n}: no irq_cq_o[{q}] within "
                             f"{RISE_WINDOW} aclk of the record BRESP at {b}")
            if len(self._rises_after(c0)) != len(bs):
                sb.error(f"IRQ_COAL threshold {n}: {len(self._rises_after(c0))} interrupts "
                         f"for {len(bs)} records")
        # threshold 4, no timer: every fourth record
        await csr.qwrite(q, QREG_IRQ_COAL, 4)
        await self._clear_raw(q)
        c0 = env.mem_agent.mem.now()
        b0 = len(self.rec_b)
        await self._run([self._job(rng, q) for _ in range(8)])
        bs = self.rec_b[b0:]
        rises = self._rises_after(c0)
        want = [bs[3], bs[7]] if len(bs) == 8 else []
        if len(rises) != 2 or any(not w <= r <= w + RISE_WINDOW for w, r in zip(want, rises)):
            sb.error(f"IRQ_COAL threshold 4: interrupts at {rises}, at the 4th and 8th record "
                     f"BRESPs {want} (+{RISE_WINDOW}) expected")
        # threshold 8, timer T: two records, the interrupt T cycles after the first pending
        t_cyc = 400
        await csr.qwrite(q, QREG_IRQ_COAL, 8 | (t_cyc << 16))
        await self._clear_raw(q)
        c0 = env.mem_agent.mem.now()
        b0 = len(self.rec_b)
        await self._run([self._job(rng, q) for _ in range(2)], together=True)
        await aclk_cycles(env.dut.aclk, t_cyc + 50)
        bs = self.rec_b[b0:]
        rises = self._rises_after(c0)
        if len(bs) != 2 or len(rises) != 1 or \
                not bs[0] + t_cyc - 2 <= rises[0] <= bs[0] + t_cyc + RISE_WINDOW:
            sb.error(f"IRQ_COAL threshold 8 timer {t_cyc}: interrupts at {rises}, one at the "
                     f"first record BRESP {bs[:1]} + {t_cyc} expected")
        # threshold 3 with a timer, three records together: at the third, before the timer
        await csr.qwrite(q, QREG_IRQ_COAL, 3 | (2000 << 16))
        await self._clear_raw(q)
        c0 = env.mem_agent.mem.now()
        b0 = len(self.rec_b)
        await self._run([self._job(rng, q) for _ in range(3)], together=True)
        bs = self.rec_b[b0:]
        rises = self._rises_after(c0)
        if len(bs) != 3 or len(rises) != 1 or not bs[2] <= rises[0] <= bs[2] + RISE_WINDOW:
            sb.error(f"IRQ_COAL threshold 3 timer 2000: interrupts at {rises}, one at the "
                     f"third record BRESP {bs[2:]} expected")
        await aclk_cycles(env.dut.aclk, 2100)
        if len(self._rises_after(c0)) != 1:
            sb.error("IRQ_COAL threshold 3: the timer raised the interrupt again after the "
                     "count had (nothing was pending)")
        # a write of IRQ_COAL clears the pending count
        await csr.qwrite(q, QREG_IRQ_COAL, 3)
        await self._clear_raw(q)
        c0 = env.mem_agent.mem.now()
        await self._run([self._job(rng, q) for _ in range(2)])
        await csr.qwrite(q, QREG_IRQ_COAL, 3)
        await self._run([self._job(rng, q) for _ in range(2)])
        if self._rises_after(c0):
            sb.error(f"IRQ_COAL: an interrupt at {self._rises_after(c0)} although the write "
                     f"cleared the count after two of threshold 3")
        b0 = len(self.rec_b)
        await self._run([self._job(rng, q)])
        rises = self._rises_after(c0)
        if len(rises) != 1:
            sb.error(f"IRQ_COAL: {len(rises)} interrupts after the third record since the "
                     f"write, 1 expected")
        await csr.qwrite(q, QREG_IRQ_COAL, 0)
        got = await csr.qread(q, QREG_IRQ_COAL)
        if got != 0:
            sb.error(f"IRQ_COAL reads 0x{got:08x} after writing 0")
        await csr.qwrite(q, QREG_IRQ_COAL, 0xFFFF00FF)
        got = await csr.qread(q, QREG_IRQ_COAL)
        if got != 0xFFFF00FF:
            sb.error(f"IRQ_COAL reads 0x{got:08x} after writing 0xffff00ff (fields [7:0], "
                     f"[31:16])")
        await csr.qwrite(q, QREG_IRQ_COAL, 0)

    async def counters(self, rng, queues):
        env = self.env
        sb = env.sb
        csr = env.csr
        for q in queues:
            if q not in env.driver.qs:
                await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=True)
        for rnd in range(2):
            for q in queues:
                await csr.qwrite(q, QREG_CPL_CNT, 0)
                await csr.qwrite(q, QREG_ERR_CNT, 0)
                for name, off in (("CPL_CNT", QREG_CPL_CNT), ("ERR_CNT", QREG_ERR_CNT)):
                    got = await csr.qread(q, off)
                    if got:
                        sb.error(f"q{q} {name} reads {got} after the clearing write")
            want = {}
            items = []
            for q in queues:
                n_ok, n_bad = rng.randint(2, 6), rng.randint(1, 4)
                want[q] = (n_ok + n_bad, n_bad)
                jobs = [self._job(rng, q, irq=False) for _ in range(n_ok)] + \
                    [self._job(rng, q, irq=False, invalid=True) for _ in range(n_bad)]
                rng.shuffle(jobs)
                items += jobs
            for it in items:
                await env.driver.submit(it)
            for it in items:
                await wait_completed(env, it)
            while env.mem_agent.mem.pending_b:
                await aclk_cycles(env.dut.aclk, 4)
            await aclk_cycles(env.dut.aclk, 20)
            for q in queues:
                cpl = await csr.qread(q, QREG_CPL_CNT)
                err = await csr.qread(q, QREG_ERR_CNT)
                if (cpl, err) != want[q]:
                    sb.error(f"round {rnd}: q{q} CPL_CNT {cpl} ERR_CNT {err}, {want[q]} "
                             f"expected")
