"""Cross-check of the hash reference model against hashlib, pycryptodome and cryptography.

Lengths: random 0..600 bytes and every length within 9 bytes of each block/rate boundary up to
three blocks. Fixed seeds. Run: python3 -m pytest dv/model -q
"""

import hashlib
import random

import pytest
from Crypto.Hash import KMAC128, KMAC256, cSHAKE128, cSHAKE256
from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives import hmac as crypto_hmac

import hce_hash_model as m

HASHLIB_NAME = {
    "sha224": "sha224",
    "sha256": "sha256",
    "sha384": "sha384",
    "sha512": "sha512",
    "sha512_224": "sha512_224",
    "sha512_256": "sha512_256",
    "sha3_224": "sha3_224",
    "sha3_256": "sha3_256",
    "sha3_384": "sha3_384",
    "sha3_512": "sha3_512",
    "shake128": "shake_128",
    "shake256": "shake_256",
}

CRYPTO_HASH = {
    "sha224": hashes.SHA224,
    "sha256": hashes.SHA256,
    "sha384": hashes.SHA384,
    "sha512": hashes.SHA512,
    "sha512_224": hashes.SHA512_224,
    "sha512_256": hashes.SHA512_256,
}


def boundary_lengths(bsz: int, blocks: int = 3, dist: int = 9):
    """Every length within dist bytes of k * bsz, k = 0..blocks (SHA-2: also of the length-field
    boundary bsz - 8 or bsz - 16 + 1, where the padding spills into an extra block)."""
    lens = set()
    for k in range(blocks + 1):
        for d in range(-dist, dist + 1):
            if k * bsz + d >= 0:
                lens.add(k * bsz + d)
    return sorted(lens)


def lengths_for(alg: str, seed: int):
    rng = random.Random(seed)
    bsz = m.block_bytes(alg)
    lens = set(boundary_lengths(bsz))
    if m.is_sha2(alg):
        field = 8 if bsz == 64 else 16
        for k in range(3):
            base = k * bsz + bsz - field - 1  # last length whose padding fits the block
            lens.update(x for x in range(base - 9, base + 10) if x >= 0)
    lens.update(rng.randrange(0, 601) for _ in range(20))
    return sorted(lens)


def ref_hashlib(alg: str, msg: bytes, out_len: int) -> bytes:
    h = hashlib.new(HASHLIB_NAME[alg], msg)
    if alg.startswith("shake"):
        return h.digest(out_len)
    return h.digest()[:out_len]


def test_constants():
    # A few values typed from FIPS 180-4 and FIPS 202 to check the derivations.
    assert m.K256[0] == 0x428A2F98 and m.K256[63] == 0xC67178F2
    assert m.K512[0] == 0x428A2F98D728AE22 and m.K512[79] == 0x6C44198C4A475817
    assert m.IV_SHA256[0] == 0x6A09E667 and m.IV_SHA224[0] == 0xC1059ED8
    assert m.IV_SHA384[0] == 0xCBBB9D5DC1059ED8 and m.IV_SHA512[7] == 0x5BE0CD19137E2179
    assert m.IV_SHA512_224[0] == 0x8C3D37C819544DA2
    assert m.IV_SHA512_256[0] == 0x22312194FC2BF72C
    assert m.KECCAK_RC[0] == 1 and m.KECCAK_RC[23] == 0x8000000080008008
    assert m.KECCAK_RHO[1] == 1 and m.KECCAK_RHO[24] == 14


@pytest.mark.parametrize("alg", list(HASHLIB_NAME))
def test_digest_vs_hashlib(alg):
    rng = random.Random(sum(alg.encode()))
    for n in lengths_for(alg, 1000 + len(alg)):
        msg = rng.randbytes(n)
        out_len = m.digest_bytes(alg)
        assert m.digest(alg, msg) == ref_hashlib(alg, msg, out_len), f"{alg} len {n}"
    if m.is_xof(alg):
        msg = rng.randbytes(100)
        for out_len in [1, 7, 8, 9, 135, 136, 137, 167, 168, 169, 300, 500, 1000]:
            assert m.digest(alg, msg, out_len) == ref_hashlib(alg, msg, out_len)


