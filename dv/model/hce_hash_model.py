"""Independent hash reference model of Abacus-HCE.

A readable, pure-Python implementation written from the standards, used by the unit and
top-level testbenches as the second source of expected values beside hashlib, pycryptodome and
cryptography:

- FIPS 180-4: SHA-224, SHA-256, SHA-384, SHA-512, SHA-512/224, SHA-512/256 (constants derived
  from the primes as section 4.2 and 5.3 describe; SHA-512/t IV generation of section 5.3.6),
  message padding (section 5.1) and the compression function (section 6) with explicit state so
  that a testbench can pre-pad blocks and compare midstates.
- FIPS 202: Keccak-f[1600] (section 3.2, round constants from the rc LFSR of algorithm 5, rho
  offsets from algorithm 2), the sponge with pad10*1 and the domain suffixes of SHA3-* and
  SHAKE*, any output length.
- NIST SP 800-185: left_encode, right_encode, encode_string, bytepad (section 2.3), cSHAKE
  (section 3), KMAC and KMACXOF (section 4).
- RFC 2104 / FIPS 198-1: HMAC over every SHA-2 function.

States: SHA-2 state is a list of eight integers H0..H7 (32- or 64-bit words); the Keccak state
is a list of 25 64-bit integers, lane (x, y) at index x + 5*y.
"""

from __future__ import annotations

from typing import List, Optional

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

# ------------------------------------------------------------------------------------------------
# Algorithm tables
# ------------------------------------------------------------------------------------------------
SHA2_ALGS = ("sha224", "sha256", "sha384", "sha512", "sha512_224", "sha512_256")
SHA3_ALGS = ("sha3_224", "sha3_256", "sha3_384", "sha3_512")
XOF_ALGS = ("shake128", "shake256", "cshake128", "cshake256")
KECCAK_ALGS = SHA3_ALGS + XOF_ALGS
ALL_ALGS = SHA2_ALGS + KECCAK_ALGS

# Digest length in bytes (default output length for the XOFs: 256 and 512 bits).
DIGEST_BYTES = {
    "sha224": 28,
    "sha256": 32,
    "sha384": 48,
    "sha512": 64,
    "sha512_224": 28,
    "sha512_256": 32,
    "sha3_224": 28,
    "sha3_256": 32,
    "sha3_384": 48,
    "sha3_512": 64,
    "shake128": 32,
    "shake256": 64,
    "cshake128": 32,
    "cshake256": 64,
}

# Keccak rate in bytes: r = 1600 - 2 * security bits (capacity c = 2 * d).
RATE_BYTES = {
    "sha3_224": 144,
    "sha3_256": 136,
    "sha3_384": 104,
    "sha3_512": 72,
    "shake128": 168,
    "shake256": 136,
    "cshake128": 168,
    "cshake256": 136,
}

# Domain-separation suffix bits as a byte, including the first padding bit:
# SHA3: M || 01, SHAKE: M || 1111, cSHAKE: M || 00 (FIPS 202 section 6, SP 800-185 section 3.3).
KECCAK_SUFFIX = {
    "sha3_224": 0x06,
    "sha3_256": 0x06,
    "sha3_384": 0x06,
    "sha3_512": 0x06,
    "shake128": 0x1F,
    "shake256": 0x1F,
    "cshake128": 0x04,
    "cshake256": 0x04,
}


def is_sha2(alg: str) -> bool:
    return alg in SHA2_ALGS


def is_keccak(alg: str) -> bool:
    return alg in KECCAK_ALGS


def is_xof(alg: str) -> bool:
    return alg in XOF_ALGS


def sha2_word_bits(alg: str) -> int:
    """32 for SHA-224/256, 64 for the SHA-512 family."""
    return 32 if alg in ("sha224", "sha256") else 64


def block_bytes(alg: str) -> int:
    """SHA-2 block size or Keccak rate in bytes."""
    if is_sha2(alg):
        return 64 if sha2_word_bits(alg) == 32 else 128
    return RATE_BYTES[alg]


def rate_bytes(alg: str) -> int:
    return RATE_BYTES[alg]


def digest_bytes(alg: str) -> int:
    return DIGEST_BYTES[alg]


