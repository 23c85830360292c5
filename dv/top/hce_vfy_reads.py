"""Source-read monitor of the verify tests: counts the AR bursts that touch each job's source
buffer and, when asked, overwrites the bytes of each source burst with new random bytes once
the memory has sent that burst's last R beat. With one read stream a verified job reads every
source byte once (one AR per 16-beat block the buffer spans) and hashes the bytes read before
the overwrite; a second read of the source would see the new bytes."""

import random

import cocotb
from cocotb.triggers import RisingEdge

BLOCK_BYTES = 256   # a 16-beat burst of the 128-bit bus: the read DMA splits at these blocks


class HceVfyReads:

    def __init__(self, env, rewrite: bool, seed: int):
        self.mem = env.mem_agent.mem
        self.ma = env.mem_agent
        self.clock = env.dut.aclk
        self.rewrite = rewrite
        self.rng = random.Random(seed)
        self.srcs = []          # (lo, hi, item)
        self.ars = {}           # id(item) -> AR bursts that touched its source
        self.rewritten = 0
        self.mem.read_callbacks.append(self._on_ar)

    def watch(self, item):
        d = item.expect.desc
        if d.src_len:
            self.srcs.append((d.src_addr, d.src_addr + d.src_len, item))
            self.ars[id(item)] = 0

    @staticmethod
    def blocks(item) -> int:
        d = item.expect.desc
        if not d.src_len:
            return 0
        return (d.src_addr + d.src_len - 1) // BLOCK_BYTES - d.src_addr // BLOCK_BYTES + 1

    def _on_ar(self, arid, addr, beats, now):
        bb = self.mem.beat_bytes
        lo = addr - addr % bb
        hi = lo + beats * bb
        for slo, shi, item in self.srcs:
            if lo < shi and slo < hi:
                self.ars[id(item)] += 1
                if self.rewrite:
                    burst = self.mem._rd_pending[-1]
                    cocotb.start_soon(self._rewrite_after(burst, max(lo, slo), min(hi, shi)))

    async def _rewrite_after(self, burst, lo, hi):
        while burst in self.mem._rd_pending:
            await RisingEdge(self.clock)
        # The last beat has left the R queue's model side; two more cycles put it on the bus.
        for _ in range(2):
            await RisingEdge(self.clock)
        self.ma.write(lo, self.rng.randbytes(hi - lo))
        self.rewritten += 1

    def check(self, sb, items):
        """Every source block of every item read exactly once."""
        for it in items:
            want = self.blocks(it)
            got = self.ars.get(id(it), 0)
            if got != want:
                sb.error(f"{it.expect.describe()}: {got} source bursts read, {want} expected "
                         "(one read stream: each block once)")
