"""test_parity_retry: state-bank parity injection at the top level (REG_INJECT with
RAM_STATE_BANK and the core field, INJECT_BITS bit a = bank lane, bit b = data bit), armed
while the target job runs on the core the lane monitor names, other queues running random
traffic throughout.

Rules (register map, unit interfaces "Parity retry", core "Lane parity"): an injection flips
data bit b (and b ^ 32 when double) of the next write of bank lane a; in the SHA-224/256 mode
the lower half belongs to job lane 0 and the upper half to job lane 1, otherwise both halves
to lane 0. A job lane whose attempt sees exactly one parity group is retried once (an ST_RETRY
STATUS word, seen by the monitor) and completes OK with the correct digest; the RAS unit counts
one corrected state-bank event per retry and logs nothing. Any other outcome (two groups, or a
group in the retry) ends the job STATE_PARITY (detail: halves, lowest bank lane, single-group
flag), one uncorrectable count, one error-log record naming the state bank, the error
interrupt, and the queue's policy (HALT: later jobs wait for the restart; CONTINUE: they run).

Flips into a paired core are armed once a paired block runs (two paired CORE_BLOCK handshakes
seen by the monitor): a flip into lane 1's half before the lane joins is overwritten by its
CORE_INIT and, as specified, not reported.

Cases: (1) single flip in a 64-bit job (SHA-512), (2) single flip in one lane of a paired
SHA-256 core (only that lane retried, its partner untouched), (3) double flip in a SHA-512 job
on a HALT queue (STATE_PARITY, halt, restart), (4) double flip in a SHA3-256 job on a CONTINUE
queue, (5) double flip on a paired SHA-256 core (one group per job lane: both lanes retried,
two corrected counts), (6) a single flip, then a second one in the retry of the same job (the
retry ends STATE_PARITY, the partner completes). The counters are read and compared after each
case, and the error log is drained against the error completions."""

import random

import cocotb
import pyuvm

import hce_tlm as tlm
from hce_lane_base_test import HceLaneBaseTest
from hce_lane_monitor import ST_RETRY
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs
from hce_seq_random import HceSeqRandom

# Bank lanes a job reads after every write of them (core page, state bank and lane parity):
# the SHA-2 working variables a..g in R16..R22, checked in every round (a schedule word written
# late in a block may never be read before the next block load, and h in R23 has entered the
# next pre-add as g, so most writes of those are never read and a flip there is, as specified,
# never reported), and the Keccak rate lanes 0..20 (read by the next round or by the final
# digest copy).
SHA2_LANES = tuple(range(16, 23))
KECCAK_LANES = tuple(range(21))