# ------------------------------------------------------------------------------------------------
# FIPS 180-4 constants, derived from the primes
# ------------------------------------------------------------------------------------------------
def _primes(count: int) -> List[int]:
    found: List[int] = []
    cand = 2
    while len(found) < count:
        if all(cand % p for p in found if p * p <= cand):
            found.append(cand)
        cand += 1
    return found


def _iroot(value: int, k: int) -> int:
    """Integer k-th root (floor)."""
    lo, hi = 0, 1
    while hi**k <= value:
        hi <<= 1
    while lo < hi - 1:
        mid = (lo + hi) // 2
        if mid**k <= value:
            lo = mid
        else:
            hi = mid
    return lo


def _frac_bits(prime: int, k: int, bits: int) -> int:
    """First `bits` bits of the fractional part of the k-th root of prime."""
    return _iroot(prime << (k * bits), k) & ((1 << bits) - 1)


_PRIMES = _primes(80)
# Section 4.2.2: first 32 bits of the fractional parts of the cube roots of the first 64 primes.
K256 = [_frac_bits(p, 3, 32) for p in _PRIMES[:64]]
# Section 4.2.3: first 64 bits of the fractional parts of the cube roots of the first 80 primes.
K512 = [_frac_bits(p, 3, 64) for p in _PRIMES[:80]]
# Section 5.3.3: SHA-256 IV, square roots of the first 8 primes.
IV_SHA256 = [_frac_bits(p, 2, 32) for p in _PRIMES[:8]]
# Section 5.3.2: SHA-224 IV, second 32 bits of the square roots of the 9th to 16th primes.
IV_SHA224 = [_frac_bits(p, 2, 64) & MASK32 for p in _PRIMES[8:16]]
# Section 5.3.5: SHA-512 IV, square roots of the first 8 primes (64 bits).
IV_SHA512 = [_frac_bits(p, 2, 64) for p in _PRIMES[:8]]
# Section 5.3.4: SHA-384 IV, square roots of the 9th to 16th primes (64 bits).
IV_SHA384 = [_frac_bits(p, 2, 64) for p in _PRIMES[8:16]]


# ------------------------------------------------------------------------------------------------
# FIPS 180-4 functions (section 4.1)
# ------------------------------------------------------------------------------------------------
def _rotr(x: int, n: int, w: int) -> int:
    mask = (1 << w) - 1
    return ((x >> n) | (x << (w - n))) & mask


def _ch(x: int, y: int, z: int, mask: int) -> int:
    return (x & y) ^ (~x & mask & z)


def _maj(x: int, y: int, z: int) -> int:
    return (x & y) ^ (x & z) ^ (y & z)


def _sigmas(w: int):
    """Big and small sigma functions for word width w (sections 4.1.2 and 4.1.3)."""
    if w == 32:
        return (
            lambda x: _rotr(x, 2, 32) ^ _rotr(x, 13, 32) ^ _rotr(x, 22, 32),
            lambda x: _rotr(x, 6, 32) ^ _rotr(x, 11, 32) ^ _rotr(x, 25, 32),
            lambda x: _rotr(x, 7, 32) ^ _rotr(x, 18, 32) ^ (x >> 3),
            lambda x: _rotr(x, 17, 32) ^ _rotr(x, 19, 32) ^ (x >> 10),
        )
    return (
        lambda x: _rotr(x, 28, 64) ^ _rotr(x, 34, 64) ^ _rotr(x, 39, 64),
        lambda x: _rotr(x, 14, 64) ^ _rotr(x, 18, 64) ^ _rotr(x, 41, 64),
        lambda x: _rotr(x, 1, 64) ^ _rotr(x, 8, 64) ^ (x >> 7),
        lambda x: _rotr(x, 19, 64) ^ _rotr(x, 61, 64) ^ (x >> 6),
    )


