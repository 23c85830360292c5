"""CSR key-load helpers of the Abacus-HCE top-level testbench (register map, key registers):
KEY_DATA[0..15] and KEY_CTRL with commit (a load), KEY_ZEROIZE (through the CSR block's
staging register, like a commit), KEY_STATUS and KEY_PENDING (slot valid and pending bits, from
the engine registers), and the read-back rule (KEY_DATA reads 0).

A load writes every KEY_DATA word: the key bytes, and random filler in the bytes at and above
the length, which the key store must not use (a load writes the slot's bytes at and above len
as zero), so the MAC results show it."""

from __future__ import annotations

import random
from typing import List

import hce_tlm as tlm


class HceKeyCsr:

    def __init__(self, csr, rng: random.Random):
        self.csr = csr
        self.rng = rng

    async def load(self, slot: int, key: bytes, policy: int, filler: bool = True,
                   expect_ok: bool = True) -> int:
        """KEY_DATA words, then KEY_CTRL with commit; returns the KEY_CTRL write response."""
        n = len(key)
        padded = bytearray(key) + bytearray(self.rng.randbytes(tlm.KEY_MAX_BYTES - n)
                                            if filler else bytes(tlm.KEY_MAX_BYTES - n))
        for w in range(16):
            word = int.from_bytes(padded[4 * w:4 * w + 4], "little")
            await self.csr.write(tlm.REG_KEY_DATA_BASE + 4 * w, word)
        return await self.csr.write(tlm.REG_KEY_CTRL, tlm.key_ctrl_word(slot, n, policy),
                                    expect_ok=expect_ok)

    async def zeroize(self, slot: int, expect_ok: bool = True) -> int:
        return await self.csr.write(tlm.REG_KEY_ZEROIZE, tlm.key_zeroize_word(slot),
                                    expect_ok=expect_ok)

    async def status(self) -> int:
        return await self.csr.read(tlm.REG_KEY_STATUS) & 0xFFFF

    async def pending(self) -> int:
        return await self.csr.read(tlm.REG_KEY_PENDING) & 0xFFFF

    async def read_back(self) -> List[int]:
        """Every KEY_DATA word as read (each must be 0)."""
        return [await self.csr.read(tlm.REG_KEY_DATA_BASE + 4 * w) for w in range(16)]
