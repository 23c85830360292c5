"""Memory agent of the Abacus-HCE top-level testbench: the engine's AXI4 memory (HceAxiMem,
built on cocotbext-axi's Memory and channel drivers) plus a bump allocator for the buffers
that software places in it."""

from __future__ import annotations

import random

from cocotbext.axi import AxiBus
from pyuvm import uvm_component

from hce_axi_mem import HceAxiMem

GUARD_BYTE = 0xA5  # pattern around and inside destination buffers before a job runs


class HceMemAgent(uvm_component):
    """Owns the AXI memory and the address allocator."""

    def build_phase(self):
        self.mem = None
        self.rng = random.Random(0)
        self.next_addr = 0
        self.limit = 0

    def attach(self, dut, period_ps: int, rng: random.Random, region_base: int):
        self.rng = rng
        self.mem = HceAxiMem(AxiBus.from_prefix(dut, "m_axi"), dut.aclk, period_ps, rng,
                             log=self.logger)
        self.set_region(region_base)

    def set_region(self, base: int, size: int = 1 << 30):
        self.next_addr = base
        self.limit = base + size

    def alloc(self, nbytes: int, align: int = 64, offset: int = 0, gap: int = None) -> int:
        """Address of a fresh buffer: aligned to align, plus offset, after a random gap."""
        if gap is None:
            gap = self.rng.choice((0, 64, 128, 4096 - 64, 200))
        a = self.next_addr + gap
        a += (-a) % align
        a += offset
        self.next_addr = a + max(nbytes, 1)
        assert self.next_addr < self.limit, "test memory region exhausted"
        return a

    def write(self, addr: int, data: bytes):
        self.mem.write(addr, data)

    def read(self, addr: int, n: int) -> bytes:
        return bytes(self.mem.read(addr, n))

    def fill(self, addr: int, n: int, byte: int = GUARD_BYTE):
        self.mem.write(addr, bytes([byte]) * n)