def sha2_compress(alg: str, state: List[int], block: bytes) -> List[int]:
    """One SHA-2 compression (FIPS 180-4 section 6.2.2 / 6.4.2). Returns the new H0..H7."""
    w = sha2_word_bits(alg)
    wb = w // 8
    mask = (1 << w) - 1
    if len(block) != 16 * wb:
        raise ValueError(f"{alg}: block must be {16 * wb} bytes, got {len(block)}")
    if len(state) != 8:
        raise ValueError("SHA-2 state must have 8 words")
    big0, big1, small0, small1 = _sigmas(w)
    consts = K256 if w == 32 else K512
    rounds = len(consts)
    sched = [int.from_bytes(block[i * wb:(i + 1) * wb], "big") for i in range(16)]
    for t in range(16, rounds):
        sched.append((small1(sched[t - 2]) + sched[t - 7] + small0(sched[t - 15]) + sched[t - 16])
                     & mask)
    a, b, c, d, e, f, g, h = state
    for t in range(rounds):
        t1 = (h + big1(e) + _ch(e, f, g, mask) + consts[t] + sched[t]) & mask
        t2 = (big0(a) + _maj(a, b, c)) & mask
        h, g, f, e = g, f, e, (d + t1) & mask
        d, c, b, a = c, b, a, (t1 + t2) & mask
    return [(x + y) & mask for x, y in zip(state, (a, b, c, d, e, f, g, h))]


def sha2_compress_fault(alg: str, state: List[int], block: bytes, fault_round: int, var: str,
                        flip: int) -> List[int]:
    """sha2_compress with a silent state fault (doc/units/verify.rst, Silent-fault injection):
    after round fault_round the working variable var ('a' or 'e') has the bits of flip
    inverted; with var 'w' the schedule word W[16 + fault_round] is inverted when it is formed
    (later words are formed from the inverted one). The expected wrong result of an unverified
    job that takes the fault."""
    w = sha2_word_bits(alg)
    wb = w // 8
    mask = (1 << w) - 1
    if var not in ("a", "e", "w"):
        raise ValueError("var must be 'a', 'e' or 'w'")
    big0, big1, small0, small1 = _sigmas(w)
    consts = K256 if w == 32 else K512
    rounds = len(consts)
    sched = [int.from_bytes(block[i * wb:(i + 1) * wb], "big") for i in range(16)]
    for t in range(16, rounds):
        word = (small1(sched[t - 2]) + sched[t - 7] + small0(sched[t - 15]) + sched[t - 16]) & mask
        if var == "w" and t == 16 + fault_round:
            word ^= flip & mask
        sched.append(word)
    a, b, c, d, e, f, g, h = state
    for t in range(rounds):
        t1 = (h + big1(e) + _ch(e, f, g, mask) + consts[t] + sched[t]) & mask
        t2 = (big0(a) + _maj(a, b, c)) & mask
        h, g, f, e = g, f, e, (d + t1) & mask
        d, c, b, a = c, b, a, (t1 + t2) & mask
        if t == fault_round and var == "a":
            a ^= flip & mask
        if t == fault_round and var == "e":
            e ^= flip & mask
    return [(x + y) & mask for x, y in zip(state, (a, b, c, d, e, f, g, h))]


def sha2_pad(alg: str, msg: bytes) -> List[bytes]:
    """FIPS 180-4 section 5.1: append 0x80, zeros and the big-endian bit length (64 bits for
    SHA-224/256, 128 bits for the SHA-512 family). Returns the list of blocks."""
    bsz = block_bytes(alg)
    len_bytes = 8 if bsz == 64 else 16
    bit_len = (len(msg) * 8) & ((1 << (8 * len_bytes)) - 1)
    padded = bytearray(msg)
    padded.append(0x80)
    while (len(padded) + len_bytes) % bsz:
        padded.append(0)
    padded += bit_len.to_bytes(len_bytes, "big")
    return [bytes(padded[i:i + bsz]) for i in range(0, len(padded), bsz)]


def _sha512t_iv(t: int) -> List[int]:
    """Section 5.3.6: SHA-512/t IV = SHA-512 with IV xor a5a5... over the string 'SHA-512/t'."""
    iv = [h ^ 0xA5A5A5A5A5A5A5A5 for h in IV_SHA512]
    for blk in sha2_pad("sha512", f"SHA-512/{t}".encode()):
        iv = sha2_compress("sha512", iv, blk)
    return iv


IV_SHA512_224 = _sha512t_iv(224)
IV_SHA512_256 = _sha512t_iv(256)

