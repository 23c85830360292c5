"""Hsiao SECDED code model, written from the code's definition.

k data bits, r check bits with r the smallest value such that 2^(r-1) >= k + r. The data
columns of the parity-check matrix are the odd-weight r-bit values of weight >= 3, taken in
order of weight and then of value; check bit j has the unit column e_j. The code word holds the
data in bits [k-1:0] and check bit j in bit k + j.
"""


class Hsiao:
    def __init__(self, k):
        self.k = k
        r = 2
        while 2 ** (r - 1) < k + r:
            r += 1
        self.r = r
        self.n = k + r
        cols = []
        for weight in range(3, r + 1, 2):
            cols += [v for v in range(2 ** r) if bin(v).count("1") == weight]
        assert len(cols) >= k
        self.cols = cols[:k]
        # Syndrome of an error in code bit b.
        self.syndrome_of_bit = self.cols + [1 << j for j in range(r)]

    def check_bits(self, data):
        syn = 0
        for i in range(self.k):
            if (data >> i) & 1:
                syn ^= self.cols[i]
        return syn

    def encode(self, data):
        return data | (self.check_bits(data) << self.k)

    def decode(self, code):
        """Returns (data, corrected, uncorrectable)."""
        data = code & ((1 << self.k) - 1)
        syn = self.check_bits(data) ^ (code >> self.k)
        if syn == 0:
            return data, False, False
        if syn in self.syndrome_of_bit:
            bit = self.syndrome_of_bit.index(syn)
            code ^= 1 << bit
            return code & ((1 << self.k) - 1), True, False
        return data, False, True
