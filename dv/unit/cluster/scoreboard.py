"""Output side of the cluster: random output backpressure and the scoreboard.

Per job, from the specification and the reference model (hashlib / pycryptodome and the
independent model agree on every expected value):
  - every DATA word: the job id of a running job, nbytes and burst_end as the expected word
    layout gives them (8-byte words, the last word of each output chunk shorter, burst_end on
    every OUT_BURST_WORDS-th word of a chunk and on its last word), every valid byte equal to
    the expected output;
  - no DATA word for a job that ends in a read or parity error or UNSUPPORTED; after an abort
    at most WORDS_AFTER_ABORT more DATA words, all a correct prefix;
  - exactly one STATUS word, after the job's DATA, with burst_end set, the expected status and
    detail; OK only with out_len bytes and every source byte read; nothing after it.
Per burst: at most OUT_BURST_WORDS DATA words, all of one job, closed by burst_end or by that
job's STATUS. Also: no state-bank parity event without an injection."""

from hce_codes import (OUT_BURST_WORDS, OUT_DATA, ST_ABORTED, ST_OK, ST_RETRY, ST_STATE_PARITY,
                       STATUS_NAME)
from tb_cycle_loop import reader

MEM_BASE = 0x7A5_0000_0000  # cluster_env's test memory
SPILL_BURST_WORDS = 8