SHA2_IV = {
    "sha224": IV_SHA224,
    "sha256": IV_SHA256,
    "sha384": IV_SHA384,
    "sha512": IV_SHA512,
    "sha512_224": IV_SHA512_224,
    "sha512_256": IV_SHA512_256,
}


def sha2_iv(alg: str) -> List[int]:
    return list(SHA2_IV[alg])


def sha2_state_bytes(alg: str, state: List[int]) -> bytes:
    """Big-endian bytes of H0, H1, ... (untruncated)."""
    wb = sha2_word_bits(alg) // 8
    return b"".join(h.to_bytes(wb, "big") for h in state)


def sha2_finish(alg: str, state: List[int]) -> bytes:
    """Digest from a final state: the leftmost digest_bytes of H0 || H1 || ..."""
    return sha2_state_bytes(alg, state)[:DIGEST_BYTES[alg]]


def sha2_states(alg: str, msg: bytes) -> List[List[int]]:
    """Chaining states after each block: [IV, H after block 0, H after block 1, ...]."""
    states = [sha2_iv(alg)]
    for blk in sha2_pad(alg, msg):
        states.append(sha2_compress(alg, states[-1], blk))
    return states


def sha2(alg: str, msg: bytes) -> bytes:
    return sha2_finish(alg, sha2_states(alg, msg)[-1])


# ------------------------------------------------------------------------------------------------
# FIPS 202: Keccak-f[1600]
# ------------------------------------------------------------------------------------------------
def _rc_bit(t: int) -> int:
    """Algorithm 5: rc(t), the output of an 8-bit LFSR x^8 + x^6 + x^5 + x^4 + 1."""
    if t % 255 == 0:
        return 1
    r = [1, 0, 0, 0, 0, 0, 0, 0]
    for _ in range(t % 255):
        r = [0] + r
        r[0] ^= r[8]
        r[4] ^= r[8]
        r[5] ^= r[8]
        r[6] ^= r[8]
        r = r[:8]
    return r[0]


def _round_constant(ir: int) -> int:
    """Algorithm 6, iota: RC[2^j - 1] = rc(j + 7 ir) for j = 0..6 (l = 6, w = 64)."""
    rc = 0
    for j in range(7):
        rc |= _rc_bit(j + 7 * ir) << ((1 << j) - 1)
    return rc


KECCAK_RC = [_round_constant(ir) for ir in range(24)]


