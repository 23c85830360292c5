"""Reference model of a TREE job, written from the interface contract (doc/interfaces.rst,
"Chain, tree, key and MAC channels", Descriptor rules / TREE), independent of the stack
evaluation in the RTL: the root is computed by the recursive definition of RFC 6962 section
2.1 (left-balanced tree), every node with hashlib.

A node hashes prefix || T, where prefix is the midstate's P bytes and T the template with the
left child at child_off, the right child at child_off + node_len, the height byte at height_off
and the 32-bit big-endian index at index_off (index over height over children where they
overlap, as the unit page fixes); its value is the first node_len bytes of the output. A node
whose left subtree covers leaves a .. a + 2^h - 1 has height h + 1 and index a >> (h + 1).
"""

import hashlib

ALG_SHA256 = 1
ALG_SHA512 = 3
ALG_SHAKE256 = 13

BLOCK = {ALG_SHA256: 64, ALG_SHA512: 128, ALG_SHAKE256: 136}
DIGEST = {ALG_SHA256: 32, ALG_SHA512: 64, ALG_SHAKE256: 64}
# Template limit: two blocks minus the padding (SHA-2), one rate block minus one (SHAKE).
TMPL_MAX = {ALG_SHA256: 2 * 64 - 9, ALG_SHA512: 2 * 128 - 17, ALG_SHAKE256: 136 - 1}
NO_OFF = 0xFF


def is_keccak(alg):
    return alg >= 8


def digest(alg, data, nbytes):
    if alg == ALG_SHA256:
        return hashlib.sha256(data).digest()[:nbytes]
    if alg == ALG_SHA512:
        return hashlib.sha512(data).digest()[:nbytes]
    if alg == ALG_SHAKE256:
        return hashlib.shake_256(data).digest(nbytes)
    raise ValueError(f"algorithm {alg} not modelled")


def blocks_of(alg, msg_len):
    """Blocks the core absorbs for a pass message of msg_len bytes after the midstate."""
    if alg == ALG_SHA256:
        return (msg_len + 9 + 63) // 64
    if alg == ALG_SHA512:
        return (msg_len + 17 + 127) // 128
    return (msg_len + 1 + 135) // 136


class TreeSpec:
    """The fields of one TREE job that define its result."""

    def __init__(self, alg, leaves, node_len, template, child_off, height_off=NO_OFF,
                 index_off=NO_OFF, prefix=b""):
        self.alg = alg
        self.leaves = [bytes(x) for x in leaves]
        self.node_len = node_len
        self.template = bytes(template)
        self.child_off = child_off
        self.height_off = height_off
        self.index_off = index_off
        self.prefix = bytes(prefix)
        self.check()

    def check(self):
        nl = self.node_len
        tl = len(self.template)
        assert 1 <= len(self.leaves) <= 4096
        assert 1 <= nl <= DIGEST[self.alg]
        assert all(len(x) == nl for x in self.leaves)
        assert 1 <= tl <= TMPL_MAX[self.alg]
        assert self.child_off + 2 * nl <= tl
        assert self.height_off == NO_OFF or self.height_off < tl
        assert self.index_off == NO_OFF or self.index_off + 4 <= tl
        assert len(self.prefix) % BLOCK[self.alg] == 0

    def message(self, left, right, height, index):
        t = bytearray(self.template)
        co = self.child_off
        nl = self.node_len
        t[co:co + nl] = left
        t[co + nl:co + 2 * nl] = right
        if self.height_off != NO_OFF:
            t[self.height_off] = height & 0xFF
        if self.index_off != NO_OFF:
            t[self.index_off:self.index_off + 4] = (index & 0xFFFFFFFF).to_bytes(4, "big")
        return bytes(t)

    def node(self, msg):
        return digest(self.alg, self.prefix + msg, self.node_len)

    def mth(self, a, n):
        """Root of leaves a .. a + n - 1 (RFC 6962 section 2.1)."""
        if n == 1:
            return self.leaves[a]
        k = 1
        while 2 * k < n:
            k *= 2
        h = k.bit_length() - 1
        left = self.mth(a, k)
        right = self.mth(a + k, n - k)
        return self.node(self.message(left, right, h + 1, a >> (h + 1)))

    def root(self):
        return self.mth(0, len(self.leaves))

    def passes(self):
        return len(self.leaves) - 1

    def max_live(self):
        """Live stack entries of the contract's stack evaluation (for the spill checks)."""
        n = len(self.leaves)
        return (n - 1).bit_length() + 1 if n > 1 else 1
