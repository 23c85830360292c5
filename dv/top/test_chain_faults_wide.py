"""test_chain_faults_wide: kills, poison, parity and corner layouts of SHA-384/512 and Keccak
CHAIN jobs (the direct feedback path: every step after the first is a CORE_INIT that patches
the block-buffer image in the core from H0..H7 or from state lanes 0..7, then one CORE_BLOCK).
A 64-bit or Keccak job holds its whole core, so the two chains of a case run on two cores
(Datacenter-RoT) or one after the other (Secure-boot).

(A) Abort: a SHA-512 or SHAKE256 chain of 40 steps beside another on a second queue; a random
number of cycles after the victim runs (inside the chain), software aborts its queue (QREG_CMD
abort): the victim ends ABORTED (or OK if its STATUS word was on its way), the other completes
with its output; the aborted queue is halted and restarted, then two short chains complete.
Once per algorithm.
(B) Poison: the template read of one chain returns SLVERR, then DECERR: that job ends DATA_BUS
with no output, the other completes.
(C) Parity retry: once the chain has run a few steps, a single-bit state-bank injection into
its core (SHA-512: a working-variable lane, any of the 64 bits; SHAKE256: any of the 25 lanes):
the chain is retried once (ST_RETRY, then OK) and the corrected counter counts one event.
(D) Steps: 1 and 255 steps for SHA-512, SHA-384, SHAKE256 and SHA3-256.
(E) Counter over feedback: both counter offsets inside the feedback bytes (apart, overlapping
each other, straddling either end of the feedback), counter widths 1..4, the longest templates
(111 bytes for SHA-512, 135 for SHAKE256), feedback of the whole digest (64 bytes) or of 32
bytes at random offsets, counters near the wrap.
Expected outputs from the model (each step recomputed with hashlib)."""

import random

import pyuvm

import hce_tlm as tlm
from hce_cts_items import chain_item, completed_status, midstate_item, require_cts
from hce_lane_base_test import HceLaneBaseTest
from hce_lane_monitor import ST_RETRY
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed
from hce_timing import aclk_cycles

SHA2_LANES = tuple(range(16, 23))   # bank lanes read after every write (see test_parity_retry)
ALGS = ("sha512", "sha384", "shake256", "sha3_256")
FB_LEN = {"sha512": 64, "sha384": 48, "shake256": 32, "sha3_256": 32}