@pytest.mark.parametrize("alg", list(m.SHA2_ALGS))
def test_sha2_blocks_and_midstates(alg):
    rng = random.Random(7)
    bsz = m.block_bytes(alg)
    for n in [0, 1, bsz - 17, bsz - 16, bsz - 9, bsz - 8, bsz - 1, bsz, 3 * bsz + 5]:
        msg = rng.randbytes(n)
        blocks = m.sha2_pad(alg, msg)
        assert all(len(b) == bsz for b in blocks)
        assert blocks[0][:min(n, bsz)] == msg[:bsz]
        state = m.sha2_iv(alg)
        for blk in blocks:
            state = m.sha2_compress(alg, state, blk)
        assert m.sha2_finish(alg, state) == ref_hashlib(alg, msg, m.digest_bytes(alg))
        assert m.sha2_states(alg, msg)[-1] == state


def test_keccak_sponge_helpers():
    rng = random.Random(11)
    for alg in m.SHA3_ALGS + ("shake128", "shake256"):
        rate = m.rate_bytes(alg)
        msg = rng.randbytes(2 * rate + 3)
        blocks = m.keccak_blocks(alg, msg)
        state = [0] * 25
        for blk in blocks:
            state = m.keccak_f(m.keccak_absorb_block(state, blk))
        out = m.keccak_squeeze(state, rate, 3 * rate + 1)
        assert out[:m.digest_bytes(alg)] == ref_hashlib(alg, msg, m.digest_bytes(alg))
        if m.is_xof(alg):
            assert out == ref_hashlib(alg, msg, 3 * rate + 1)
            sts = m.keccak_squeeze_states(state, rate, 3 * rate + 1)
            assert len(sts) == 4
            assert b"".join(m.keccak_rate_bytes_of(s, rate) for s in sts)[:len(out)] == out


def test_encodings():
    # SP 800-185 section 2.3 examples and definitions.
    assert m.left_encode(0) == b"\x01\x00"
    assert m.right_encode(0) == b"\x00\x01"
    assert m.left_encode(256) == b"\x02\x01\x00"
    assert m.right_encode(65535) == b"\xff\xff\x02"
    assert m.encode_string(b"") == b"\x01\x00"
    assert m.encode_string(b"KMAC") == b"\x01\x20KMAC"
    assert m.bytepad(b"ab", 8) == b"\x01\x08ab\x00\x00\x00\x00"


@pytest.mark.parametrize("bits", [128, 256])
def test_cshake_vs_pycryptodome(bits):
    rng = random.Random(bits)
    ctor = cSHAKE128 if bits == 128 else cSHAKE256
    alg = f"cshake{bits}"
    rate = m.rate_bytes(alg)
    cases = []
    for n in lengths_for(alg, 2000 + bits):
        cases.append((n, rng.randrange(0, 20), rng.randrange(0, 30), rng.randrange(1, 400)))
    # N/S lengths that put the bytepad prefix across a rate boundary.
    cases += [(rng.randrange(0, 300), rate - 4, 0, 64), (5, rate, rate, 33), (0, 0, 0, 32),
              (0, 1, 0, 1), (0, 0, 1, 1000)]
    for n, nl, sl, out_len in cases:
        msg = rng.randbytes(n)
        name = rng.randbytes(nl)
        cust = rng.randbytes(sl)
        ref = ctor._new(msg, cust, name).read(out_len)
        got = m.digest(alg, msg, out_len, n=name, s=cust)
        assert got == ref, f"{alg} len {n} N {nl} S {sl} out {out_len}"
        if not name and not cust:
            assert got == ref_hashlib(f"shake{bits}", msg, out_len)


