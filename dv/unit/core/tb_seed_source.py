"""PRNG seed source of the masked core bench: offers random 64-bit seed words on seed_valid_i
/ seed_i whenever the core takes them (with optional gaps), as the entropy crossing would.
starve holds valid low (entropy starvation); repeat_once() makes the next word equal to the
word before it. Counts words sent, seed_rep_o pulses and rnd_wait_o cycles."""


class SeedSource:
    def __init__(self, loop, dut, rng, gap_prob=0.0):
        self.loop = loop
        self.dut = dut
        self.rng = rng
        self.gap_prob = gap_prob
        self.starve = False
        self.sent = 0
        self.rep_pulses = 0
        self.wait_cycles = 0
        self.req_cycles = 0
        self._word = None
        self._prev = None
        self._repeat = False
        self._valid = None

    def repeat_once(self):
        self._repeat = True

    def _set_valid(self, val):
        if self._valid != val:
            self.dut.seed_valid_i.value = val
            self._valid = val

    def reset(self):
        self._word = None
        self._set_valid(0)

    def drive(self, cycle):
        if self.starve:
            self._set_valid(0)
            return
        if self._word is None:
            if self.gap_prob and self.rng.random() < self.gap_prob:
                self._set_valid(0)
                return
            if self._repeat and self._prev is not None:
                self._word = self._prev
                self._repeat = False
            else:
                self._word = self.rng.getrandbits(64)
            self.dut.seed_i.value = self._word
        self._set_valid(1)

    def sample(self, cycle):
        dut = self.dut
        if int(dut.seed_rep_o.value):
            self.rep_pulses += 1
        if int(dut.rnd_wait_o.value):
            self.wait_cycles += 1
        if int(dut.seed_req_o.value):
            self.req_cycles += 1
        if self._valid and self._word is not None and int(dut.seed_ready_o.value):
            self._prev = self._word
            self._word = None
            self.sent += 1
