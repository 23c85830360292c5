"""test_sample_errors: the error paths of SAMPLE jobs beside clean traffic on the other queues.

Cases: (1) SLVERR and DECERR on the seed read: DATA_BUS, nothing written, an error-log record;
(1b) a single- and a double-bit read-buffer flip in the seed (corrected, or DATA_ECC with no
output); (2) SLVERR on the coefficient writes: WRITE_BUS; (3) a single state-bank parity flip into the
core running a long SAMPLE job (ML-DSA RejNTTPoly, N = 1,024, about 19 SHAKE128 blocks): the
job is retried once (one ST_RETRY STATUS word) and completes OK with the model's coefficients,
one corrected state-bank count; (4) a double flip: STATE_PARITY, one uncorrectable count, one
error-log record; (5) an abort of the SAMPLE job's queue while it runs: ABORTED (or OK when its
STATUS word was already on its way), the destination holds only a prefix of the coefficients
(specification: "SAMPLE jobs", abort and kill), the halted queue restarts and a SAMPLE job
runs clean. Counters and the error log are checked after each case."""

import random

import cocotb
import pyuvm

import hce_sample_model as sm
import hce_tlm as tlm
from hce_lane_base_test import HceLaneBaseTest
from hce_sample_items import (ML_DSA_REJ_NTT, ML_KEM_SAMPLE_NTT, check_prefix, require_sample,
                              sample_item, standard_item)
from hce_seq_jobs import HceSeqJobs
from hce_seq_random import HceSeqRandom
from hce_timing import aclk_cycles

KECCAK_LANES = tuple(range(21))
ST_RETRY = 0x7F


