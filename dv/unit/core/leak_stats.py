"""Welch's t per bit for two sets of bit vectors (fixed and random), from bit counts kept in
bit-sliced binary counters (one big integer per counter bit), so a sample of thousands of bits
costs a few integer operations."""

import math


class BitCounter:
    def __init__(self):
        self.planes = []
        self.n = 0

    def add(self, value):
        self.n += 1
        carry = value
        i = 0
        while carry:
            if i == len(self.planes):
                self.planes.append(0)
            p = self.planes[i]
            self.planes[i] = p ^ carry
            carry = p & carry
            i += 1

    def count(self, bit):
        return sum(((p >> bit) & 1) << i for i, p in enumerate(self.planes))


def welch_t(c0, n0, c1, n1):
    """t of two Bernoulli samples given their counts of ones; 0 when both are constant and
    equal, infinite when both are constant and differ."""
    p0 = c0 / n0
    p1 = c1 / n1
    v0 = p0 * (1 - p0) * n0 / (n0 - 1)
    v1 = p1 * (1 - p1) * n1 / (n1 - 1)
    den = math.sqrt(v0 / n0 + v1 / n1)
    if den == 0:
        return 0.0 if p0 == p1 else math.inf
    return (p0 - p1) / den


def max_t(cnt0, cnt1, width):
    """(largest |t|, its bit, bits tested) over width bits."""
    worst = 0.0
    where = None
    for b in range(width):
        t = welch_t(cnt0.count(b), cnt0.n, cnt1.count(b), cnt1.n)
        if abs(t) > abs(worst):
            worst, where = t, b
    return worst, where, width
