"""Output side of the core harness: random output backpressure, the squeeze-output scoreboard
and the digest-copy monitor.

Expected output is a list of chunks, one per squeeze command, in command order: the job id and
the exact bytes. Every DATA word is checked: kind, job id, nbytes (8 except the chunk's last
word), the valid bytes (byte 0 in bits 7:0), out_fb_o and out_lane_o (the fb bit and lane of
the chunk's command), burst_end (set on the 16th word of a burst and on
the last word of each command, nowhere else) and done_o (high exactly when a command's last
word transfers).
"""

from collections import deque

from hce_codes import OUT_BURST_WORDS, OUT_DATA


class SqzScoreboard:
    def __init__(self, loop, dut, rng, ready_prob=1.0):
        self.loop = loop
        self.dut = dut
        self.rng = rng
        self.ready_prob = ready_prob
        self.chunks = deque()
        self.cur = None  # [label, job_id, bytes, offset]
        self.run = 0
        self.words = 0
        self.chunks_done = 0
        self.dig_expect = deque()
        self.digs = 0
        self.dig_cycles = []
        self.out_cycles = []
        self._ready = None

    def expect_chunk(self, label, job_id, data, fb=0, lane=0):
        if not data:
            raise ValueError("a squeeze command outputs at least one byte")
        self.chunks.append((label, job_id, bytes(data), fb, lane))

    def expect_dig(self, label, check):
        """check(words: list of 21 ints) -> None or an error string."""
        self.dig_expect.append((label, check))

    def idle(self):
        return self.cur is None and not self.chunks

    def reset(self):
        self.chunks.clear()
        self.dig_expect.clear()
        self.cur = None
        self.run = 0
        self._set_ready(0)

    def _set_ready(self, val):
        if self._ready != val:
            self.dut.out_ready_i.value = val
            self._ready = val

    def drive(self, cycle):
        self._set_ready(1 if self.rng.random() < self.ready_prob else 0)

    def sample(self, cycle):
        dut = self.dut
        err = self.loop.error
        done = int(dut.done_o.value)
        last_word = False
        if int(dut.dig_valid_o.value) and int(dut.dig_ready_o.value):
            self._dig(cycle)
        if int(dut.out_valid_o.value) and self._ready:
            self.out_cycles.append(cycle)
            self.words += 1
            if self.cur is None:
                if not self.chunks:
                    err(f"unexpected output word data={int(dut.out_data_o.value):#x}")
                    return
                label, job_id, data, fb, lane = self.chunks.popleft()
                self.cur = [label, job_id, data, 0, fb, lane]
            label, job_id, data, off, fb, lane = self.cur
            widx = off // 8
            kind = int(dut.out_kind_o.value)
            if kind != OUT_DATA:
                err(f"{label} word {widx}: kind {kind}, expected DATA")
            got_id = int(dut.out_job_id_o.value)
            if got_id != job_id:
                err(f"{label} word {widx}: job_id {got_id}, expected {job_id}")
            got_fb = int(dut.out_fb_o.value)
            got_lane = int(dut.out_lane_o.value)
            if (got_fb, got_lane) != (fb, lane):
                err(f"{label} word {widx}: out_fb_o {got_fb} out_lane_o {got_lane}, expected "
                    f"{fb} {lane}")
            exp_n = min(8, len(data) - off)
            got_n = int(dut.out_nbytes_o.value)
            if got_n != exp_n:
                err(f"{label} word {widx}: nbytes {got_n}, expected {exp_n}")
            word = int(dut.out_data_o.value)
            got = word.to_bytes(8, "little")[:exp_n]
            exp = data[off:off + exp_n]
            if got != exp:
                err(f"{label} word {widx}: data {got.hex()}, expected {exp.hex()}")
            off += exp_n
            self.cur[3] = off
            last_word = off >= len(data)
            self.run += 1
            exp_be = last_word or self.run == OUT_BURST_WORDS
            got_be = int(dut.out_burst_end_o.value)
            if got_be != exp_be:
                err(f"{label} word {widx}: burst_end {got_be}, expected {int(exp_be)} "
                    f"(word {self.run} of the burst)")
            if got_be or exp_be:
                self.run = 0
            if last_word:
                self.cur = None
                self.chunks_done += 1
        if done != int(last_word):
            err(f"done_o {done} in a cycle where the last word of a command "
                f"{'does' if last_word else 'does not'} transfer")

    def _dig(self, cycle):
        self.digs += 1
        self.dig_cycles.append(cycle)
        if not self.dig_expect:
            self.loop.error("unexpected digest copy (dig_valid_o && dig_ready_o)")
            return
        label, check = self.dig_expect.popleft()
        if check is None:
            return
        flat = int(self.dut.dig_words_o.value) if hasattr(self.dut, "dig_words_o") else None
        if flat is None:
            return
        words = [(flat >> (64 * i)) & ((1 << 64) - 1) for i in range(21)]
        msg = check(words)
        if msg:
            self.loop.error(f"{label}: digest copy {msg}")