@pyuvm.test()
class test_sample_errors(HceLaneBaseTest):
    SEED = 2203
    MAX_CYCLES = 1_200_000

    async def main(self):
        env = self.env
        await require_sample(env)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        mem.set_backpressure(0.05, 0.05, 0.05, 0.05, 0.05)
        self.rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        self.qh, self.qc = 0, 1
        await env.driver.setup_queue(self.qh, sq_log2=3, cq_log2=3, halt_policy=True)
        await env.driver.setup_queue(self.qc, sq_log2=3, cq_log2=3)
        self.bg_queues = list(range(2, nq))
        for q in self.bg_queues:
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3, irq_mode=q % 2 == 0)
        await self.clear_counters()
        self.err_first = 0
        cases = (self.case_seed_bus, self.case_seed_ecc, self.case_write_bus,
                 self.case_parity_single, self.case_parity_double, self.case_abort)
        for k, case in enumerate(cases):
            # the read-buffer flip must land in the SAMPLE job's seed: no other traffic then
            quiet = case == self.case_seed_ecc
            bg = [] if quiet else [cocotb.start_soon(HceSeqRandom(f"bg{k}_{q}", queue=q, count=3, max_len=1200,
                                                 rng=self.rng, max_gap_ns=400,
                                                 algs=("sha256", "sha3_256", "shake128",
                                                       "sha512")).start(env.seqr))
                  for q in self.bg_queues]
            await case(k)
            for t in bg:
                await t
            await self.wait_done()
            await self.check_counters(f"case {k}")
            first = self.err_first
            self.err_first = await self.drain_log(f"case {k}", self.err_first)
            await self.check_err_irq(f"case {k}", expect_set=self.err_first > first)

    async def submit(self, items):
        await self.run_seqs([HceSeqJobs(f"t{it.queue}_{it.tag}", items=[it]) for it in items])

    def long_sample(self, q, n=sm.COEF_MAX):
        return standard_item(q, ML_DSA_REJ_NTT, self.rng, n=n)

    def retries(self, item) -> int:
        return sum(1 for s in self.lanemon.status_by_tag.get(item.tag, []) if s == ST_RETRY)

    async def case_seed_bus(self, k):
        items = []
        for resp in (2, 3):  # SLVERR, DECERR
            it = sample_item(self.qc, "shake128", self.rng.randbytes(self.rng.randint(192, 400)),
                             12, 12, sm.ML_KEM_Q, 256, 2, rng=self.rng)
            it.err_kind = "src"
            it.err_resp = resp
            items.append(it)
        clean = standard_item(self.qc, ML_KEM_SAMPLE_NTT, self.rng)
        await self.submit(items + [clean])
        await self.wait_until(lambda: all(self.done(x) for x in items + [clean]), 60_000)
        for it in items:
            if it.expect.status != tlm.ST_DATA_BUS:
                self.env.sb.error(f"case {k}: the model predicts "
                                  f"{tlm.STATUS_NAME.get(it.expect.status)} for a seed read "
                                  f"error, DATA_BUS expected")

    async def case_seed_ecc(self, k):
        """A read-buffer flip armed with no other traffic lands in the next SAMPLE job's seed:
        single-bit corrected and counted (the job completes OK), double-bit poison (DATA_ECC,
        no output, one uncorrectable count and a log record)."""
        for dbl in (False, True):
            await self.wait_done()
            await self.inject(tlm.RAM_RD_BUF, self.rng.randrange(8), self.rng.randrange(8, 64),
                              dbl=dbl)
            it = sample_item(self.qc, "shake128", self.rng.randbytes(self.rng.randint(500, 1500)),
                             12, 12, sm.ML_KEM_Q, 256, 2, rng=self.rng)
            await self.submit([it])
            if dbl:
                tlm.expect_poisoned(it.expect, tlm.ST_DATA_ECC, None)
            if await self.wait_fired(f"case {k} {'double' if dbl else 'single'}"):
                self.ras.count(tlm.RAM_RD_BUF, uncorr=1 if dbl else 0, corr=0 if dbl else 1)
            await self.wait_until(lambda: self.done(it), 60_000)

    async def case_write_bus(self, k):
        it = standard_item(self.qc, ML_KEM_SAMPLE_NTT, self.rng)
        it.err_kind = "dst"
        await self.submit([it])
        await self.wait_until(lambda: self.done(it), 60_000)

    async def inject_running(self, what, item, dbl):
        loc = await self.wait_running(item)
        if loc is None:
            return None
        # Past the seed's absorb, into the squeeze permutations.
        await aclk_cycles(self.env.dut.aclk, self.rng.randint(60, 200))
        bit_a = self.rng.choice(KECCAK_LANES)
        bit_b = self.rng.randrange(64)
        await self.inject(tlm.RAM_STATE_BANK, bit_a, bit_b, dbl=dbl, core=loc[0])
        self.logger.info("%s: %s flip into core %d bank lane %d bit %d", what,
                         "double" if dbl else "single", loc[0], bit_a, bit_b)
        if not await self.wait_fired(what):
            return None
        return bit_a

    async def case_parity_single(self, k):
        it = self.long_sample(self.qc)
        await self.submit([it])
        if await self.inject_running(f"case {k}", it, dbl=False) is not None:
            self.ras.count(tlm.RAM_STATE_BANK, corr=1)
        await self.wait_until(lambda: self.done(it), 100_000)
        if self.retries(it) != 1:
            self.env.sb.error(f"case {k}: {self.retries(it)} ST_RETRY words for the SAMPLE job, "
                              f"1 expected")

    async def case_parity_double(self, k):
        it = self.long_sample(self.qc)
        await self.submit([it])
        loc = await self.wait_running(it)
        if loc is None:
            return
        await aclk_cycles(self.env.dut.aclk, self.rng.randint(60, 200))
        bit_a = self.rng.choice(KECCAK_LANES)
        tlm.expect_poisoned(it.expect, tlm.ST_STATE_PARITY,
                            tlm.state_parity_detail(0b11, bit_a, False))
        # a killed SAMPLE job may have written a prefix of its coefficients (the scoreboard
        # checks the bytes): its out_bytes is not predicted
        it.expect.out_bytes = None
        await self.inject(tlm.RAM_STATE_BANK, bit_a, self.rng.randrange(64), dbl=True,
                          core=loc[0])
        if await self.wait_fired(f"case {k}"):
            self.ras.count(tlm.RAM_STATE_BANK, uncorr=1)
        await self.wait_until(lambda: self.done(it), 100_000)
        if self.retries(it) != 0:
            self.env.sb.error(f"case {k}: a double flip was retried")

    async def case_abort(self, k):
        env = self.env
        q = self.qh
        for rnd in range(3):
            it = self.long_sample(q)
            await self.submit([it])
            before = env.mem_agent.read(it.expect.dst_buf, it.out_len)
            if await self.wait_running(it) is None:
                return
            await aclk_cycles(env.dut.aclk, self.rng.randint(20, 500))
            env.model.expect_abort_or_ok(it.expect)
            await env.csr.qwrite(q, tlm.QREG_CMD, 2)
            if not await self.wait_until(lambda: self.done(it), 60_000):
                env.sb.error(f"case {k}: the aborted SAMPLE job did not complete")
                return
            st = self.lanemon.status_by_tag.get(it.tag, [])
            n = check_prefix(env, it, before, f"case {k} round {rnd}")
            self.logger.info("case %d round %d: SAMPLE job ended %s, %d of %d bytes written",
                             k, rnd, [tlm.STATUS_NAME.get(s, hex(s)) for s in st], n,
                             it.out_len)
            await self.wait_halted(q, f"case {k}")
            await env.driver.restart_queue(q)
            clean = standard_item(q, ML_KEM_SAMPLE_NTT, self.rng)
            await self.submit([clean])
            await self.wait_until(lambda: self.done(clean), 60_000)