@pytest.mark.parametrize("bits", [128, 256])
def test_kmac_vs_pycryptodome(bits):
    rng = random.Random(3 * bits)
    ctor = KMAC128 if bits == 128 else KMAC256
    xof_ctor = cSHAKE128 if bits == 128 else cSHAKE256
    rate = m.rate_bytes(f"cshake{bits}")
    for _ in range(60):
        key = rng.randbytes(rng.randrange(bits // 8, 65))
        msg = rng.randbytes(rng.choice([0, 1, rate - 3, rate, rng.randrange(0, 600)]))
        cust = rng.randbytes(rng.randrange(0, 20))
        out_len = rng.randrange(8, 300)
        ref = ctor.new(key=key, data=msg, mac_len=out_len, custom=cust).digest()
        assert m.kmac(bits, key, msg, cust, out_len) == ref
        # KMACXOF (section 4.3.1), with pycryptodome's own encoders and cSHAKE.
        from Crypto.Hash.cSHAKE128 import _bytepad, _encode_str, _right_encode
        new_x = _bytepad(_encode_str(key), rate) + msg + _right_encode(0)
        ref_xof = xof_ctor._new(new_x, cust, b"KMAC").read(out_len)
        assert m.kmac(bits, key, msg, cust, out_len, xof=True) == ref_xof
    # Short keys (below pycryptodome's 16-byte minimum) through cSHAKE.
    from Crypto.Hash.cSHAKE128 import _bytepad, _encode_str, _right_encode
    for klen in (0, 1, 15, bits // 8 - 1):
        key = rng.randbytes(klen)
        msg = rng.randbytes(50)
        new_x = _bytepad(_encode_str(key), rate) + msg + _right_encode(8 * 32)
        assert m.kmac(bits, key, msg, b"", 32) == xof_ctor._new(new_x, b"", b"KMAC").read(32)


@pytest.mark.parametrize("alg", list(m.SHA2_ALGS))
def test_hmac_vs_cryptography(alg):
    rng = random.Random(len(alg) * 17)
    bsz = m.block_bytes(alg)
    lens = lengths_for(alg, 3000)[::3]
    for n in lens:
        key = rng.randbytes(rng.choice([0, 1, 16, 32, 63, 64, bsz, bsz + 1, 200]))
        msg = rng.randbytes(n)
        h = crypto_hmac.HMAC(key, CRYPTO_HASH[alg]())
        h.update(msg)
        assert m.hmac(alg, key, msg) == h.finalize(), f"{alg} key {len(key)} len {n}"


def test_truncation_and_errors():
    msg = b"abc"
    assert m.digest("sha256", msg, 5) == hashlib.sha256(msg).digest()[:5]
    assert m.digest("sha3_512", msg, 1) == hashlib.sha3_512(msg).digest()[:1]
    with pytest.raises(ValueError):
        m.digest("sha256", msg, 33)
    with pytest.raises(ValueError):
        m.digest("sha256", msg, n=b"x")
    with pytest.raises(ValueError):
        m.digest("md5", msg)


@pytest.mark.parametrize("alg", ["sha256", "sha512", "sha3_224", "sha3_384", "sha3_512",
                                 "shake128", "shake256"])
def test_lengths_near_8k(alg):
    # One mode per block or rate size: around 8 KiB, where the bit length reaches 2^16.
    rng = random.Random(8192 + len(alg))
    for n in (8191, 8192, 8193):
        msg = rng.randbytes(n)
        out_len = m.digest_bytes(alg)
        assert m.digest(alg, msg) == ref_hashlib(alg, msg, out_len), f"{alg} len {n}"


def test_cshake_long_strings():
    # N and S whose bit lengths need 2- and 3-byte left_encode values (S of 8,192 bytes and
    # more), and an output over many rate blocks.
    rng = random.Random(9000)
    for bits, nl, sl, out_len in ((128, 300, 9000, 64), (256, 0, 8192, 1000),
                                  (256, 31, 8191, 3 * 136 + 1)):
        ctor = cSHAKE128 if bits == 128 else cSHAKE256
        msg = rng.randbytes(rng.randrange(0, 400))
        name = rng.randbytes(nl)
        cust = rng.randbytes(sl)
        assert m.digest(f"cshake{bits}", msg, out_len, n=name, s=cust) == \
            ctor._new(msg, cust, name).read(out_len), f"cSHAKE{bits} N {nl} S {sl}"


def test_zero_length_output():
    # The model returns what is asked for; an out_len of 0 is the caller's default choice
    # (the engine reads a descriptor out_len of 0 as the default length).
    assert m.digest("shake128", b"abc", 0) == b""
    assert m.digest("shake256", b"abc") == hashlib.shake_256(b"abc").digest(64)
    assert m.digest("shake128", b"abc") == hashlib.shake_128(b"abc").digest(32)


# ------------------------------------------------------------------------------------------------
# CHAIN and TREE (unit interfaces, "Chain, tree, key and MAC channels", Descriptor rules)
# ------------------------------------------------------------------------------------------------
CTS_ALGS = ("sha256", "sha512", "shake256", "sha224", "sha512_256", "sha3_256", "shake128")


def _template_max(alg: str, tree: bool = False) -> int:
    bsz = m.block_bytes(alg)
    if not m.is_sha2(alg):
        return bsz - 1
    return (2 if tree else 1) * bsz - (9 if bsz == 64 else 17)


def _prefix(rng, alg, blocks):
    return rng.randbytes(blocks * m.block_bytes(alg))


@pytest.mark.parametrize("alg", CTS_ALGS)
def test_chain_step_by_step_against_hashlib(alg):
    """Each step hashes prefix || T_i with hashlib; T_i is rebuilt here from the template by
    the contract's patch order (feedback, then the counter at one or two offsets)."""
    rng = random.Random(hash(alg) & 0xFFFF)
    dlen = m.DIGEST_BYTES[alg]
    for trial in range(12):
        tl = rng.randint(8, _template_max(alg))
        template = rng.randbytes(tl)
        width = rng.randint(1, 4)
        off0 = rng.randint(0, tl - width)
        off1 = 0xFF if trial % 2 else rng.randint(0, tl - width)
        fb_len = rng.randint(1, min(dlen, tl))
        fb_off = rng.randint(0, tl - fb_len)
        steps = (1, 2, 255, rng.randint(3, 40))[trial % 4]
        start = rng.choice((0, 1, (1 << (8 * width)) - 2, rng.randrange(1 << 32)))
        out_len = 0 if trial % 3 else rng.randint(1, dlen if not m.is_xof(alg) else 300)
        prefix = _prefix(rng, alg, trial % 3)
        got = m.chain(alg, prefix, template, steps, off0, off1, width, start, fb_off, fb_len,
                      out_len)
        assert len(got) == steps
        prev = None
        for i, (t_i, msg, value) in enumerate(got):
            want_t = bytearray(template)
            if i:
                want_t[fb_off:fb_off + fb_len] = prev
            ctr = ((start + i) % (1 << (8 * width))).to_bytes(width, "big")
            for off in (off0, off1):
                if off != 0xFF:
                    want_t[off:off + width] = ctr
            assert t_i == bytes(want_t)
            assert msg == prefix + t_i
            n = fb_len if i < steps - 1 else (out_len or dlen)
            assert value == ref_hashlib(alg, msg, n), (alg, trial, i)
            prev = value[:fb_len]


def test_chain_counter_wins_over_feedback_and_wraps():
    template = bytes(range(16))
    got = m.chain("sha256", b"", template, 3, 2, 0xFF, 1, 0xFE, 0, 8)
    # step 0 writes 0xFE at byte 2; step 1 wraps to 0xFF, step 2 to 0x00 (one-byte counter)
    assert [t[2] for t, _, _ in got] == [0xFE, 0xFF, 0x00]
    # feedback covers bytes 0..7 from step 1 on, but byte 2 keeps the counter
    fb = hashlib.sha256(got[0][1]).digest()[:8]
    assert got[1][0][:2] == fb[:2] and got[1][0][3:8] == fb[3:8]
    with pytest.raises(ValueError):
        m.chain_template(template, 0, None, 15, 0xFF, 2, 0, 0)


def _rfc6962(alg, prefix, template, leaves, a, child_off, height_off, index_off, node_len):
    """Independent recursive evaluation: MTH(D[a:a+n]) = node(MTH(D[a:a+k]), MTH(D[a+k:a+n]))
    with k the largest power of two below n; the node over a left subtree of 2^h leaves from
    leaf a has height h + 1 and index a >> (h + 1); one leaf is its own value."""
    n = len(leaves)
    if n == 1:
        return leaves[0]
    k = 1
    while 2 * k < n:
        k *= 2
    h = k.bit_length() - 1
    left = _rfc6962(alg, prefix, template, leaves[:k], a, child_off, height_off, index_off,
                    node_len)
    right = _rfc6962(alg, prefix, template, leaves[k:], a + k, child_off, height_off,
                     index_off, node_len)
    t = bytearray(template)
    t[child_off:child_off + 2 * node_len] = left + right
    if height_off != 0xFF:
        t[height_off] = h + 1
    if index_off != 0xFF:
        t[index_off:index_off + 4] = (a >> (h + 1)).to_bytes(4, "big")
    return ref_hashlib(alg, prefix + bytes(t), node_len)


@pytest.mark.parametrize("alg", ("sha256", "sha512", "shake256", "sha3_512"))
def test_tree_against_recursive_rfc6962(alg):
    rng = random.Random(len(alg) * 77)
    dlen = m.DIGEST_BYTES[alg]
    counts = (1, 2, 3, 4, 5, 7, 8, 9, 16, 31, 33, 64, 100)
    for trial, n in enumerate(counts):
        tmax = _template_max(alg, tree=True)
        fit = min(dlen, (tmax - 5) // 2)
        node_len = rng.choice([x for x in (16, 24, 32, 64, rng.randint(1, fit)) if x <= fit])
        tl = rng.randint(2 * node_len + 5, tmax)
        template = rng.randbytes(tl)
        child_off = rng.randint(0, tl - 2 * node_len)
        height_off = 0xFF if trial % 4 == 3 else rng.randint(0, tl - 1)
        index_off = 0xFF if trial % 5 == 4 else rng.randint(0, tl - 4)
        prefix = _prefix(rng, alg, trial % 3)
        leaves = [rng.randbytes(node_len) for _ in range(n)]
        trace = []
        root = m.tree(alg, prefix, template, leaves, child_off, height_off, index_off,
                      node_len, trace)
        want = _rfc6962(alg, prefix, template, leaves, 0, child_off, height_off, index_off,
                        node_len)
        assert root == want, (alg, n)
        assert len(trace) == n - 1
        for _t, msg, _h, _i, value in trace:
            assert value == ref_hashlib(alg, msg, node_len)


def test_tree_heights_and_indexes_of_a_small_tree():
    """Five leaves: nodes (0,1) h1 i0, (2,3) h1 i1, (01,23) h2 i0, then the fold (0123, 4) with
    a left subtree of four leaves from leaf 0: h3 i0 (RFC 6962 left-balanced shape)."""
    template = bytes(2 * 4 + 5)
    trace = []
    leaves = [bytes([j]) * 4 for j in range(5)]
    m.tree("sha256", b"", template, leaves, 0, 8, 9, 4, trace)
    assert [(h, i) for _t, _m, h, i, _v in trace] == [(1, 0), (1, 1), (2, 0), (3, 0)]
    trace = []
    m.tree("sha256", b"", template, [bytes([j]) * 4 for j in range(7)], 0, 8, 9, 4, trace)
    # 0-1, 2-3, (01,23), 4-5, then folds: (45, 6) h2 i1, (0123, 456) h3 i0
    assert [(h, i) for _t, _m, h, i, _v in trace] == [(1, 0), (1, 1), (2, 0), (1, 2), (2, 1),
                                                       (3, 0)]


def test_tree_4096_leaves_once():
    rng = random.Random(4096)
    leaves = [rng.randbytes(32) for _ in range(4096)]
    template = rng.randbytes(80)
    prefix = rng.randbytes(64)
    root = m.tree("sha256", prefix, template, leaves, 8, 0, 72, 32)
    assert root == _rfc6962("sha256", prefix, template, leaves, 0, 8, 0, 72, 32)
    assert max(m.tree_stack_depths(4096)) == 13   # ceil(log2 4096) + 1 live entries


def test_silent_fault_models():
    """The fault models with no flip equal the fault-free functions, one flip changes the
    result, and a flip after the last round changes only that word of the result."""
    rng = random.Random(31)
    for alg in ("sha256", "sha512"):
        blk = rng.randbytes(m.block_bytes(alg))
        iv = m.sha2_iv(alg)
        good = m.sha2_compress(alg, iv, blk)
        for var in ("a", "e", "w"):
            assert m.sha2_compress_fault(alg, iv, blk, 0, var, 0) == good
            assert m.sha2_compress_fault(alg, iv, blk, 0, var, 1 << 3) != good
        # a flip of a after the last round changes only H0, by the xor of the flip's add
        last = len(m.K256 if alg == "sha256" else m.K512) - 1
        bad = m.sha2_compress_fault(alg, iv, blk, last, "a", 1)
        assert bad[1:] == good[1:] and bad[0] != good[0]
    st = [rng.getrandbits(64) for _ in range(25)]
    assert m.keccak_f_fault(st, 0, 7, 0) == m.keccak_f(st)
    assert m.keccak_f_fault(st, 23, 7, 1 << 9) == \
        [x ^ ((1 << 9) if i == 7 else 0) for i, x in enumerate(m.keccak_f(st))]
