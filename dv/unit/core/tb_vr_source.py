"""Valid/ready source: drives queued payloads with optional random gaps, holding valid and the
payload stable until the transfer."""

from collections import deque


class VRSource:
    def __init__(self, loop, valid, ready, fields, rng, gap_prob=0.0, name="src"):
        self.loop = loop
        self.valid = valid
        self.ready = ready
        self.fields = fields  # name -> signal handle
        self.rng = rng
        self.gap_prob = gap_prob
        self.name = name
        self.queue = deque()
        self.cur = None
        self.sent = 0
        self.last_transfer_cycle = None
        self._valid_now = None

    def push(self, item, on_done=None):
        self.queue.append((item, on_done))

    def idle(self):
        return self.cur is None and not self.queue

    def _set_valid(self, val):
        if self._valid_now != val:
            self.valid.value = val
            self._valid_now = val

    def reset(self):
        self.queue.clear()
        self.cur = None
        self._set_valid(0)

    def drive(self, cycle):
        if self.cur is None and self.queue:
            if self.gap_prob and self.rng.random() < self.gap_prob:
                self._set_valid(0)
                return
            self.cur = self.queue.popleft()
            for key, sig in self.fields.items():
                sig.value = self.cur[0].get(key, 0)
        self._set_valid(1 if self.cur is not None else 0)

    def sample(self, cycle):
        if self.cur is not None and int(self.ready.value):
            item, on_done = self.cur
            self.cur = None
            self.sent += 1
            self.last_transfer_cycle = cycle
            if on_done is not None:
                on_done(cycle)
