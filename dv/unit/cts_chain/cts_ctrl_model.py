"""Stand-in for the cluster controller, the padding unit and the squeeze unit around the chain
sequencer of one lane: takes the pass descriptors (random ready) and checks them, consumes and
checks every message word (random backpressure), and after a non-final pass's message (or, for
HMAC, at once) sends the feedback words of the squeeze model after a random latency with random
gaps. The next pass may be offered and taken while that feedback is still due (earlier than the
cluster controller, which takes it only after the DIGEST grant); its words from the first one
with feedback bytes on must wait for the feedback. Also checks that no pass is offered and no
message word is valid when none is due, that fb_ready_o is always high, and that
cts_ctrl_idle_o is low while a job is in flight and high otherwise (high in the cycle after
the last message word transferred). CHAIN jobs (direct feedback, every algorithm): only pass 0
has message words; every later pass is a bb_patch pass with no word, and in the cycle after its take
the patch port (hce_bb_patch_t) is applied, as its contract says the core applies it, to an
image of the block buffer made from pass 0's message: the image must then hold T_i, bytes past
the template must not change, and the port must hold still until the next take; its enable is
low for every other job and from the cycle after a kill. For the latency test it records, per
message word, the
cycles beyond the earliest it can be on the port: the cycle after the pass take (word 0), the
cycle after the previous word, and for a word from the first feedback word on (or the last
word) while feedback was due at the take, the cycle after the last feedback word (HMAC: two
cycles after)."""

from collections import deque

from chain_model import squeeze_words

BB_BYTES = 168  # hce_pkg::BB_BYTES: message bytes of the patch (the SHAKE128 rate)
UNIT_W = 6  # hce_pkg::BB_UNIT_W: bits of a counter window's 4-byte unit index

