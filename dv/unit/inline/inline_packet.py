"""A packet as sent (its beats and kept bytes) and the beat generator with null bytes."""

import random

from inline_defs import APPEND, BB


class Packet:
    """A packet as sent: its beats (data, keep) and the expected result."""

    def __init__(self, serial, tid, beats):
        self.serial, self.tid, self.beats = serial, tid, beats
        self.msg = b"".join(bytes(d.to_bytes(BB, "little")[i] for i in range(BB)
                                  if (k >> i) & 1) for d, k in beats)
        self.poison_beats = set()    # beats expected with TUSER poison
        self.expect_status = None
        self.expect_digest = None
        self.mode = APPEND
        self.hashed = False
        self.read_bytes = None       # what the engine stand-in read for its job


def make_beats(nbytes, null_prob=0.2, null_beat_prob=0.05, rng=random):
    """Beats carrying nbytes kept bytes, with random null bytes and all-null beats."""
    beats = []
    left = nbytes
    while True:
        if left > 0 and rng.random() < null_beat_prob:
            beats.append((rng.getrandbits(8 * BB), 0))
            continue
        keep = 0
        for i in range(BB):
            if left > 0 and rng.random() >= null_prob:
                keep |= 1 << i
                left -= 1
        beats.append((rng.getrandbits(8 * BB), keep))
        if left == 0:
            break
    return beats