def _rho_offsets() -> List[int]:
    """Algorithm 2, rho: offsets (t+1)(t+2)/2 mod 64 along the (x, y) -> (y, 2x+3y) walk."""
    offs = [0] * 25
    x, y = 1, 0
    for t in range(24):
        offs[x + 5 * y] = ((t + 1) * (t + 2) // 2) % 64
        x, y = y, (2 * x + 3 * y) % 5
    return offs


KECCAK_RHO = _rho_offsets()


def _rotl64(x: int, n: int) -> int:
    n %= 64
    return ((x << n) | (x >> (64 - n))) & MASK64 if n else x


def keccak_round(a: List[int], ir: int) -> List[int]:
    """One round Rnd(A, ir) = iota(chi(pi(rho(theta(A))))) of Keccak-p[1600]."""
    # theta
    col = [a[x] ^ a[x + 5] ^ a[x + 10] ^ a[x + 15] ^ a[x + 20] for x in range(5)]
    dcol = [col[(x - 1) % 5] ^ _rotl64(col[(x + 1) % 5], 1) for x in range(5)]
    a = [a[i] ^ dcol[i % 5] for i in range(25)]
    # rho
    a = [_rotl64(a[i], KECCAK_RHO[i]) for i in range(25)]
    # pi: A'[x, y] = A[(x + 3y) mod 5, x]
    a = [a[((x + 3 * y) % 5) + 5 * x] for y in range(5) for x in range(5)]
    # chi
    a = [a[x + 5 * y] ^ ((~a[(x + 1) % 5 + 5 * y] & MASK64) & a[(x + 2) % 5 + 5 * y])
         for y in range(5) for x in range(5)]
    # iota
    a[0] ^= KECCAK_RC[ir]
    return a


def keccak_f(state25: List[int], rounds: int = 24) -> List[int]:
    """Keccak-f[1600] (Keccak-p[1600, 24]); the last `rounds` rounds of the 24."""
    if len(state25) != 25:
        raise ValueError("Keccak state must have 25 lanes")
    a = list(state25)
    for ir in range(24 - rounds, 24):
        a = keccak_round(a, ir)
    return a


def keccak_f_fault(state25: List[int], fault_round: int, lane: int, flip: int) -> List[int]:
    """Keccak-f[1600] with a silent state fault (doc/units/verify.rst, Silent-fault injection):
    after round fault_round, lane `lane` has the bits of flip inverted."""
    a = list(state25)
    for ir in range(24):
        a = keccak_round(a, ir)
        if ir == fault_round:
            a[lane] ^= flip & MASK64
    return a


# ------------------------------------------------------------------------------------------------
# Sponge helpers
# ------------------------------------------------------------------------------------------------
def bytes_to_lanes(data: bytes) -> List[int]:
    """Little-endian 64-bit lanes of data (length a multiple of 8)."""
    if len(data) % 8:
        raise ValueError("lane data must be a multiple of 8 bytes")
    return [int.from_bytes(data[i:i + 8], "little") for i in range(0, len(data), 8)]


def lanes_to_bytes(lanes: List[int]) -> bytes:
    return b"".join(x.to_bytes(8, "little") for x in lanes)


def keccak_pad(rate: int, msg: bytes, suffix: int) -> List[bytes]:
    """M || suffix bits || pad10*1 to a multiple of the rate. suffix carries the domain bits and
    the first padding bit (0x06 SHA3, 0x1F SHAKE, 0x04 cSHAKE). Returns the rate blocks."""
    padded = bytearray(msg)
    padded.append(suffix)
    while len(padded) % rate:
        padded.append(0)
    padded[-1] |= 0x80
    return [bytes(padded[i:i + rate]) for i in range(0, len(padded), rate)]


def keccak_absorb_block(state: List[int], block: bytes) -> List[int]:
    """XOR one rate block into the state (no permutation)."""
    lanes = bytes_to_lanes(block)
    out = list(state)
    for i, lane in enumerate(lanes):
        out[i] ^= lane
    return out


def keccak_absorb(state: List[int], blocks: List[bytes]) -> List[int]:
    """Absorb each block and permute after each one."""
    for blk in blocks:
        state = keccak_f(keccak_absorb_block(state, blk))
    return state


def keccak_rate_bytes_of(state: List[int], rate: int) -> bytes:
    """The first `rate` bytes of the state (little-endian lanes)."""
    return lanes_to_bytes(state)[:rate]


def keccak_squeeze(state: List[int], rate: int, out_len: int) -> bytes:
    """Squeeze out_len bytes from an absorbed state: rate bytes, then permute, and so on."""
    out = bytearray()
    while True:
        out += keccak_rate_bytes_of(state, rate)
        if len(out) >= out_len:
            return bytes(out[:out_len])
        state = keccak_f(state)


def keccak_squeeze_states(state: List[int], rate: int, out_len: int) -> List[List[int]]:
    """States whose rate parts form the output: the absorbed state and one per re-permute."""
    states = [state]
    while len(states) * rate < out_len:
        states.append(keccak_f(states[-1]))
    return states


def sponge(rate: int, suffix: int, msg: bytes, out_len: int) -> bytes:
    state = keccak_absorb([0] * 25, keccak_pad(rate, msg, suffix))
    return keccak_squeeze(state, rate, out_len)


# ------------------------------------------------------------------------------------------------
# NIST SP 800-185 encodings (section 2.3)
# ------------------------------------------------------------------------------------------------
def _enc_bytes(x: int) -> bytes:
    if x < 0 or x >= 1 << 2040:
        raise ValueError("encode: 0 <= x < 2^2040")
    n = max(1, (x.bit_length() + 7) // 8)
    return x.to_bytes(n, "big")


def left_encode(x: int) -> bytes:
    enc = _enc_bytes(x)
    return bytes([len(enc)]) + enc


def right_encode(x: int) -> bytes:
    enc = _enc_bytes(x)
    return enc + bytes([len(enc)])


def encode_string(s: bytes) -> bytes:
    return left_encode(8 * len(s)) + s


def bytepad(x: bytes, w: int) -> bytes:
    z = bytearray(left_encode(w) + x)
    while len(z) % w:
        z.append(0)
    return bytes(z)


def cshake_prefix(rate: int, n: bytes, s: bytes) -> bytes:
    """bytepad(encode_string(N) || encode_string(S), rate): the cSHAKE prefix."""
    return bytepad(encode_string(n) + encode_string(s), rate)


def cshake_input(alg: str, msg: bytes, n: bytes = b"", s: bytes = b"") -> tuple:
    """(sponge input, suffix) of cSHAKE; with N and S empty it is SHAKE (section 3.3)."""
    rate = RATE_BYTES[alg]
    if not n and not s:
        return msg, 0x1F
    return cshake_prefix(rate, n, s) + msg, 0x04


def cshake(bits: int, msg: bytes, out_len: int, n: bytes = b"", s: bytes = b"") -> bytes:
    alg = f"cshake{bits}"
    data, suffix = cshake_input(alg, msg, n, s)
    return sponge(RATE_BYTES[alg], suffix, data, out_len)


def kmac_input(bits: int, key: bytes, msg: bytes, out_len: int, xof: bool = False) -> bytes:
    """newX = bytepad(encode_string(K), rate) || X || right_encode(L) (L = 0 for KMACXOF)."""
    rate = RATE_BYTES[f"cshake{bits}"]
    l_bits = 0 if xof else 8 * out_len
    return bytepad(encode_string(key), rate) + msg + right_encode(l_bits)


def kmac(bits: int, key: bytes, msg: bytes, s: bytes = b"", out_len: int = 32,
         xof: bool = False) -> bytes:
    """KMAC128/256 (section 4.3) and KMACXOF128/256 (section 4.3.1)."""
    if bits not in (128, 256):
        raise ValueError("KMAC: bits must be 128 or 256")
    return cshake(bits, kmac_input(bits, key, msg, out_len, xof), out_len, b"KMAC", s)


# ------------------------------------------------------------------------------------------------
# Top-level API
# ------------------------------------------------------------------------------------------------
def keccak_blocks(alg: str, msg: bytes, n: bytes = b"", s: bytes = b"") -> List[bytes]:
    """Padded rate blocks that a Keccak-family job absorbs (cSHAKE prefix included)."""
    rate = RATE_BYTES[alg]
    if alg.startswith("cshake"):
        data, suffix = cshake_input(alg, msg, n, s)
    else:
        data, suffix = msg, KECCAK_SUFFIX[alg]
    return keccak_pad(rate, data, suffix)


def digest(alg: str, msg: bytes, out_len: Optional[int] = None, n: bytes = b"",
           s: bytes = b"") -> bytes:
    """Hash msg with alg. out_len: output bytes (default: the digest length; for fixed-output
    modes a smaller value truncates, a larger one is an error). n, s: cSHAKE N and S."""
    if alg not in ALL_ALGS:
        raise ValueError(f"unknown algorithm {alg}")
    dlen = DIGEST_BYTES[alg]
    if out_len is None:
        out_len = dlen
    if out_len < 0:
        raise ValueError("out_len must be >= 0")
    if (n or s) and not alg.startswith("cshake"):
        raise ValueError("N and S apply to cSHAKE only")
    if not is_xof(alg) and out_len > dlen:
        raise ValueError(f"{alg}: out_len {out_len} beyond the digest length {dlen}")
    if is_sha2(alg):
        return sha2(alg, msg)[:out_len]
    if is_xof(alg):
        rate = RATE_BYTES[alg]
        state = keccak_absorb([0] * 25, keccak_blocks(alg, msg, n, s))
        return keccak_squeeze(state, rate, out_len)
    return sponge(RATE_BYTES[alg], KECCAK_SUFFIX[alg], msg, dlen)[:out_len]


def hmac(alg: str, key: bytes, msg: bytes) -> bytes:
    """HMAC (RFC 2104, FIPS 198-1) over a SHA-2 function. Keys longer than the block are hashed
    first (the engine limits keys to 64 bytes, the model does not)."""
    if not is_sha2(alg):
        raise ValueError("HMAC is defined here over SHA-2 only")
    bsz = block_bytes(alg)
    if len(key) > bsz:
        key = sha2(alg, key)
    key = key + bytes(bsz - len(key))
    ipad = bytes(k ^ 0x36 for k in key)
    opad = bytes(k ^ 0x5C for k in key)
    return sha2(alg, opad + sha2(alg, ipad + msg))


# ------------------------------------------------------------------------------------------------
# Keyed MACs as the engine runs them (descriptor semantics of HMAC and KMAC jobs)
# ------------------------------------------------------------------------------------------------
KEY_MAX_BYTES = 64  # the key store's slot size: no key is longer than a SHA-2 block


def hmac_key_blocks(alg: str, key: bytes) -> tuple:
    """(K0 xor ipad, K0 xor opad) of FIPS 198-1 for a key of at most one block: the two key
    prefix blocks the padding unit frames in front of the inner and outer messages."""
    bsz = block_bytes(alg)
    if len(key) > bsz:
        raise ValueError("hmac_key_blocks: key longer than the block")
    k0 = key + bytes(bsz - len(key))
    return bytes(k ^ 0x36 for k in k0), bytes(k ^ 0x5C for k in k0)


def hmac_job(alg: str, key: bytes, msg: bytes, out_len: int = 0) -> bytes:
    """Output of an HMAC job: HMAC(K, m) over the SHA-2 alg with a key of 0..64 bytes,
    truncated to out_len bytes (0: the digest length), computed from the two key blocks."""
    if not is_sha2(alg):
        raise ValueError("HMAC jobs run over SHA-2 only")
    if len(key) > KEY_MAX_BYTES:
        raise ValueError("key slots hold at most 64 bytes")
    dlen = DIGEST_BYTES[alg]
    if out_len == 0:
        out_len = dlen
    if not 1 <= out_len <= dlen:
        raise ValueError(f"{alg}: HMAC out_len {out_len} outside 1..{dlen}")
    ipad, opad = hmac_key_blocks(alg, key)
    return sha2(alg, opad + sha2(alg, ipad + msg))[:out_len]


def kmac_job(alg: str, key: bytes, msg: bytes, s: bytes = b"", out_len: int = 0,
             xof: bool = False, skip: int = 0) -> bytes:
    """Output of a KMAC job: alg cshake128 (KMAC128) or cshake256 (KMAC256), S the
    customization string, out_len 0 = 32 or 64 bytes, xof = KMACXOF (L = 0). skip: bytes of
    the KMACXOF stream already output by earlier parts (a session's squeeze parts)."""
    bits = {"cshake128": 128, "cshake256": 256}.get(alg)
    if bits is None:
        raise ValueError("KMAC jobs run over cSHAKE128 or cSHAKE256 only")
    if len(key) > KEY_MAX_BYTES:
        raise ValueError("key slots hold at most 64 bytes")
    if out_len == 0:
        out_len = DIGEST_BYTES[alg]
    if skip and not xof:
        raise ValueError("only a KMACXOF stream continues")
    if not xof:
        return kmac(bits, key, msg, s, out_len)
    return kmac(bits, key, msg, s, skip + out_len, xof=True)[skip:]


# ------------------------------------------------------------------------------------------------
# CHAIN and TREE jobs (unit interfaces, "Chain, tree, key and MAC channels", Descriptor rules)
# ------------------------------------------------------------------------------------------------
CTR_OFF_UNUSED = 0xFF   # ctr_off1, height_off, index_off: field not used


def chain_counter(ctr_start: int, step: int, ctr_width: int) -> bytes:
    """Counter bytes of a step: (ctr_start + step) mod 2^(8 ctr_width), big-endian."""
    return ((ctr_start + step) % (1 << (8 * ctr_width))).to_bytes(ctr_width, "big")


def chain_template(template: bytes, step: int, prev: Optional[bytes], ctr_off0: int,
                   ctr_off1: int, ctr_width: int, ctr_start: int, fb_off: int) -> bytes:
    """T_step: the template with, for step >= 1, the previous step's first fb_len output bytes
    (prev) at fb_off, then the counter at ctr_off0 and, unless 0xFF, at ctr_off1 (counter bytes
    win where they overlap the feedback)."""
    t = bytearray(template)
    if step and prev:
        t[fb_off:fb_off + len(prev)] = prev
    ctr = chain_counter(ctr_start, step, ctr_width)
    t[ctr_off0:ctr_off0 + ctr_width] = ctr
    if ctr_off1 != CTR_OFF_UNUSED:
        t[ctr_off1:ctr_off1 + ctr_width] = ctr
    if len(t) != len(template):
        raise ValueError("a patch runs past the template")
    return bytes(t)


def chain(alg: str, prefix: bytes, template: bytes, steps: int, ctr_off0: int, ctr_off1: int,
          ctr_width: int, ctr_start: int, fb_off: int, fb_len: int,
          out_len: int = 0) -> List[tuple]:
    """Every step of a CHAIN job: a list of (T_i, message prefix || T_i, output). Steps before
    the last output fb_len bytes (the part fed back), the last one out_len bytes (0: the
    algorithm's default length). The job's result is the last step's output."""
    if not 1 <= steps <= 255:
        raise ValueError("steps 1..255")
    out = []
    prev = None
    for i in range(steps):
        t = chain_template(template, i, prev, ctr_off0, ctr_off1, ctr_width, ctr_start, fb_off)
        msg = prefix + t
        n = fb_len if i < steps - 1 else (out_len or DIGEST_BYTES[alg])
        value = digest(alg, msg, n)
        out.append((t, msg, value))
        prev = value[:fb_len] if i < steps - 1 else None
    return out


def tree_node_template(template: bytes, left: bytes, right: bytes, child_off: int,
                       height_off: int, index_off: int, height: int, index: int) -> bytes:
    """T of one node: the template with the left child at child_off, the right child after it,
    the height byte at height_off and the 32-bit big-endian index at index_off (each unless
    0xFF). The fields are written in that order, so a later field wins an overlap."""
    t = bytearray(template)
    t[child_off:child_off + len(left)] = left
    t[child_off + len(left):child_off + len(left) + len(right)] = right
    if height_off != CTR_OFF_UNUSED:
        t[height_off] = height & 0xFF
    if index_off != CTR_OFF_UNUSED:
        t[index_off:index_off + 4] = (index & 0xFFFFFFFF).to_bytes(4, "big")
    if len(t) != len(template):
        raise ValueError("a field runs past the template")
    return bytes(t)


def tree(alg: str, prefix: bytes, template: bytes, leaves: List[bytes], child_off: int,
         height_off: int, index_off: int, node_len: int, trace: Optional[list] = None) -> bytes:
    """Root of a TREE job, evaluated with the engine's stack in leaf order: push a leaf; while
    the two top entries have the same height, replace them by their parent; at the end fold
    the stack from the top. An entry is (value, h, a): a subtree whose left part is a perfect
    subtree of 2^h leaves starting at leaf a; a node over a left subtree (h, a) has height h + 1
    and index a >> (h + 1). A single leaf is its own value. trace, when given, receives one
    (node template, message, height, index, value) per node in evaluation order."""
    if not leaves:
        raise ValueError("at least one leaf")
    stack = []

    def node(left, right):
        lv, lh, la = left
        height = lh + 1
        index = la >> height
        t = tree_node_template(template, lv, right[0], child_off, height_off, index_off,
                               height, index)
        msg = prefix + t
        value = digest(alg, msg, node_len)
        if trace is not None:
            trace.append((t, msg, height, index, value))
        return value

    for j, leaf in enumerate(leaves):
        if len(leaf) != node_len:
            raise ValueError("every leaf is node_len bytes")
        stack.append((bytes(leaf), 0, j))
        while len(stack) >= 2 and stack[-1][1] == stack[-2][1]:
            right = stack.pop()
            left = stack.pop()
            stack.append((node(left, right), left[1] + 1, left[2]))
    while len(stack) >= 2:
        right = stack.pop()
        left = stack.pop()
        # the folded entry keeps the left subtree's shape for the next fold's height and index
        stack.append((node(left, right), left[1], left[2]))
    return stack[0][0]


def tree_stack_depths(leaf_count: int) -> List[int]:
    """Whole-stack size right after each push of the stack evaluation (leaf j: popcount(j) + 1
    entries before the merges)."""
    return [bin(j).count("1") + 1 for j in range(leaf_count)]
