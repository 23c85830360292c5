"""test_retry_pass: a parity-retried job does not hold back other jobs' output (output arbiter,
"Retry hold"; write DMA, rewind).

A SHAKE256 job with a long output runs on one core while write responses take 1,200 to 1,300
aclk; once its first output words have left, one state-bank parity flip is armed into its core,
so its first attempt ends ST_RETRY with many output bursts still waiting for their BRESPs. The
retry's DATA words must wait for those BRESPs (no older write lands after a newer one) and must
not hold the output FIFO meanwhile: short jobs on another queue, running on the other cores,
keep sending their output. The test samples the output FIFO's input (the engine side) every
eclk cycle: from the ST_RETRY word until the write DMA has every BRESP of the first attempt
(the window in which a retry word at the FIFO's head would block it), the longest wait of
another job's word for the FIFO must stay well below the write latency, and other jobs' words
must have passed in that window. The retried job's digest, its single ST_RETRY, the one
corrected state-bank count and every other job's result are checked as usual. On Secure-boot
(one core) the retried job holds the only core, so no other job's word can pass during the
hold; the figures are printed and only the correct results are checked there. Figures (INFO):
the longest wait of another job's word from the ST_RETRY word until the write DMA has every
BRESP of the first attempt (the job's rewind-done toggle, seen on hce_top's eclk-side net), that
time, the retry's hold (ST_RETRY to its first DATA word), and the other jobs' words that passed
meanwhile. Every queue polls and no job asks for an interrupt (a record's BRESP takes longer
than the driver's interrupt rule). With the arbiter's hold removed (the write DMA's own hold at
the FIFO head, the former behaviour; a copy of the source, not kept) the test fails.

Then a second long SHAKE256 job is retried the same way and its queue is aborted (QCMD abort)
while the retry waits: it ends ABORTED after its ST_RETRY, the first attempt's upset counts as
one corrected state-bank event, the queue halts, and after the restart a job of it completes."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_lane_base_test import HceLaneBaseTest
from hce_lane_monitor import OUT_JOB_ID_LSB, OUT_KIND_LSB, OUT_STATUS_LSB, ST_RETRY
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs

KECCAK_LANES = tuple(range(21))
WR_LATENCY = (1200, 1300)
WR_LATENCY_SB = (600, 650)   # Secure-boot: two writes in flight, 64-bit beats
STALL_LIMIT = 400   # eclk; the write latency is about 1,500 eclk


class _OutProbe:
    """Every eclk cycle: the output FIFO input's words, their waits and the retry window."""

    def __init__(self, dut):
        et = dut.u_eng_top
        self.v = et.out_valid_o
        self.r = et.out_ready_i
        self.o = et.out_o
        self.clk = dut.eclk
        self.tgl = dut.cdc_eng_rew_tgl   # rewind-done toggles, synchronized to eclk
        self.tgl_prev = None
        self.rew_done_at = None     # cycle the retried job's toggle changed (BRESPs back)
        self.cycle = 0
        self.wait = 0
        self.retry_job = None
        self.retry_at = None        # cycle of the ST_RETRY word
        self.first_data_at = None   # cycle of the retry's first DATA word
        self.end_at = None          # cycle of the retried job's final STATUS word
        self.first_data_seen = {}   # job id -> cycle of its first DATA word
        self.max_other_wait = 0
        self.other_in_window = 0    # other jobs' words that passed during the retry's hold
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1
            tgl = int(self.tgl.value)
            if self.retry_job is not None and self.rew_done_at is None and \
                    self.tgl_prev is not None and ((tgl ^ self.tgl_prev) >> self.retry_job) & 1:
                self.rew_done_at = self.cycle
            self.tgl_prev = tgl
            if not int(self.v.value):
                self.wait = 0
                continue
            w = int(self.o.value)
            job = (w >> OUT_JOB_ID_LSB) & 0xF
            status = (w >> OUT_KIND_LSB) & 1
            # the window: from the ST_RETRY word until the write DMA has every BRESP of the
            # first attempt (its rewind-done toggle), the time a word of the retry could wait;
            # a word of another job offered in it counts with its wait so far, taken or not
            in_window = self.retry_at is not None and self.rew_done_at is None
            other = job != self.retry_job and in_window
            if not int(self.r.value):
                self.wait += 1
                if other:
                    self.max_other_wait = max(self.max_other_wait, self.wait)
                continue
            waited = self.wait
            self.wait = 0
            if other:
                self.max_other_wait = max(self.max_other_wait, waited)
                self.other_in_window += 1
            if not status:
                self.first_data_seen.setdefault(job, self.cycle)
                if job == self.retry_job and self.retry_at is not None and \
                        self.first_data_at is None:
                    self.first_data_at = self.cycle
                continue
            st = (w >> OUT_STATUS_LSB) & 0xFF
            if st == ST_RETRY and self.retry_job is None:
                self.retry_job = job
                self.retry_at = self.cycle
            elif job == self.retry_job and self.retry_at is not None and self.end_at is None:
                self.end_at = self.cycle


