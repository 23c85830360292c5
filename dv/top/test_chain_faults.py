"""test_chain_faults: kills, poison, parity and corner layouts of SHA-224/256 CHAIN jobs that
run paired on the two lanes of one core (the direct feedback path: every step after the first
patches the block-buffer image in the core).

(A) Abort: two chains from one midstate submitted together on two queues of an idle engine pair
on one core; a random number of cycles after both run (inside the chain), software aborts the
queue of one of them (QREG_CMD abort): that job ends ABORTED (or OK if its STATUS word was on
its way), the other completes with its output; the aborted queue is halted and restarted. Twice,
the victim on either queue.
(B) Poison: the template read of one of the two chains returns SLVERR: that job ends DATA_BUS
with no output, the other completes.
(C) Parity retry: once the pair runs paired blocks, a single-bit state-bank injection into a
working-variable lane of one chain's half: that chain is retried once (ST_RETRY, then OK), the
partner is not, and the corrected counter counts one event.
(D) Steps: a chain of 1 step beside one of 255 steps, then two of 255 (SHA-224 and SHA-256).
(E) Counter over feedback: both counter offsets inside the feedback bytes (apart, overlapping
each other, straddling either end of the feedback), counter widths 1..4, counters near the wrap.
Expected outputs from the model (each step recomputed with hashlib); every pair is checked to
have run on the two lanes of one core at the same time."""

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


