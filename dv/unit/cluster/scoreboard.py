"""Output side of the cluster: random output backpressure and the scoreboard. Per job: every
DATA byte against the expected output (reference model = hashlib / pycryptodome), then exactly
one STATUS word with the job id and the expected status; no DATA for a job that ends in a read
error, no word after the STATUS. Per burst: at most OUT_BURST_WORDS DATA words, all of one job;
the job's last DATA word ends a burst. Also: no state-bank parity event without injection."""

from hce_codes import OUT_BURST_WORDS, OUT_DATA, OUT_STATUS, ST_ABORTED, ST_OK, STATUS_NAME


class Scoreboard:
    # DATA words that may still transfer after abort_i: the one already presented on out_o
    # (valid is held until it transfers) and one in an output register behind it.
    WORDS_AFTER_ABORT = 2

    def __init__(self, env, rng, ready_prob=0.8):
        self.env = env
        self.loop = env.loop
        self.dut = env.dut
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

    def reset(self):
        self.burst_job = None
        self.burst_words = 0
        self._set_ready(0)

    def _set_ready(self, val):
        if self._ready != val:
            self.dut.out_ready_i.value = val
            self._ready = val

    def drive(self, cycle):
        self._set_ready(1 if self.rng.random() < self.ready_prob else 0)

    def sample(self, cycle):
        dut = self.dut
        if int(dut.par_evt_corr_o.value) or int(dut.par_evt_uncorr_o.value):
            ev = (cycle, int(dut.par_evt_corr_o.value), int(dut.par_evt_uncorr_o.value),
                  int(dut.par_evt_addr_o.value))
            self.par_events.append(ev)
            if not self.par_allow:
                self.loop.error(f"parity event {ev} without injection")
        if not (self._ready and int(dut.out_valid_o.value)):
            return
        self.words += 1
        self.last_activity = cycle
        err = self.loop.error
        kind = int(dut.out_kind_o.value)
        job_id = int(dut.out_job_id_o.value)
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
        if kind == OUT_DATA:
            self._data(job, cycle)
        elif kind == OUT_STATUS:
            self._status(job, cycle)

    def _data(self, job, cycle):
        dut = self.dut
        err = self.loop.error
        nbytes = int(dut.out_nbytes_o.value)
        word = int(dut.out_data_o.value)
        burst_end = int(dut.out_burst_end_o.value)
        widx = job.data_words
        job.data_words += 1
        if job.poison is not None or (job.exp_status != ST_OK and not job.abort_ok):
            if job.data_words == 1:
                err(f"{job.label}: DATA word although the job must end "
                    f"{STATUS_NAME.get(job.exp_status)} (error before any output)")
            return
        if job.abort_cycle is not None:
            job.words_after_abort += 1
            if job.abort_lane_busy and job.words_after_abort == self.WORDS_AFTER_ABORT + 1:
                err(f"{job.label}: more than {self.WORDS_AFTER_ABORT} DATA words after abort_i "
                    f"(cycle {job.abort_cycle}, lane {job.lane} busy)")
        if not 1 <= nbytes <= 8:
            err(f"{job.label}: DATA word {widx} nbytes {nbytes}")
            return
        got = word.to_bytes(8, "little")[:nbytes]
        off = len(job.out)
        exp = job.expected[off:off + nbytes]
        if got != exp:
            if off >= len(job.expected):
                err(f"{job.label}: DATA word {widx} beyond out_len {job.out_len}")
            else:
                err(f"{job.label}: DATA word {widx} (bytes {off}..{off + nbytes - 1}) "
                    f"{got.hex()}, expected {exp.hex()}")
        job.out += got
        self.burst_words += 1
        if self.burst_words > OUT_BURST_WORDS:
            err(f"{job.label}: burst of more than {OUT_BURST_WORDS} DATA words")
        done = len(job.out) >= job.out_len
        if done and not burst_end:
            err(f"{job.label}: last DATA word without burst_end")
        if burst_end:
            self.burst_job = None
            self.burst_words = 0
        else:
            self.burst_job = job.job_id

    def _status(self, job, cycle):
        dut = self.dut
        err = self.loop.error
        status = int(dut.out_status_o.value)
        job.status = status
        job.status_cycle = cycle
        self.statuses += 1
        self.burst_job = None
        self.burst_words = 0
        name = STATUS_NAME.get(status, hex(status))
        if job.abort_ok:
            allowed = {ST_ABORTED, job.exp_status}
            # An abort that reached a busy lane more than a couple of cycles before the
            # job's STATUS must end it ABORTED; only an abort racing the end may see OK.
            strict = job.abort_lane_busy and cycle - job.abort_cycle > 2
            if job.poison is None and not strict:
                allowed.add(ST_OK)
            if status not in allowed:
                err(f"{job.label}: ended {name} although abort_i reached its busy lane "
                    f"{job.lane} at cycle {job.abort_cycle} (STATUS at cycle {cycle}, "
                    f"{job.words_after_abort} DATA words after the abort)")
            if status == ST_OK and len(job.out) != job.out_len:
                err(f"{job.label}: OK after abort with {len(job.out)} of {job.out_len} bytes")
        elif status != job.exp_status:
            err(f"{job.label}: STATUS {name}, expected {STATUS_NAME.get(job.exp_status)} "
                f"(job id {job.job_id}, lane {job.lane})")
        elif status == ST_OK:
            if len(job.out) != job.out_len:
                err(f"{job.label}: STATUS OK after {len(job.out)} of {job.out_len} bytes")
            if not job.reads_complete() or job.beats_sent != job.beats_total:
                err(f"{job.label}: STATUS OK before all source bytes were read "
                    f"(segment {job.read_pos}/{len(job.segments)}, beats {job.beats_sent}/"
                    f"{job.beats_total})")
        if status != ST_OK and job.data_words and status != ST_ABORTED:
            err(f"{job.label}: {job.data_words} DATA words before error status {name}")
        self.env.job_done(job)
        if self.on_status:
            self.on_status(job, cycle)