PH_IDLE = "idle"
PH_PASS = "pass"  # a pass descriptor is due
PH_MSG = "msg"  # the pass's message words are due
PH_FB_WAIT = "fb_wait"  # HMAC: the inner digest due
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
        self.fb_cur_stale = False  # fb_cur is a word of a killed job
        self.fb_wait = 0
        self.fb_active = False  # feedback words of the current job due
        self.stale_fb = deque()  # feedback of a killed job, still sent
        self.jobs_done = 0
        self.passes = 0
        self.words = 0
        self.started_cycle = None
        self.kill_cycle = None
        self.lat_slack = []  # per message word: cycles beyond the earliest cycle it may come
        self.held_words = 0  # words that waited for the previous pass's feedback
        self.early_words = 0  # words sent while the previous pass's feedback was due
        self._take_cycle = None
        self._fb_end_cycle = None
        self._fb_due_at_take = False
        self._prev_word_cycle = None
        self._out = {}
        self.img = None  # block-buffer image of a direct job (message bytes 0..167)
        self._patch_at = None  # (cycle, step): the patch port is checked in that cycle
        self._patch_hold = None  # port value that must hold until the next take
        self.patches = 0
        self.direct_gaps = []  # cycles between the takes of consecutive bb_patch passes
        self._prev_take = None
        self._en_exp = 0
        self._en_sched = []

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
        self.fb_active = False
        self._fb_end_cycle = None
        self.img = None
        self._patch_at = None
        self._patch_hold = None
        self._prev_take = None
        self._en_sched.append((cycle + 1, 0))
        if job.hmac:
            self._fb_schedule(job.fbs[0])
            self.phase = PH_FB_WAIT
            self._take_cycle = None
            self._fb_due_at_take = True
            self._prev_word_cycle = None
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
        self.fb_active = False
        self.job = None
        self.phase = PH_IDLE
        self._patch_at = None
        self._patch_hold = None
        self._en_sched.append((cycle + 1, 0))

    def busy(self):
        return self.phase not in (PH_IDLE, PH_DONE) or self.fb_active

    def idle(self):
        return self.phase in (PH_IDLE, PH_DONE) and not self.stale_fb and self.fb_cur is None

    def _fb_schedule(self, data):
        self.fb_words = deque(squeeze_words(data))
        self.fb_wait = self.rng.randint(*self.fb_latency)
        self.fb_active = True
        self._fb_end_cycle = None

    # ---- loop hooks ------------------------------------------------------------------------
    def reset(self):
        self.job = None
        self.phase = PH_IDLE
        self.fb_words.clear()
        self.stale_fb.clear()
        self.fb_cur = None
        self.fb_active = False
        self._out = {}
        self._en_exp = 0
        self._en_sched = []
        self._patch_at = None
        self._patch_hold = None
        self._w(self.dut.pass_ready_i, 0)
        self._w(self.dut.pad_ready_i, 0)
        self._w(self.dut.fb_valid_i, 0)

    def drive(self, cycle):
        dut = self.dut
        if cycle != self.kill_cycle:
            self._w(dut.pass_ready_i, int(self.rng.random() < self.pass_ready_prob))
            self._w(dut.pad_ready_i, int(self.rng.random() < self.pad_ready_prob))
        fb_go = False
        if self.fb_active:
            if self.fb_wait > 0:
                self.fb_wait -= 1
            else:
                fb_go = True
        if self.fb_cur is None:
            src = self.stale_fb if self.stale_fb else (self.fb_words if fb_go else None)
            if src and not (self.fb_gap and self.rng.random() < self.fb_gap):
                self.fb_cur_stale = src is self.stale_fb
                self.fb_cur = src.popleft()
                self._w(dut.fb_data_i, self.fb_cur[0])
                self._w(dut.fb_nbytes_i, self.fb_cur[1])
                self._w(dut.fb_job_id_i, self.job.job_id if self.job else 0)
        self._w(dut.fb_valid_i, int(self.fb_cur is not None))

    def _patch_port(self):
        d = self.dut
        return (int(d.patch_en_o.value), int(d.patch_fb_be_o.value),
                int(d.patch_fb_off_o.value), int(d.patch_ctr_en_o.value),
                int(d.patch_ctr_word_o.value), int(d.patch_ctr_be_o.value),
                int(d.patch_ctr_win_o.value))

    def _apply_patch(self, cycle, step, label):
        """The patch as the core applies it (hce_bb_patch_t): digest bytes where fb_be is set,
        then counter window 0, then window 1."""
        err = self.loop.error
        job = self.job
        port = self._patch_port()
        en, fb_be, fb_off, ctr_en, ctr_word, ctr_be, ctr_win = port
        what = f"{label} pass {step}: patch"
        if not en:
            err(f"{what}: en low in the cycle after the take")
        dig = job.outs[step - 1]
        img = bytearray(self.img)
        for p in range(BB_BYTES):
            if fb_be >> p & 1:
                j = p - fb_off
                img[p] = dig[j] if 0 <= j < len(dig) else 0x5A
        for c in range(2):
            if not ctr_en >> c & 1:
                continue
            w = ctr_word >> (UNIT_W * c) & ((1 << UNIT_W) - 1)
            for q in range(8):
                if ctr_be >> (8 * c + q) & 1:
                    p = 4 * w + q
                    if p < job.block_bytes:
                        img[p] = ctr_win >> (64 * c + 8 * q) & 0xFF
                    else:
                        err(f"{what}: counter window {c} byte {q} past the block")
        tl = len(job.tmpl)
        if bytes(img[:tl]) != job.msgs[step]:
            err(f"{what}: image {bytes(img[:tl]).hex()}, expected {job.msgs[step].hex()}")
        if img[tl:] != self.img[tl:]:
            err(f"{what}: bytes past the template changed")
        self.img = img
        self._patch_hold = port
        self.patches += 1

    def sample(self, cycle):
        dut = self.dut
        err = self.loop.error
        job = self.job
        label = job.describe() if job else "no job"
        if cycle != self.kill_cycle:
            pen = int(dut.patch_en_o.value)
            if self._patch_at is not None and self._patch_at[0] == cycle:
                self._apply_patch(cycle, self._patch_at[1], label)
                self._patch_at = None
            elif self._patch_hold is not None:
                if self._patch_port() != self._patch_hold:
                    err(f"{label}: patch port changed before the next bb_patch take")
            while self._en_sched and self._en_sched[0][0] <= cycle:
                self._en_exp = self._en_sched.pop(0)[1]
            if self._en_exp is not None and pen != self._en_exp:
                err(f"{label}: patch en {pen}, expected {self._en_exp} (high from the cycle "
                    "after a bb_patch take until the cycle after a kill or the next start)")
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
                stale = self.fb_cur_stale or not self.fb_active
                self.fb_cur = None
                if not stale and not self.fb_words:
                    self.fb_active = False
                    self._fb_end_cycle = cycle
                    if job.hmac:
                        self.phase = PH_MSG
        # Pass descriptors.
        if pass_valid and self.phase != PH_PASS:
            err(f"{label}: pass offered in phase {self.phase} of step {self.step}")
        if pass_valid and int(dut.pass_ready_i.value) and self.phase == PH_PASS:
            exp = job.expected_pass(self.step)
            got = {"init": int(dut.pass_init_o.value), "last": int(dut.pass_last_o.value),
                   "fb_bytes": int(dut.pass_fb_bytes_o.value),
                   "msg_len": int(dut.pass_msg_len_o.value),
                   "bb_patch": int(dut.pass_bb_patch_o.value),
                   "bb_fb": int(dut.pass_bb_fb_o.value)}
            if got != exp:
                err(f"{label} pass {self.step}: descriptor {got}, expected {exp}")
            self.passes += 1
            if job.direct and self.step > 0:
                # No message: the core patches the block in the pass's CORE_INIT.
                if self._prev_take is not None:
                    self.direct_gaps.append(cycle - self._prev_take)
                self._prev_take = cycle
                self._patch_hold = None
                self._patch_at = (cycle + 1, self.step)
                self._en_sched.append((cycle + 1, 1))
                if self.step == job.steps - 1:
                    self.phase = PH_DONE
                    self.jobs_done += 1
                else:
                    self.step += 1
                return
            self._take_cycle = cycle
            # Feedback that ended in this cycle still holds the pass's feedback words.
            self._fb_due_at_take = self.fb_active or self._fb_end_cycle == cycle
            self._prev_word_cycle = None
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
        k = self.msg_words
        fb_word = job.hmac or k >= job.p["fb_off"] // 8 or exp_last
        held = self._fb_due_at_take and fb_word
        if held and self.fb_active:
            err(f"{what}: sent before the previous pass's feedback is in")
        if self.fb_active:
            self.early_words += 1
        earliest = self._prev_word_cycle + 1 if k else (
            self._take_cycle + 1 if self._take_cycle is not None else None)
        if held and self._fb_end_cycle is not None:
            self.held_words += 1
            # A CHAIN word loads in the last feedback word's cycle; the HMAC message starts
            # in the cycle after it.
            fb_next = self._fb_end_cycle + (2 if job.hmac else 1)
            earliest = fb_next if earliest is None else max(earliest, fb_next)
        if earliest is not None:
            self.lat_slack.append(cycle - earliest)
        self._prev_word_cycle = cycle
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
            elif job.direct:
                # The padding unit's block image of step 0 (bytes past the template: padding).
                self.img = bytearray(self.msg) + bytearray([0xA5] * (BB_BYTES - len(self.msg)))
                self.step += 1
                self.phase = PH_PASS
            else:
                self._fb_schedule(job.fbs[self.step])
                self.step += 1
                self.phase = PH_PASS