class Scoreboard:
    # DATA words that may still transfer after abort_i: the one already presented on out_o
    # (valid is held until it transfers) and the one loaded in that cycle.
    WORDS_AFTER_ABORT = 2

    def __init__(self, env, rng, ready_prob=0.8):
        self.env = env
        self.loop = env.loop
        self.dut = dut = env.dut
        self.rng = rng
        self.ready_prob = ready_prob
        self.burst_job = None  # job id of the open burst
        self.burst_words = 0
        self.words = 0
        self.statuses = 0
        self.last_activity = 0
        self._ready = None
        self.par_allow = False
        self.par_events = []
        self.on_status = None
        self.r_par_corr = reader(dut.par_evt_corr_o)
        self.r_par_uncorr = reader(dut.par_evt_uncorr_o)
        self.r_par_addr = reader(dut.par_evt_addr_o)
        self.r_valid = reader(dut.out_valid_o)
        self.r_kind = reader(dut.out_kind_o)
        self.r_job_id = reader(dut.out_job_id_o)
        self.r_data = reader(dut.out_data_o)
        self.r_nbytes = reader(dut.out_nbytes_o)
        self.r_burst_end = reader(dut.out_burst_end_o)
        self.r_spill = reader(dut.out_spill_o)
        self.r_spill_hdr = reader(dut.out_spill_hdr_o)
        self.spill_addr = None  # scratch address of the open spill burst
        self.spill_words = 0
        self.spill_bursts = 0  # spill bursts completed (the write DMA's spill_done_cnt)
        self.r_status = reader(dut.out_status_o)
        self.r_detail = reader(dut.out_detail_o)

    def reset(self):
        self.burst_job = None
        self.burst_words = 0
        self._set_ready(0)

    def _set_ready(self, val):
        if self._ready != val:
            self.dut.out_ready_i.value = val
            self._ready = val

    def drive(self, cycle):
        p = self.ready_prob
        self._set_ready(1 if p >= 1.0 or (p > 0.0 and self.rng.random() < p) else 0)

    def sample(self, cycle):
        corr = self.r_par_corr()
        uncorr = self.r_par_uncorr()
        if corr or uncorr:
            ev = (cycle, corr, uncorr, self.r_par_addr())
            self.par_events.append(ev)
            if not self.par_allow:
                self.loop.error(f"parity event (cycle, corr, uncorr, addr) {ev} without "
                                f"injection")
        if not (self._ready and self.r_valid()):
            return
        self.words += 1
        self.last_activity = cycle
        err = self.loop.error
        kind = self.r_kind()
        job_id = self.r_job_id()
        job = self.env.running.get(job_id)
        if job is None:
            err(f"output word kind {kind} for job id {job_id}, which is not running "
                f"(or after its STATUS)")
            return
        if self.burst_job is not None and self.burst_job != job_id:
            err(f"{job.label}: word of job {job_id} inside an open burst of job "
                f"{self.burst_job} ({self.burst_words} words, no burst_end yet)")
            self.burst_job = None
            self.burst_words = 0
        if kind == OUT_DATA and self.r_spill():
            self._spill(job, cycle)
        elif kind == OUT_DATA:
            self._data(job, cycle)
        else:
            self._status(job, cycle)

    def _spill(self, job, cycle):
        """A spill burst (hce_pkg): a header with the 64-byte aligned scratch address and the
        core, then SPILL_BURST_WORDS words of 8 bytes, burst_end on the last; written into the
        test memory as the write DMA would."""
        err = self.loop.error
        data = self.r_data()
        end = self.r_burst_end()
        if self.r_spill_hdr():
            if self.spill_addr is not None:
                err(f"{job.label}: spill header inside an open spill burst")
            addr = data & ((1 << 48) - 1)
            core = data >> 48
            if addr & 63 or core != self.env.core_id:
                err(f"{job.label}: spill header address {addr:#x} core {core}")
            if end:
                err(f"{job.label}: spill header with burst_end")
            self.spill_addr = addr
            self.spill_words = 0
            self.burst_job = job.job_id
            return
        if self.spill_addr is None:
            err(f"{job.label}: spill data word without a header")
            return
        if self.r_nbytes() != 8:
            err(f"{job.label}: spill data word with {self.r_nbytes()} bytes")
        off = self.spill_addr - MEM_BASE + 8 * self.spill_words
        self.env.mem[off:off + 8] = data.to_bytes(8, "little")
        self.spill_words += 1
        last = self.spill_words == SPILL_BURST_WORDS
        if bool(end) != last:
            err(f"{job.label}: spill data word {self.spill_words} burst_end {end}")
        if last or end:
            self.spill_addr = None
            self.spill_bursts += 1
            self.burst_job = None
            self.burst_words = 0
        job.spill_words += 1

    def _data(self, job, cycle):
        err = self.loop.error
        nbytes = self.r_nbytes()
        word = self.r_data()
        burst_end = self.r_burst_end()
        widx = job.data_words
        job.data_words += 1
        if job.first_data_cycle is None:
            job.first_data_cycle = cycle
        if job.poison is not None or (job.exp_status not in (ST_OK, ST_RETRY) and
                                      not job.abort_ok and not job.parity_ok):
            if job.data_words == 1:
                err(f"{job.label}: DATA word although the job must end "
                    f"{STATUS_NAME.get(job.exp_status)} with no output")
            return
        if job.abort_cycle is not None:
            job.words_after_abort += 1
            if job.abort_lane_busy and job.words_after_abort == self.WORDS_AFTER_ABORT + 1:
                err(f"{job.label}: more than {self.WORDS_AFTER_ABORT} DATA words after abort_i "
                    f"(cycle {job.abort_cycle}, lane {job.lane} busy)")
        if widx >= len(job.layout):
            if widx == len(job.layout):
                err(f"{job.label}: DATA word {widx} beyond the {len(job.layout)} words of "
                    f"out_len {job.out_len}")
            return
        exp_nb, exp_end = job.layout[widx]
        if nbytes != exp_nb or burst_end != exp_end:
            err(f"{job.label}: DATA word {widx}: nbytes {nbytes} burst_end {burst_end}, "
                f"expected nbytes {exp_nb} burst_end {exp_end}")
        if not 1 <= nbytes <= 8:
            return
        got = word.to_bytes(8, "little")[:nbytes]
        off = len(job.out)
        exp = job.expected[off:off + nbytes]
        if got != exp:
            err(f"{job.label}: DATA word {widx} (bytes {off}..{off + nbytes - 1}) "
                f"{got.hex()}, expected {exp.hex()}")
        job.out += got
        self.burst_words += 1
        if self.burst_words > OUT_BURST_WORDS:
            err(f"{job.label}: burst of more than {OUT_BURST_WORDS} DATA words")
        if burst_end:
            self.burst_job = None
            self.burst_words = 0
        else:
            self.burst_job = job.job_id

    def _status(self, job, cycle):
        err = self.loop.error
        status = self.r_status()
        detail = self.r_detail()
        burst_end = self.r_burst_end()
        job.status = status
        job.detail = detail
        job.status_cycle = cycle
        self.statuses += 1
        self.burst_job = None
        self.burst_words = 0
        self.spill_addr = None  # a STATUS word closes a killed job's spill burst
        name = STATUS_NAME.get(status, hex(status))
        if not burst_end:
            err(f"{job.label}: STATUS word without burst_end")
        if job.abort_ok:
            allowed = {ST_ABORTED, job.exp_status}
            # An abort that reached a busy lane more than a couple of cycles before the
            # job's STATUS must end it ABORTED; only an abort racing the end may see OK.
            strict = job.abort_lane_busy and cycle - job.abort_cycle > 2
            if job.poison is None and not strict:
                allowed.add(ST_OK)
            if status not in allowed:
                err(f"{job.label}: ended {name} although abort_i reached its lane "
                    f"{job.lane} at cycle {job.abort_cycle} (lane_busy_o "
                    f"{job.abort_lane_busy}; STATUS at cycle {cycle}, "
                    f"{job.words_after_abort} DATA words after the abort)")
            if status == ST_OK and len(job.out) != job.out_len:
                err(f"{job.label}: OK after abort with {len(job.out)} of {job.out_len} bytes")
        elif job.parity_ok and status in (ST_STATE_PARITY, ST_RETRY):
            pass
        elif status != job.exp_status:
            err(f"{job.label}: STATUS {name} detail {detail:#06x}, expected "
                f"{STATUS_NAME.get(job.exp_status)} (job id {job.job_id}, lane {job.lane}, "
                f"{job.data_words} DATA words)")
        # Detail: as expected for the expected status; 0 for OK and ABORTED.
        if status == job.exp_status:
            if detail & job.detail_mask != job.exp_detail:
                err(f"{job.label}: STATUS {name} detail {detail:#06x}, expected "
                    f"{job.exp_detail:#06x} in the bits {job.detail_mask:#06x}")
        elif status in (ST_OK, ST_ABORTED) and detail != 0:
            err(f"{job.label}: {name} with detail {detail:#06x}, expected 0")
        if status == ST_OK and not job.abort_ok:
            if len(job.out) != job.out_len or job.data_words != len(job.layout):
                err(f"{job.label}: STATUS OK after {len(job.out)} of {job.out_len} bytes "
                    f"({job.data_words} of {len(job.layout)} DATA words)")
            if not job.reads_complete() or job.beats_sent != job.beats_total:
                err(f"{job.label}: STATUS OK before all source bytes were read "
                    f"(segment {job.read_pos}/{len(job.segments)}, beats {job.beats_sent}/"
                    f"{job.beats_total})")
        # ST_RETRY may follow DATA words: the write DMA rewinds them and the retry rewrites.
        if status not in (ST_OK, ST_ABORTED, ST_RETRY) and job.data_words:
            err(f"{job.label}: {job.data_words} DATA words before error status {name}")
        self.env.job_done(job)
        if self.on_status:
            self.on_status(job, cycle)
