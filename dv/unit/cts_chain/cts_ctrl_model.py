"""Stand-in for the cluster controller, the padding unit and the squeeze unit around the chain
sequencer of one lane: takes the pass descriptors (random ready) and checks them, consumes and
checks every message word (random backpressure), and after a non-final pass (or, for HMAC, at
once) sends the feedback words of the squeeze model after a random latency with random gaps.
Also checks that no pass is offered and no message word is valid when none is due, that
fb_ready_o is always high, and that cts_ctrl_idle_o is low while a job is in flight and high
otherwise (high in the cycle after the last message word transferred)."""

from collections import deque

from chain_model import squeeze_words

PH_IDLE = "idle"
PH_PASS = "pass"  # a pass descriptor is due
PH_MSG = "msg"  # the pass's message words are due
PH_FB_WAIT = "fb_wait"  # the pass is hashed: feedback latency
PH_FB = "fb"  # feedback words being sent
PH_DONE = "done"  # last message word transferred: idle due


class CtsCtrlModel:
    def __init__(self, loop, dut, rng, pass_ready_prob=0.7, pad_ready_prob=0.7, fb_gap=0.2,
                 fb_latency=(0, 40)):
        self.loop = loop
        self.dut = dut
        self.rng = rng
        self.pass_ready_prob = pass_ready_prob
        self.pad_ready_prob = pad_ready_prob
        self.fb_gap = fb_gap
        self.fb_latency = fb_latency
        self.job = None
        self.phase = PH_IDLE
        self.step = 0
        self.msg = bytearray()
        self.msg_words = 0
        self.fb_words = deque()
        self.fb_cur = None
        self.fb_wait = 0
        self.stale_fb = deque()  # feedback of a killed job, still sent
        self.jobs_done = 0
        self.passes = 0
        self.words = 0
        self.started_cycle = None
        self.kill_cycle = None
        self.lat_take_word = []  # cycles from a pass take to its first message word
        self.lat_fb_word = []  # cycles from a pass's last feedback word to the next first word
        self._take_cycle = None
        self._fb_end_cycle = None
        self._out = {}

    def _w(self, sig, val):
        if self._out.get(id(sig)) != val:
            sig.value = val
            self._out[id(sig)] = val

    # ---- job control from the test ---------------------------------------------------------
    def start(self, job, cycle):
        self.job = job
        self.step = 0
        self.msg = bytearray()
        self.msg_words = 0
        self.started_cycle = cycle
        if job.hmac:
            self._fb_schedule(job.fbs[0])
        else:
            self.phase = PH_PASS

    def kill(self, cycle):
        """The lane's job ended (kill_i high in this cycle): the padding unit takes no word in
        the kill cycle; the words of a squeeze command in flight still arrive."""
        self.kill_cycle = cycle
        self._w(self.dut.pass_ready_i, 0)
        self._w(self.dut.pad_ready_i, 0)
        if self.fb_cur is not None:
            self.stale_fb.append(self.fb_cur)
        self.stale_fb.extend(self.fb_words)
        self.fb_cur = None
        self.fb_words.clear()
        self.job = None
        self.phase = PH_IDLE

    def busy(self):
        return self.phase not in (PH_IDLE, PH_DONE)

    def idle(self):
        return self.phase in (PH_IDLE, PH_DONE) and not self.stale_fb and self.fb_cur is None

    def _fb_schedule(self, data):
        self.fb_words = deque(squeeze_words(data))
        self.fb_wait = self.rng.randint(*self.fb_latency)
        self.phase = PH_FB_WAIT

    # ---- loop hooks ------------------------------------------------------------------------
    def reset(self):
        self.job = None
        self.phase = PH_IDLE
        self.fb_words.clear()
        self.stale_fb.clear()
        self.fb_cur = None
        self._out = {}
        self._w(self.dut.pass_ready_i, 0)
        self._w(self.dut.pad_ready_i, 0)
        self._w(self.dut.fb_valid_i, 0)

    def drive(self, cycle):
        dut = self.dut
        if cycle != self.kill_cycle:
            self._w(dut.pass_ready_i, int(self.rng.random() < self.pass_ready_prob))
            self._w(dut.pad_ready_i, int(self.rng.random() < self.pad_ready_prob))
        if self.phase == PH_FB_WAIT:
            if self.fb_wait > 0:
                self.fb_wait -= 1
            else:
                self.phase = PH_FB
        if self.fb_cur is None:
            src = self.stale_fb if self.stale_fb else (
                self.fb_words if self.phase == PH_FB else None)
            if src and not (self.fb_gap and self.rng.random() < self.fb_gap):
                self.fb_cur = src.popleft()
                self._w(dut.fb_data_i, self.fb_cur[0])
                self._w(dut.fb_nbytes_i, self.fb_cur[1])
                self._w(dut.fb_job_id_i, self.job.job_id if self.job else 0)
        self._w(dut.fb_valid_i, int(self.fb_cur is not None))

    def sample(self, cycle):
        dut = self.dut
        err = self.loop.error
        job = self.job
        label = job.describe() if job else "no job"
        pass_valid = int(dut.pass_valid_o.value)
        pad_valid = int(dut.pad_valid_o.value)
        idle = int(dut.idle_o.value)
        if cycle == self.kill_cycle:
            # The offered pass and message word drop at the kill's edge; feedback is taken.
            if self.fb_cur is not None and int(dut.fb_ready_o.value):
                self.fb_cur = None
            return
        # Idle: low while a job is in flight (from the cycle after its start), high otherwise.
        if self.busy() and cycle > self.started_cycle and idle:
            err(f"{label}: cts_ctrl_idle_o high in phase {self.phase} of step {self.step}")
        if not self.busy() and not idle:
            err(f"{label}: cts_ctrl_idle_o low with no job in flight (phase {self.phase})")
        # Feedback words: always taken.
        if self.fb_cur is not None:
            if not int(dut.fb_ready_o.value):
                err(f"{label}: fb_ready_o low")
            else:
                self.fb_cur = None
                if self.phase == PH_FB and not self.fb_words and not self.stale_fb:
                    self._fb_end_cycle = cycle
                    if job.hmac:
                        self.phase = PH_MSG
                    else:
                        self.step += 1
                        self.phase = PH_PASS
        # Pass descriptors.
        if pass_valid and self.phase != PH_PASS:
            err(f"{label}: pass offered in phase {self.phase} of step {self.step}")
        if pass_valid and int(dut.pass_ready_i.value) and self.phase == PH_PASS:
            exp = job.expected_pass(self.step)
            got = {"init": int(dut.pass_init_o.value), "last": int(dut.pass_last_o.value),
                   "fb_bytes": int(dut.pass_fb_bytes_o.value),
                   "msg_len": int(dut.pass_msg_len_o.value)}
            if got != exp:
                err(f"{label} pass {self.step}: descriptor {got}, expected {exp}")
            self.passes += 1
            self._take_cycle = cycle
            self.phase = PH_MSG
            self.msg = bytearray()
            self.msg_words = 0
        elif self.phase == PH_MSG and pad_valid and int(dut.pad_ready_i.value):
            self._msg_word(cycle, label)
        elif pad_valid and self.phase != PH_MSG:
            err(f"{label}: message word valid in phase {self.phase} of step {self.step}")

    def _msg_word(self, cycle, label):
        dut = self.dut
        err = self.loop.error
        job = self.job
        exp_msg = job.msgs[self.step]
        off = len(self.msg)
        exp_n = min(8, len(exp_msg) - off)
        exp_last = int(off + exp_n >= len(exp_msg))
        data = int(dut.pad_data_o.value)
        nb = int(dut.pad_nbytes_o.value)
        last = int(dut.pad_last_o.value)
        what = f"{label} step {self.step} word {self.msg_words}"
        if self.msg_words == 0:
            if self._take_cycle is not None:
                self.lat_take_word.append(cycle - self._take_cycle)
            if self._fb_end_cycle is not None:
                self.lat_fb_word.append(cycle - self._fb_end_cycle)
            self._take_cycle = None
            self._fb_end_cycle = None
        if nb != exp_n or last != exp_last:
            err(f"{what}: nbytes {nb} last {last}, expected {exp_n} {exp_last}")
        if nb < 8 and data >> (8 * nb):
            err(f"{what}: bytes above nbytes not zero ({data:#018x})")
        got = data.to_bytes(8, "little")[:exp_n]
        if got != exp_msg[off:off + exp_n]:
            err(f"{what}: bytes {got.hex()}, expected {exp_msg[off:off + exp_n].hex()}")
        self.msg += got
        self.msg_words += 1
        self.words += 1
        if len(self.msg) >= len(exp_msg):
            if job.hmac or self.step == job.steps - 1:
                self.phase = PH_DONE
                self.jobs_done += 1
            else:
                self._fb_schedule(job.fbs[self.step])