@pyuvm.test()
class test_chain_faults_wide(HceLaneBaseTest):
    SEED = 2718
    MAX_CYCLES = 1_500_000

    async def main(self):
        env = self.env
        await require_cts(env, tlm.OP_CHAIN)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        mem.set_backpressure(0.05, 0.05, 0.05, 0.05, 0.05)
        self.rng = random.Random(self.SEED)
        self.qa, self.qb = 0, 1
        for q in (self.qa, self.qb):
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3, irq_mode=True)
        await self.clear_counters()
        self.err_first = 0
        self.slots = {alg: k for k, alg in enumerate(ALGS)}
        for alg, slot in self.slots.items():
            nblk = 1 if alg in ("sha512", "shake256") else 0
            mid = midstate_item(self.qa, alg, slot,
                                self.rng.randbytes(nblk * tlm.BLOCK_BYTES[alg]))
            await self.run_seqs([HceSeqJobs(f"mid_{alg}", items=[mid])])
            await wait_completed(env, mid)
        await self.case_abort()
        await self.case_poison()
        await self.case_parity()
        await self.case_steps()
        await self.case_ctr_over_fb()
        await self.check_counters("end")

    # -- helpers --------------------------------------------------------------------------------
    def chain(self, q, alg, steps, tmpl_len=None, ctr=None, fb=None):
        rng = self.rng
        tmax = tlm.cts_template_max(tlm.OP_CHAIN, alg)
        fbl = FB_LEN[alg]
        tl = tmpl_len or rng.randint(fbl + 8, tmax)
        fb_len, fb_off = fb or (fbl, rng.randrange(0, tl - fbl + 1))
        w, off0, off1 = ctr or (rng.randint(1, 4), rng.randrange(0, tl - 4), tlm.FIELD_UNUSED)
        cp = tlm.HceChainParams(steps=steps, ctr_off0=off0, ctr_off1=off1, ctr_width=w,
                                fb_off=fb_off, fb_len=fb_len,
                                ctr_start=rng.choice((0, (1 << (8 * w)) - 2,
                                                      rng.randrange(1 << 32))))
        out_len = rng.choice((0, 0, 20, 100)) if alg.startswith("shake") else 0
        return chain_item(q, alg, self.slots[alg], rng.randbytes(tl), cp, out_len)

    async def run_two(self, what, a, b):
        await self.run_seqs([HceSeqJobs("two_a", items=[a]), HceSeqJobs("two_b", items=[b])])
        await self.wait_done()
        for it in (a, b):
            if completed_status(self.env, it) != tlm.ST_OK:
                self.env.sb.error(f"{what}: {it} did not complete OK")

    def retries(self, item) -> int:
        return sum(1 for s in self.lanemon.status_by_tag.get(item.tag, []) if s == ST_RETRY)

    # -- cases ----------------------------------------------------------------------------------
    async def case_abort(self):
        env = self.env
        sb = env.sb
        for k, alg in enumerate(("sha512", "shake256")):
            vq, oq = (self.qa, self.qb) if k == 0 else (self.qb, self.qa)
            victim = self.chain(vq, alg, 40)
            other = self.chain(oq, self.rng.choice(ALGS), 20)
            await self.run_seqs([HceSeqJobs("victim", items=[victim]),
                                 HceSeqJobs("other", items=[other])])
            lv = await self.wait_running(victim)
            if lv is None:
                return
            await aclk_cycles(env.dut.aclk, self.rng.randint(300, 1500))
            env.model.expect_abort_or_ok(victim.expect)
            await env.csr.qwrite(vq, tlm.QREG_CMD, 2)
            if not await self.wait_until(lambda: self.done(victim) and self.done(other),
                                         120_000):
                sb.error(f"abort {alg}: the chains did not complete")
                return
            st = self.lanemon.status_by_tag.get(victim.tag, [])
            self.logger.info("abort %s: victim on %s ended %s", alg, lv,
                             [tlm.STATUS_NAME.get(s, hex(s)) for s in st])
            if completed_status(env, other) != tlm.ST_OK:
                sb.error(f"abort {alg}: the other chain did not complete OK")
            await self.wait_halted(vq, f"abort {alg}")
            await env.driver.restart_queue(vq)
            await self.run_two(f"after abort {alg}", self.chain(self.qa, alg, 3),
                               self.chain(self.qb, alg, 2))
        self.err_first = await self.drain_log("abort", self.err_first)

    async def case_poison(self):
        for k, alg in enumerate(("sha512", "shake256")):
            bad = self.chain(self.qa if k else self.qb, alg, 20)
            good = self.chain(self.qb if k else self.qa, alg, 20)
            bad.err_kind = "aux"
            bad.err_resp = 2 + k   # SLVERR, then DECERR
            await self.run_seqs([HceSeqJobs("good", items=[good]),
                                 HceSeqJobs("bad", items=[bad])])
            await self.wait_done()
            self.logger.info("poison %s: bad chain ended %s, other %s", alg,
                             tlm.STATUS_NAME.get(completed_status(self.env, bad)),
                             tlm.STATUS_NAME.get(completed_status(self.env, good)))
            if completed_status(self.env, good) != tlm.ST_OK:
                self.env.sb.error(f"poison {alg}: the other chain did not complete OK")
        self.err_first = await self.drain_log("poison", self.err_first)

    async def case_parity(self):
        env = self.env
        for alg in ("sha512", "shake256"):
            a = self.chain(self.qa, alg, 60)
            await self.run_seqs([HceSeqJobs("parity", items=[a])])
            la = await self.wait_running(a)
            if la is None:
                env.sb.error(f"parity {alg}: the chain never ran")
                await self.wait_done()
                continue
            core = la[0]
            await aclk_cycles(env.dut.aclk, self.rng.randint(200, 600))
            if alg == "sha512":
                bit_a = self.rng.choice(SHA2_LANES)
            else:
                bit_a = self.rng.randrange(25)
            bit_b = self.rng.randrange(64)
            await self.inject(tlm.RAM_STATE_BANK, bit_a, bit_b, dbl=False, core=core)
            fired = await self.wait_fired(f"parity {alg}")
            if fired:
                self.ras.count(tlm.RAM_STATE_BANK, corr=1)
            await self.wait_until(lambda: self.done(a), 120_000)
            await self.wait_done()
            self.logger.info("parity %s: injection into core %d bank lane %d bit %d fired %s; "
                             "retries %d", alg, core, bit_a, bit_b, fired, self.retries(a))
            if not fired:
                env.sb.error(f"parity {alg}: the injection never fired")
            elif self.retries(a) != 1:
                env.sb.error(f"parity {alg}: {self.retries(a)} retries, 1 expected")
            if completed_status(env, a) != tlm.ST_OK:
                env.sb.error(f"parity {alg}: {a} did not complete OK")
            await self.check_counters(f"parity {alg}")
            self.err_first = await self.drain_log(f"parity {alg}", self.err_first)

    async def case_steps(self):
        for alg in ALGS:
            await self.run_two(f"steps 1 / 255 {alg}", self.chain(self.qa, alg, 1),
                               self.chain(self.qb, alg, 255))

    async def case_ctr_over_fb(self):
        rng = self.rng
        for alg in ("sha512", "shake256"):
            tl = tlm.cts_template_max(tlm.OP_CHAIN, alg)
            layouts = []
            for w in (1, 2, 3, 4):
                fbl = rng.choice((FB_LEN[alg], 32))
                fb_off = rng.randrange(0, tl - fbl + 1)
                lo, hi = fb_off, fb_off + fbl
                apart = (w, lo + rng.randrange(0, 8), hi - w - rng.randrange(0, 8))
                overlap = (w, lo + 10, lo + 10 + max(w - 1, 0) // 2)
                straddle = (w, max(lo - w + 1, 0), min(hi - 1, tl - w))
                for ctr in (apart, overlap, straddle):
                    layouts.append((ctr, (fbl, fb_off)))
            rng.shuffle(layouts)
            for k in range(0, len(layouts), 2):
                a = self.chain(self.qa, alg, rng.randint(2, 6), tl, *layouts[k])
                b = self.chain(self.qb, alg, rng.randint(2, 6), tl, *layouts[k + 1])
                await self.run_two(f"counter over feedback {alg} {k // 2}", a, b)