@pyuvm.test()
class test_parity_retry(HceLaneBaseTest):
    SEED = 833
    MAX_CYCLES = 900_000

    def long_item(self, rng, q, alg, length=4096):
        it = make_item(rng, q, alg, length)
        it.out_len = 0
        return it

    async def main(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        mem.set_backpressure(0.05, 0.05, 0.05, 0.05, 0.05)
        rng = random.Random(self.SEED)
        self.rng = rng
        nq = self.cfg.num_queues
        self.qh, self.qc = 0, 1
        await env.driver.setup_queue(self.qh, sq_log2=3, cq_log2=3, halt_policy=True)
        await env.driver.setup_queue(self.qc, sq_log2=3, cq_log2=3)
        self.bg_queues = list(range(2, nq))
        for q in self.bg_queues:
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3, irq_mode=q % 2 == 0)
        await self.clear_counters()
        self.err_first = 0
        cases = (self.case_single_64, self.case_single_paired, self.case_double_halt,
                 self.case_double_continue, self.case_double_paired, self.case_retry_fails)
        for k, case in enumerate(cases):
            bg = self.background(k)
            await case(k)
            for t in bg:
                await t
            await self.wait_done()
            await self.check_counters(f"case {k}")
            first = self.err_first
            self.err_first = await self.drain_log(f"case {k}", self.err_first)
            await self.check_err_irq(f"case {k}", expect_set=self.err_first > first)

    def background(self, k):
        """Random traffic on the other queues (none on Secure-boot, which has two queues).
        No SHA-224/256 here, so no background job pairs into a target core."""
        algs = ("sha384", "sha512", "sha3_256", "shake128", "sha3_512", "cshake256")
        return [cocotb.start_soon(HceSeqRandom(f"bg{k}_{q}", queue=q, count=3, max_len=1500,
                                               rng=self.rng, algs=algs,
                                               max_gap_ns=400).start(self.env.seqr))
                for q in self.bg_queues]

    def retries(self, item) -> int:
        return sum(1 for s in self.lanemon.status_by_tag.get(item.tag, []) if s == ST_RETRY)

    def check_retries(self, what, item, want):
        got = self.retries(item)
        if got != want:
            self.env.sb.error(f"{what}: {item} saw {got} ST_RETRY STATUS words, {want} "
                              f"expected")

    async def submit(self, items):
        await self.run_seqs([HceSeqJobs(f"t{it.queue}", items=[it]) for it in items])

    async def inject_into(self, what, item, dbl, half=None, lanes=SHA2_LANES):
        """Arm one injection into the core running item; returns (core, lane, bit_a, bit_b)
        or None."""
        loc = await self.wait_running(item)
        if loc is None:
            return None
        core, lane = loc
        bit_a = self.rng.choice(lanes)
        bit_b = self.rng.randrange(32) + 32 * (lane if half is None else half)
        await self.inject(tlm.RAM_STATE_BANK, bit_a, bit_b, dbl=dbl, core=core)
        self.logger.info("%s: %s injection into core %d (job lane %d) bank lane %d bit %d",
                         what, "double" if dbl else "single", core, lane, bit_a, bit_b)
        if not await self.wait_fired(what):
            return None
        return core, lane, bit_a, bit_b

    # -- cases ----------------------------------------------------------------------------------
    async def case_single_64(self, k):
        it = self.long_item(self.rng, self.qc, "sha512")
        await self.submit([it])
        if await self.inject_into(f"case {k}", it, dbl=False, half=self.rng.randrange(2)):
            self.ras.count(tlm.RAM_STATE_BANK, corr=1)
        await self.wait_until(lambda: self.done(it), 60_000)
        self.check_retries(f"case {k}", it, 1)

    async def pair(self, alg_a="sha256", alg_b="sha256"):
        a = self.long_item(self.rng, self.qc, alg_a)
        b = self.long_item(self.rng, self.qh, alg_b)
        await self.submit([a, b])
        la = await self.wait_running(a)
        lb = await self.wait_running(b)
        if la is None or lb is None or la[0] != lb[0]:
            self.env.sb.error(f"the SHA-256 pair did not share a core ({la}, {lb})")
            return a, b, False
        # inject only once the two lanes run in lockstep, so that the flip lands in a half that
        # the lane's job uses (a flip into lane 1's half before it joins is overwritten by its
        # CORE_INIT and, as specified, not reported)
        core = la[0]
        if not await self.wait_lockstep(core):
            self.env.sb.error(f"the SHA-256 pair on core {core} never ran a paired block")
            return a, b, False
        return a, b, True

    async def wait_lockstep(self, core, stop=None) -> bool:
        """Until a paired block runs on the core: two CORE_BLOCK handshakes with both lanes
        from now on (the core queues one command beyond the one it runs, so a handshake marks
        the start of the previous block)."""
        mon = self.lanemon
        since = mon.cycle

        def paired():
            log = [m for cy, m in mon.block_log.get(core, [])[-6:] if cy >= since]
            return len(log) >= 2 and log[-1] == 3 and log[-2] == 3
        return await self.wait_until(lambda: paired() or (stop is not None and stop()), 5_000,
                                     step=8)

    async def case_single_paired(self, k):
        a, b, paired = await self.pair("sha256", self.rng.choice(("sha224", "sha256")))
        target, partner = (a, b) if self.rng.random() < 0.5 else (b, a)
        if paired and await self.inject_into(f"case {k}", target, dbl=False):
            self.ras.count(tlm.RAM_STATE_BANK, corr=1)
        await self.wait_until(lambda: self.done(a) and self.done(b), 60_000)
        if paired:
            self.check_retries(f"case {k} target", target, 1)
            self.check_retries(f"case {k} partner", partner, 0)

    async def case_double_halt(self, k):
        env = self.env
        it = self.long_item(self.rng, self.qh, "sha512")
        bit_a = self.rng.choice(SHA2_LANES)
        await self.submit([it])
        loc = await self.wait_running(it)
        if loc is None:
            return
        tlm.expect_poisoned(it.expect, tlm.ST_STATE_PARITY,
                            tlm.state_parity_detail(0b11, bit_a, False))
        it.expect.halts = True
        bit_b = self.rng.randrange(64)
        await self.inject(tlm.RAM_STATE_BANK, bit_a, bit_b, dbl=True, core=loc[0])
        if await self.wait_fired(f"case {k}"):
            self.ras.count(tlm.RAM_STATE_BANK, uncorr=1)
        await self.wait_until(lambda: self.done(it), 60_000)
        self.check_retries(f"case {k}", it, 0)
        await self.wait_halted(self.qh, f"case {k}")
        behind = [self.long_item(self.rng, self.qh, self.rng.choice(("sha256", "sha3_256")),
                                 self.rng.randint(0, 300)) for _ in range(2)]
        await self.submit(behind)
        await self.check_held_then_restart(self.qh, behind, f"case {k}")

    async def case_double_continue(self, k):
        it = self.long_item(self.rng, self.qc, "sha3_256")
        bit_a = self.rng.choice(KECCAK_LANES)
        await self.submit([it])
        loc = await self.wait_running(it)
        if loc is None:
            return
        tlm.expect_poisoned(it.expect, tlm.ST_STATE_PARITY,
                            tlm.state_parity_detail(0b11, bit_a, False))
        await self.inject(tlm.RAM_STATE_BANK, bit_a, self.rng.randrange(64), dbl=True,
                          core=loc[0])
        if await self.wait_fired(f"case {k}"):
            self.ras.count(tlm.RAM_STATE_BANK, uncorr=1)
        later = [self.long_item(self.rng, self.qc, "sha256", self.rng.randint(0, 500))
                 for _ in range(2)]
        await self.submit(later)
        await self.wait_until(lambda: all(self.done(x) for x in [it] + later), 60_000)
        self.check_retries(f"case {k}", it, 0)

    async def case_double_paired(self, k):
        a, b, paired = await self.pair()
        if paired and await self.inject_into(f"case {k}", a, dbl=True):
            # bit b and b ^ 32: one half of each job lane, one group each
            self.ras.count(tlm.RAM_STATE_BANK, corr=2)
        await self.wait_until(lambda: self.done(a) and self.done(b), 60_000)
        if paired:
            self.check_retries(f"case {k} lane 0", a, 1)
            self.check_retries(f"case {k} lane 1", b, 1)

    async def case_retry_fails(self, k):
        sb = self.env.sb
        a, b, paired = await self.pair()
        target, partner = (a, b) if self.rng.random() < 0.5 else (b, a)
        if not paired:
            await self.wait_until(lambda: self.done(a) and self.done(b), 60_000)
            return
        tlm.expect_poisoned(target.expect, tlm.ST_STATE_PARITY, None)
        if target.queue == self.qh:
            target.expect.halts = True
        first = await self.inject_into(f"case {k} first", target, dbl=False)
        if first is None:
            return
        self.ras.count(tlm.RAM_STATE_BANK, corr=1)
        mon = self.lanemon

        def retry_running():
            runs = mon.runs.get(target.tag, [])
            return len(runs) >= 2 and runs[-1]["end"] is None
        if not await self.wait_until(retry_running, 30_000, step=8):
            sb.error(f"case {k}: the retry of {target} was never seen running")
            await self.wait_until(lambda: self.done(a) and self.done(b), 60_000)
            return
        core = mon.runs[target.tag][-1]["core"]
        if not self.done(partner):
            await self.wait_lockstep(core, lambda: self.done(partner))
        second = await self.inject_into(f"case {k} second", target, dbl=False)
        if second is not None:
            core, lane, bit_a, bit_b = second
            target.expect.detail = tlm.state_parity_detail(1 << (bit_b >> 5), bit_a, True)
            self.ras.count(tlm.RAM_STATE_BANK, uncorr=1)
        await self.wait_until(lambda: self.done(a) and self.done(b), 60_000)
        self.check_retries(f"case {k} target", target, 1)
        self.check_retries(f"case {k} partner", partner, 0)
        if target.queue == self.qh:
            await self.wait_halted(self.qh, f"case {k}")
            await self.env.driver.restart_queue(self.qh)
