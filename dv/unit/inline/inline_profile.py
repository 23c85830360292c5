"""A stream profile as the CSRs would hold it, and the specification's profile check."""

from inline_defs import ALGS, APPEND


class Profile:
    """One stream profile as the CSRs would hold it."""

    def __init__(self, enable=1, mode=APPEND, op=0, alg=1, queue=0, key=0, weight=1,
                 out_len=0, max_len=0xFFFFFFFF):
        self.enable, self.mode, self.op, self.alg = enable, mode, op, alg
        self.queue, self.key, self.weight = queue, key, weight
        self.out_len, self.max_len = out_len, max_len

    def bits(self):
        v = self.enable
        for val, w in ((self.mode, 1), (self.op, 2), (self.alg, 4), (self.queue, 3),
                       (self.key, 8), (self.weight, 8), (self.out_len, 16),
                       (self.max_len, 32)):
            v = (v << w) | (val & ((1 << w) - 1))
        return v

    def known(self):
        """The specification's profile check (HASH operation only in this bench)."""
        if self.alg not in ALGS or self.op != 0:
            return False
        dflt = ALGS[self.alg][1]
        out = self.out_len or dflt
        if not ALGS[self.alg][3] and out > dflt:
            return False
        if self.mode == APPEND and out > 256:
            return False
        return True

    def resolved_out_len(self):
        return self.out_len or ALGS.get(self.alg, ("", 0))[1]
