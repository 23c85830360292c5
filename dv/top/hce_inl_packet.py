"""An AXI4-Stream packet of the inline path as sent: its beats (every lane's byte and TKEEP
bit), TID and kept (hashed) bytes, and the output the specification gives for it
(doc/units/inline.rst: null bytes, APPEND digest beats, TUSER)."""

from __future__ import annotations

import hashlib
import random
from typing import List, Optional, Tuple

import hce_tlm as tlm

# m_axis_tuser fields (hce_inline_tuser_t): [0] digest beat, [8:1] status, [9] poison
TUSER_DGST = 1 << 0
TUSER_STATUS_LSB = 1
TUSER_POISON = 1 << 9
ST_PACKET_TOO_LONG = 0x13
ST_STREAM_TID = 0x14


class HceInlPacket:
    """Beats are (data, keep) with data a bytes object of one beat and keep an int mask."""

    def __init__(self, serial: int, tid: int, beats: List[Tuple[bytes, int]], bb: int):
        self.serial, self.tid, self.beats, self.bb = serial, tid, beats, bb
        self.msg = b"".join(bytes(d[i] for i in range(bb) if (k >> i) & 1) for d, k in beats)
        # expected result, set by the test from the profile
        self.status = tlm.ST_OK
        self.digest: Optional[bytes] = None   # APPEND digest beats (None: no digest beats)
        self.ring_digest: Optional[bytes] = None  # RECORD: digest expected in the ring slot
        self.ring_addr = 0
        self.poison_beats = set()

    @classmethod
    def random(cls, serial: int, tid: int, nbytes: int, bb: int, rng: random.Random,
               null_prob: float = 0.2, null_beat_prob: float = 0.03) -> "HceInlPacket":
        """A packet with nbytes kept bytes, random null bytes and whole null beats; a packet
        of 0 kept bytes is one all-null beat."""
        beats = []
        left = nbytes
        while left > 0 or not beats:
            data = bytes(rng.getrandbits(8) for _ in range(bb))
            if left > 0 and rng.random() < null_beat_prob:
                beats.append((data, 0))
                continue
            keep = 0
            for i in range(bb):
                if left > 0 and rng.random() >= null_prob:
                    keep |= 1 << i
                    left -= 1
            beats.append((data, keep))
        return cls(serial, tid, beats, bb)

    def frame_bytes(self) -> Tuple[bytes, List[int]]:
        """TDATA bytes and per-byte TKEEP of every lane, for the stream source."""
        data = b"".join(d for d, _ in self.beats)
        keep = [(k >> i) & 1 for _, k in self.beats for i in range(self.bb)]
        return data, keep

    def expected_beats(self) -> List[Tuple[bytes, int, int, int]]:
        """(data, keep, last, tuser without poison) of every output beat: the data beats as
        they came, then the APPEND digest beats (low bytes kept on a partial last beat); the
        status on the beat with TLAST only. A poisoned beat's data is not compared."""
        out = []
        n = len(self.beats)
        has_dg = self.digest is not None
        for i, (d, k) in enumerate(self.beats):
            last = int(i == n - 1 and not has_dg)
            user = (self.status << TUSER_STATUS_LSB) if last else 0
            out.append((d, k, last, user))
        if has_dg:
            dg = self.digest
            nb = (len(dg) + self.bb - 1) // self.bb
            for j in range(nb):
                chunk = dg[j * self.bb:(j + 1) * self.bb]
                keep = (1 << len(chunk)) - 1
                last = int(j == nb - 1)
                user = TUSER_DGST | ((self.status << TUSER_STATUS_LSB) if last else 0)
                out.append((chunk + bytes(self.bb - len(chunk)), keep, last, user))
        return out


def ref_digest(alg: str, out_len: int, msg: bytes) -> bytes:
    """Digest of msg from hashlib (truncated to out_len, or out_len bytes of a XOF)."""
    name = {"shake128": "shake_128", "shake256": "shake_256"}.get(alg, alg)
    h = hashlib.new(name, msg)
    if alg in tlm.XOF_ALGS:
        return h.digest(out_len)
    return h.digest()[:out_len]
