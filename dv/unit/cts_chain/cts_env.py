"""Environment of the hce_cts_chain unit test: the cycle loop (shared with the core bench),
the job starter and kill driver, the template source and the controller / padding / squeeze
stand-in; run_job() runs one job to its end and checks that the unit goes idle."""

import os
import random

from cts_ctrl_model import CtsCtrlModel
from seq_source import SeqSource
from tb_cycle_loop import CycleLoop


class CtsEnv:
    def __init__(self, dut, seed, pass_ready_prob=0.7, pad_ready_prob=0.7, seq_gap=0.2,
                 fb_gap=0.2, fb_latency=(0, 40), watchdog_cycles=2_000_000):
        self.dut = dut
        self.rng = random.Random(seed + int(os.environ.get("HCE_SEED_OFFSET", "0")))
        self.tmpl_words = int(os.environ.get("HCE_TMPL_WORDS", "8"))
        self.loop = CycleLoop(dut, dut.clk_i, dut.rst_ni, watchdog_cycles=watchdog_cycles)
        self.loop.add(self)
        self.seq = self.loop.add(SeqSource(self.loop, dut, self.rng, seq_gap))
        self.ctrl = self.loop.add(CtsCtrlModel(self.loop, dut, self.rng, pass_ready_prob,
                                               pad_ready_prob, fb_gap, fb_latency))
        self.log = self.loop.log
        self._start_job = None
        self._kill = False
        self._pulse = False
        self.cycle_of_start = None

    # ---- loop hooks (this component drives start_i and kill_i) -------------------------------
    def reset(self):
        self.dut.start_i.value = 0
        self.dut.kill_i.value = 0
        self._start_job = None
        self._kill = False
        self._pulse = False

    def drive(self, cycle):
        dut = self.dut
        if self._pulse:
            dut.start_i.value = 0
            dut.kill_i.value = 0
            self._pulse = False
        if self._kill:
            dut.kill_i.value = 1
            self.ctrl.kill(cycle)
            self.seq.kill(cycle)
            self._kill = False
            self._pulse = True
        elif self._start_job is not None:
            job = self._start_job
            for key, val in job.fields().items():
                getattr(dut, f"job_{key}_i").value = val
            dut.start_i.value = 1
            self.ctrl.start(job, cycle)
            if not job.hmac:
                self.seq.load(job.template_words())
            self.cycle_of_start = cycle
            self._start_job = None
            self._pulse = True

    def sample(self, cycle):
        pass

    # ---- test API ------------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        for sig in (dut.start_i, dut.kill_i, dut.seq_valid_i, dut.pass_ready_i, dut.pad_ready_i,
                    dut.fb_valid_i, dut.job_op_i, dut.job_alg_i, dut.job_id_i,
                    dut.job_tmpl_len_i, dut.job_params_i, dut.job_out_len_i,
                    dut.job_digest_bytes_i, dut.job_block_bytes_i, dut.seq_data_i,
                    dut.seq_nbytes_i, dut.seq_last_i, dut.fb_data_i, dut.fb_nbytes_i,
                    dut.fb_job_id_i):
            sig.value = 0
        await self.loop.start()
        await self.loop.reset()
        await self.loop.cycles(2)
        if not int(dut.idle_o.value):
            self.loop.error("cts_ctrl_idle_o low after reset")

    async def wait_quiet(self, what="the unit to be quiet"):
        await self.loop.wait_for(lambda: self.ctrl.idle() and self.seq.idle() and
                                 self._start_job is None and not self._kill, 20_000, what)

    async def run_job(self, job, kill_after=None):
        """Start job once everything is quiet and wait for its end (or kill it kill_after
        cycles after its start)."""
        await self.wait_quiet(f"quiet before {job.describe()}")
        self._start_job = job
        await self.loop.wait_for(lambda: self._start_job is None, 10, "job start")
        if kill_after is not None:
            await self.loop.cycles(kill_after)
            self._kill = True
            await self.loop.wait_for(lambda: not self._kill, 10, "kill")
            await self.loop.cycles(2)
            return
        budget = 400 + job.steps * (40 + 8 * len(job.tmpl) + 64 + 2 * job.digest_bytes) * 3
        await self.loop.wait_for(lambda: self.ctrl.phase == "done", budget,
                                 f"end of {job.describe()}")

    def finish(self):
        self.loop.check()
