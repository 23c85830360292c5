"""Template words of the lane's sequencer: the job's template as 8-byte words (last on the
final one) with random gaps, held stable until seq_ready_o. A kill drops the words not yet
sent (the sequencer drains its reads itself)."""

from collections import deque


class SeqSource:
    def __init__(self, loop, dut, rng, gap_prob=0.0):
        self.loop = loop
        self.dut = dut
        self.rng = rng
        self.gap_prob = gap_prob
        self.words = deque()
        self.cur = None
        self.loaded = False  # the current job's template has been taken
        self.active = False
        self.kill_cycle = None
        self._valid = None

    def load(self, words):
        self.words = deque(words)
        self.cur = None
        self.loaded = False
        self.active = True

    def kill(self, cycle=None):
        self.kill_cycle = cycle
        self.words.clear()
        self.cur = None
        self.active = False

    def idle(self):
        return self.cur is None and not self.words

    def _set_valid(self, v):
        if self._valid != v:
            self.dut.seq_valid_i.value = v
            self._valid = v

    def reset(self):
        self.kill()
        self._set_valid(0)

    def drive(self, cycle):
        if self.cur is None and self.words:
            if self.gap_prob and self.rng.random() < self.gap_prob:
                self._set_valid(0)
                return
            self.cur = self.words.popleft()
            self.dut.seq_data_i.value = self.cur["data"]
            self.dut.seq_nbytes_i.value = self.cur["nbytes"]
            self.dut.seq_last_i.value = self.cur["last"]
        self._set_valid(1 if self.cur is not None else 0)

    def sample(self, cycle):
        ready = int(self.dut.seq_ready_o.value)
        if self.cur is not None and ready:
            if self.cur["last"]:
                self.loaded = True
            self.cur = None
        elif self.cur is None and ready and (self.loaded or not self.active) and \
                cycle != self.kill_cycle:
            self.loop.error("seq_ready_o high with no template due")