@pyuvm.test()
class test_retry_pass(HceLaneBaseTest):
    SEED = 3318
    MAX_CYCLES = 300_000
    # the long write latency makes completions rare (Secure-boot: two writes in flight)
    STALL_CYCLES = 100_000

    async def main(self):
        env = self.env
        sb = env.sb
        mem = env.mem_agent.mem
        wr_lat = WR_LATENCY if not self.small else WR_LATENCY_SB
        mem.set_latency(rd=(4, 30), wr=wr_lat)
        rng = random.Random(self.SEED)
        probe = _OutProbe(env.dut)
        qa = 0
        qb = 1 if self.cfg.num_queues > 1 else 0
        # polling queues and no interrupt flags: a record's BRESP comes 1,200 aclk after its
        # write, later than the driver's interrupt-timing rule allows
        await env.driver.setup_queue(qa, sq_log2=3, cq_log2=3, irq_mode=False)
        if qb != qa:
            await env.driver.setup_queue(qb, sq_log2=4, cq_log2=4, irq_mode=False)
        await self.clear_counters()
        a = make_item(rng, qa, "shake256", 100)
        a.out_len = 6000 if not self.small else 1500
        a.irq = False
        await self.run_seqs([HceSeqJobs("retry", items=[a], rng=rng)])
        loc = await self.wait_running(a)
        if loc is None:
            return
        core, lane = loc
        jid = None
        for j, e in self.lanemon.win.items():
            if e.tag == a.tag:
                jid = j
        # the first attempt has output bursts in flight before the flip is armed
        if not await self.wait_until(lambda: jid in probe.first_data_seen, 40_000, step=4):
            sb.error(f"{a}: no output word seen")
            return
        bit_a = rng.choice(KECCAK_LANES)
        bit_b = rng.randrange(64)
        await self.inject(tlm.RAM_STATE_BANK, bit_a, bit_b, dbl=False, core=core)
        self.logger.info("single flip into core %d bank lane %d bit %d", core, bit_a, bit_b)
        # jobs of the other queue (and cores) while the retry waits for the BRESPs
        # short fixed-output jobs: one output burst each, so they need few write slots
        others = []
        for _ in range(12 if not self.small else 6):
            it = make_item(rng, qb, rng.choice(("sha256", "sha512", "sha3_256", "sha384")),
                           rng.randint(0, 600))
            it.irq = False
            others.append(it)
        bg = cocotb.start_soon(HceSeqJobs("others", items=others, rng=rng,
                                          max_gap_ns=300).start(env.seqr))
        if await self.wait_fired("retry flip"):
            self.ras.count(tlm.RAM_STATE_BANK, corr=1)
        await bg
        await self.wait_done()
        await self.check_counters("retry")
        retries = sum(1 for s in self.lanemon.status_by_tag.get(a.tag, []) if s == ST_RETRY)
        if retries != 1:
            sb.error(f"{a}: {retries} ST_RETRY words, 1 expected (the flip did not give a "
                     f"retry; the case did not run)")
            return
        if probe.first_data_at is None or probe.end_at is None:
            sb.error(f"{a}: the retry's output words were not seen at the output FIFO")
            return
        hold = probe.first_data_at - probe.retry_at
        if probe.rew_done_at is None:
            sb.error(f"{a}: the rewind-done toggle of the retried job was not seen")
            return
        bresp = probe.rew_done_at - probe.retry_at
        self.record_perf(f"first-attempt BRESPs back {bresp} eclk after ST_RETRY, "
                         f"retry hold {hold} eclk (ST_RETRY to the retry's first DATA word), "
                         f"{probe.other_in_window} words of other jobs passed meanwhile, "
                         f"longest wait of another job's word {probe.max_other_wait} eclk "
                         f"(write latency {wr_lat[0]}-{wr_lat[1]} aclk) INFO")
        if probe.max_other_wait > STALL_LIMIT:
            sb.error(f"another job's output word waited {probe.max_other_wait} eclk for the "
                     f"output FIFO while the retry of {a} waited for its first attempt's "
                     f"BRESPs (at most {STALL_LIMIT} expected)")
        # Secure-boot has one core: the retried job holds it, so no other job runs meanwhile
        if probe.other_in_window == 0 and self.cfg.num_cores > 1:
            sb.error("no word of another job passed while the retry waited (they were held back,"
                     " or none was ready: the case did not test the hold)")
        first = await self.drain_log("retry", 0)
        probe.task.cancel()
        await self.abort_in_hold(rng, qa, first)

    async def abort_in_hold(self, rng, qa, first):
        """A retried job whose queue is aborted while its retry waits for the first attempt's
        BRESPs ends ABORTED; the first attempt's upset is still one corrected state-bank
        event; the queue halts and runs again after the restart."""
        env = self.env
        sb = env.sb
        probe = _OutProbe(env.dut)
        a = make_item(rng, qa, "shake256", 80)
        a.out_len = 4000 if not self.small else 1500
        a.irq = False
        await self.run_seqs([HceSeqJobs("retry_abort", items=[a], rng=rng)])
        loc = await self.wait_running(a)
        if loc is None:
            return
        jid = None
        for j, e in self.lanemon.win.items():
            if e.tag == a.tag:
                jid = j
        if not await self.wait_until(lambda: jid in probe.first_data_seen, 40_000, step=4):
            sb.error(f"{a}: no output word seen")
            return
        await self.inject(tlm.RAM_STATE_BANK, rng.choice(KECCAK_LANES), rng.randrange(64),
                          dbl=False, core=loc[0])
        if await self.wait_fired("retry-abort flip"):
            self.ras.count(tlm.RAM_STATE_BANK, corr=1)
        if not await self.wait_until(lambda: probe.retry_at is not None, 40_000, step=2):
            sb.error(f"{a}: no ST_RETRY after the flip")
            return
        env.model.expect_abort_or_ok(a.expect)
        await env.csr.qwrite(qa, tlm.QREG_CMD, 2)
        held = probe.first_data_at is None
        await self.wait_until(lambda: self.done(a), 60_000)
        st = list(self.lanemon.status_by_tag.get(a.tag, []))
        self.logger.info("abort while the retry waits: abort written %s the hold ended, "
                         "STATUS words %s", "before" if held else "after",
                         [hex(x) for x in st])
        if not held:
            sb.error("the abort reached the queue only after the retry's hold ended: the case "
                     "did not run")
        if ST_RETRY not in st or st[-1:] != [tlm.ST_ABORTED]:
            sb.error(f"{a}: STATUS words {[hex(x) for x in st]}; ST_RETRY, then ABORTED "
                     f"expected")
        await self.wait_halted(qa, "retry abort")
        await env.driver.restart_queue(qa)
        after = make_item(rng, qa, "sha256", 300)
        after.irq = False
        await self.run_seqs([HceSeqJobs("after_abort", items=[after], rng=rng)])
        await self.wait_done()
        await self.check_counters("retry abort")
        await self.drain_log("retry abort", first)