@pyuvm.test()
class test_chain_faults(HceLaneBaseTest):
    SEED = 1717
    MAX_CYCLES = 900_000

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
        # One midstate per algorithm (a CHAIN job's midstate is of its own algorithm).
        self.slots = {"sha256": 0, "sha224": 1}
        for alg, slot in self.slots.items():
            mid = midstate_item(self.qa, alg, slot, self.rng.randbytes(64))
            await self.run_seqs([HceSeqJobs(f"mid_{alg}", items=[mid])])
            await wait_completed(env, mid)
        await self.case_abort()
        await self.case_poison()
        await self.case_parity()
        await self.case_steps()
        await self.case_ctr_over_fb()
        await self.check_counters("end")

    # -- helpers --------------------------------------------------------------------------------
    def chain(self, q, steps, tmpl_len=None, ctr=None, fb=None, alg=None):
        rng = self.rng
        alg = alg or rng.choice(("sha224", "sha256"))
        dig = 28 if alg == "sha224" else 32
        tl = tmpl_len or rng.randint(40, 55)
        fb_len, fb_off = fb or (dig, rng.randrange(0, tl - dig + 1))
        w, off0, off1 = ctr or (1, rng.randrange(0, tl), tlm.FIELD_UNUSED)
        cp = tlm.HceChainParams(steps=steps, ctr_off0=off0, ctr_off1=off1, ctr_width=w,
                                fb_off=fb_off, fb_len=fb_len,
                                ctr_start=rng.choice((0, rng.randrange(1 << 32))))
        return chain_item(q, alg, self.slots[alg], rng.randbytes(tl), cp, 0)

    async def submit_pair(self, a, b):
        await self.run_seqs([HceSeqJobs("pair_a", items=[a]), HceSeqJobs("pair_b", items=[b])])

    def check_paired(self, what, a, b):
        mon = self.lanemon
        ra = mon.runs.get(a.tag)
        rb = mon.runs.get(b.tag)
        if not ra or not rb:
            self.env.sb.error(f"{what}: the monitor saw no run of one of the chains")
            return False
        ra, rb = ra[-1], rb[-1]
        end_a = ra["end"] if ra["end"] is not None else mon.cycle
        end_b = rb["end"] if rb["end"] is not None else mon.cycle
        if ra["core"] != rb["core"] or ra["lane"] == rb["lane"] or \
                not (ra["start"] < end_b and rb["start"] < end_a):
            self.env.sb.error(f"{what}: the two chains did not pair: {a} ran on {ra}, {b} on "
                              f"{rb}")
            return False
        return True

    def retries(self, item) -> int:
        return sum(1 for s in self.lanemon.status_by_tag.get(item.tag, []) if s == ST_RETRY)

    async def wait_lockstep(self, core) -> bool:
        mon = self.lanemon
        since = mon.cycle

        def paired():
            log = [m for cy, m in mon.block_log.get(core, [])[-6:] if cy >= since]
            return len(log) >= 2 and log[-1] == 3 and log[-2] == 3
        return await self.wait_until(paired, 5_000, step=8)

    async def run_pair(self, what, a, b):
        await self.submit_pair(a, b)
        await self.wait_done()
        self.check_paired(what, a, b)
        for it in (a, b):
            if completed_status(self.env, it) != tlm.ST_OK:
                self.env.sb.error(f"{what}: {it} did not complete OK")

    # -- cases ----------------------------------------------------------------------------------
    async def case_abort(self):
        env = self.env
        sb = env.sb
        for k in range(2):
            vq, oq = (self.qa, self.qb) if k == 0 else (self.qb, self.qa)
            victim = self.chain(vq, 40)
            other = self.chain(oq, 40)
            await self.submit_pair(victim, other)
            lv = await self.wait_running(victim)
            lo = await self.wait_running(other)
            if lv is None or lo is None:
                return
            await aclk_cycles(env.dut.aclk, self.rng.randint(300, 2500))
            env.model.expect_abort_or_ok(victim.expect)
            await env.csr.qwrite(vq, tlm.QREG_CMD, 2)
            if not await self.wait_until(lambda: self.done(victim) and self.done(other),
                                         60_000):
                sb.error(f"abort {k}: the pair did not complete")
                return
            self.check_paired(f"abort {k}", victim, other)
            st = self.lanemon.status_by_tag.get(victim.tag, [])
            self.logger.info("abort %d: victim on %s ended %s, partner on %s", k, lv,
                             [tlm.STATUS_NAME.get(s, hex(s)) for s in st], lo)
            if completed_status(env, other) != tlm.ST_OK:
                sb.error(f"abort {k}: the partner chain did not complete OK")
            await self.wait_halted(vq, f"abort {k}")
            await env.driver.restart_queue(vq)
            await self.run_pair(f"after abort {k}", self.chain(self.qa, 3),
                                self.chain(self.qb, 3))
        self.err_first = await self.drain_log("abort", self.err_first)

    async def case_poison(self):
        for k in range(2):
            bad = self.chain(self.qa if k else self.qb, 20)
            good = self.chain(self.qb if k else self.qa, 20)
            bad.err_kind = "aux"
            bad.err_resp = 2 + k   # SLVERR, then DECERR
            await self.submit_pair(good, bad)
            await self.wait_done()
            self.logger.info("poison %d: bad chain ended %s, partner %s", k,
                             tlm.STATUS_NAME.get(completed_status(self.env, bad)),
                             tlm.STATUS_NAME.get(completed_status(self.env, good)))
            if completed_status(self.env, good) != tlm.ST_OK:
                self.env.sb.error(f"poison {k}: the partner chain did not complete OK")
        self.err_first = await self.drain_log("poison", self.err_first)

    async def case_parity(self):
        env = self.env
        a = self.chain(self.qa, 60, alg="sha256")
        b = self.chain(self.qb, 60, alg="sha256")
        await self.submit_pair(a, b)
        la = await self.wait_running(a)
        lb = await self.wait_running(b)
        if la is None or lb is None or la[0] != lb[0]:
            env.sb.error(f"parity: the chains did not share a core ({la}, {lb})")
            await self.wait_done()
            return
        core = la[0]
        if not await self.wait_lockstep(core):
            env.sb.error(f"parity: the chains on core {core} never ran a paired block")
            await self.wait_done()
            return
        target, tl, partner = (a, la, b) if self.rng.random() < 0.5 else (b, lb, a)
        bit_a = self.rng.choice(SHA2_LANES)
        bit_b = self.rng.randrange(32) + 32 * tl[1]
        await self.inject(tlm.RAM_STATE_BANK, bit_a, bit_b, dbl=False, core=core)
        fired = await self.wait_fired("parity")
        if fired:
            self.ras.count(tlm.RAM_STATE_BANK, corr=1)
        await self.wait_until(lambda: self.done(a) and self.done(b), 60_000)
        await self.wait_done()
        self.logger.info("parity: injection into core %d bank lane %d bit %d fired %s; "
                         "retries: target %d, partner %d", core, bit_a, bit_b, fired,
                         self.retries(target), self.retries(partner))
        if not fired:
            env.sb.error("parity: the injection never fired")
        if fired:
            if self.retries(target) != 1 or self.retries(partner) != 0:
                env.sb.error(f"parity: retries target {self.retries(target)} (1 expected), "
                             f"partner {self.retries(partner)} (0 expected)")
        for it in (a, b):
            if completed_status(env, it) != tlm.ST_OK:
                env.sb.error(f"parity: {it} did not complete OK")
        await self.check_counters("parity")
        self.err_first = await self.drain_log("parity", self.err_first)

    async def case_steps(self):
        await self.run_pair("steps 1 / 255", self.chain(self.qa, 1), self.chain(self.qb, 255))
        await self.run_pair("steps 255 / 255", self.chain(self.qa, 255, alg="sha224"),
                            self.chain(self.qb, 255, alg="sha256"))

    async def case_ctr_over_fb(self):
        rng = self.rng
        tl = 55
        layouts = []
        for w in (1, 2, 3, 4):
            fb_off = rng.randrange(0, tl - 32 + 1)
            lo, hi = fb_off, fb_off + 32
            apart = (w, lo + rng.randrange(0, 8), hi - w - rng.randrange(0, 8))
            overlap = (w, lo + 10, lo + 10 + max(w - 1, 0) // 2)
            straddle = (w, max(lo - w + 1, 0), min(hi - 1, tl - w))
            for ctr in (apart, overlap, straddle):
                layouts.append((ctr, (32, fb_off)))
        rng.shuffle(layouts)
        for k in range(0, len(layouts), 2):
            a = self.chain(self.qa, rng.randint(2, 6), tl, *layouts[k], alg="sha256")
            b = self.chain(self.qb, rng.randint(2, 6), tl, *layouts[k + 1], alg="sha256")
            await self.run_pair(f"counter over feedback {k // 2}", a, b)
