"""Reference model of the SAMPLE job (rejection sampling of SHAKE output).

Two independent descriptions of the same function:

- the three samplers as the standards write them: SampleNTT of FIPS 203 (Algorithm 7),
  RejNTTPoly with CoeffFromThreeBytes and RejBoundedPoly with CoeffFromHalfByte of FIPS 204
  (Algorithms 30, 31, 14, 15), byte by byte as there, on hashlib's SHAKE;
- the SAMPLE job of the specification (programming page, "SAMPLE jobs"): candidates of g bits
  least significant bit first from the XOF byte stream, masked to w bits, kept while below q,
  the value map, N coefficients of 2 or 4 bytes, little-endian.

The test of this module checks that the second gives the first for the standards' parameters;
the benches check the design against the second.
"""

from __future__ import annotations

import hashlib
from typing import List, Optional, Tuple

ML_KEM_Q = 3329
ML_DSA_Q = 8380417

MAP_NONE, MAP_ETA2, MAP_ETA4 = 0, 1, 2
GROUP_BITS = (4, 8, 12, 16, 24)
COEF_MAX = 1024

RATE = {"shake128": 168, "shake256": 136}


def _xof(alg: str):
    return hashlib.shake_128 if alg == "shake128" else hashlib.shake_256


# ------------------------------------------------------------------------------------------------
# The standards' samplers (byte-oriented, as written there)
# ------------------------------------------------------------------------------------------------
def sample_ntt(seed: bytes, n: int = 256) -> List[int]:
    """FIPS 203 SampleNTT: 12-bit values d1, d2 from three bytes, kept when below q."""
    out: List[int] = []
    length = 3 * 168
    while True:
        stream = hashlib.shake_128(seed).digest(length)
        out = []
        pos = 0
        while len(out) < n and pos + 3 <= len(stream):
            c0, c1, c2 = stream[pos], stream[pos + 1], stream[pos + 2]
            d1 = c0 + 256 * (c1 % 16)
            d2 = (c1 // 16) + 16 * c2
            if d1 < ML_KEM_Q:
                out.append(d1)
            if d2 < ML_KEM_Q and len(out) < n:
                out.append(d2)
            pos += 3
        if len(out) == n:
            return out
        length *= 2


def coeff_from_three_bytes(b0: int, b1: int, b2: int) -> Optional[int]:
    """FIPS 204 CoeffFromThreeBytes."""
    if b2 > 127:
        b2 -= 128
    z = (b2 << 16) + (b1 << 8) + b0
    return z if z < ML_DSA_Q else None


def rej_ntt_poly(seed: bytes, n: int = 256) -> List[int]:
    """FIPS 204 RejNTTPoly: three bytes per candidate, top bit cleared, kept when below q."""
    length = 3 * 168
    while True:
        stream = hashlib.shake_128(seed).digest(length)
        out: List[int] = []
        pos = 0
        while len(out) < n and pos + 3 <= len(stream):
            v = coeff_from_three_bytes(stream[pos], stream[pos + 1], stream[pos + 2])
            if v is not None:
                out.append(v)
            pos += 3
        if len(out) == n:
            return out
        length *= 2


def coeff_from_half_byte(b: int, eta: int) -> Optional[int]:
    """FIPS 204 CoeffFromHalfByte."""
    if eta == 2 and b < 15:
        return 2 - (b % 5)
    if eta == 4 and b < 9:
        return 4 - b
    return None


def rej_bounded_poly(seed: bytes, eta: int, n: int = 256) -> List[int]:
    """FIPS 204 RejBoundedPoly: low half-byte first, then the high one, of each byte."""
    length = 136
    while True:
        stream = hashlib.shake_256(seed).digest(length)
        out: List[int] = []
        for z in stream:
            if len(out) >= n:
                break
            for half in (z % 16, z // 16):
                v = coeff_from_half_byte(half, eta)
                if v is not None and len(out) < n:
                    out.append(v)
        if len(out) == n:
            return out
        length *= 2


# ------------------------------------------------------------------------------------------------
# The SAMPLE job of the specification
# ------------------------------------------------------------------------------------------------
ETA_TABLE = {
    MAP_ETA2: [2, 1, 0, -1, -2] * 3 + [0],
    MAP_ETA4: [4 - z for z in range(9)] + [0] * 7,
}


def candidates(stream: bytes, g: int):
    """Candidates of g bits, least significant bit first, from a byte stream."""
    bits = int.from_bytes(stream, "little")
    total = len(stream) * 8
    for pos in range(0, total - g + 1, g):
        yield (bits >> pos) & ((1 << g) - 1)


def sample_trace(alg: str, seed: bytes, g: int, w: int, q: int, n: int,
                 coef_map: int = MAP_NONE) -> Tuple[List[int], int]:
    """Kept values (mapped) and the number of XOF bytes up to and including the candidate that
    made the N-th coefficient."""
    length = RATE[alg] * 4
    mask = (1 << w) - 1
    while True:
        stream = _xof(alg)(seed).digest(length)
        out: List[int] = []
        for idx, c in enumerate(candidates(stream, g)):
            v = c & mask
            if v < q:
                out.append(ETA_TABLE[coef_map][v] if coef_map != MAP_NONE else v)
                if len(out) == n:
                    return out, ((idx + 1) * g + 7) // 8
        length *= 2


def sample(alg: str, seed: bytes, g: int, w: int, q: int, n: int,
           coef_map: int = MAP_NONE) -> List[int]:
    return sample_trace(alg, seed, g, w, q, n, coef_map)[0]


def pack(coefs: List[int], coef_bytes: int) -> bytes:
    """Little-endian coefficients, two's complement for the signed (mapped) values."""
    mod = 1 << (8 * coef_bytes)
    return b"".join(((c % mod).to_bytes(coef_bytes, "little")) for c in coefs)


def sample_bytes(alg: str, seed: bytes, g: int, w: int, q: int, n: int, coef_bytes: int,
                 coef_map: int = MAP_NONE) -> bytes:
    return pack(sample(alg, seed, g, w, q, n, coef_map), coef_bytes)


def blocks_needed(alg: str, seed: bytes, g: int, w: int, q: int, n: int,
                  coef_map: int = MAP_NONE) -> int:
    """XOF rate blocks squeezed for the job: up to the block holding the N-th kept candidate."""
    used = sample_trace(alg, seed, g, w, q, n, coef_map)[1]
    return (used + RATE[alg] - 1) // RATE[alg]


def params_bad(alg: Optional[str], g: int, w: int, q: int, n: int, coef_bytes: int,
               coef_map: int, fmt_rsvd: int = 0, rsvd: int = 0) -> bool:
    """The SAMPLE parameter rules of the specification (descriptor bytes 48-63)."""
    if alg not in RATE:
        return True
    if rsvd or fmt_rsvd:
        return True
    if g not in GROUP_BITS or not 1 <= w <= g or not 1 <= q <= (1 << w):
        return True
    if not 1 <= n <= COEF_MAX or coef_bytes not in (2, 4):
        return True
    if coef_map == MAP_NONE:
        return coef_bytes == 2 and q > (1 << 16)
    if coef_map == MAP_ETA2:
        return not (g == 4 and w == 4 and q == 15)
    if coef_map == MAP_ETA4:
        return not (g == 4 and w == 4 and q == 9)
    return True


def params_word(g: int, w: int, q: int, n: int, coef_bytes: int, coef_map: int = MAP_NONE,
                fmt_rsvd: int = 0, rsvd: int = 0) -> int:
    """Descriptor bytes 48-63 as a 128-bit little-endian integer."""
    fmt = (coef_bytes & 0x7) | ((coef_map & 0x3) << 4) | fmt_rsvd
    b = (n.to_bytes(2, "little") + bytes([g, w]) + q.to_bytes(4, "little") + bytes([fmt])
         + rsvd.to_bytes(7, "little"))
    return int.from_bytes(b, "little")
