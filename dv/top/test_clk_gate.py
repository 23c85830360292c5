"""test_clk_gate: idle clock gating of the clusters (cluster page, Idle clock gating; register
map, CG_CTRL and CG_GATED), from the specification:
- FEATURE bit 21 set; CG_CTRL reads 0 after reset; the CG_GATED counter of every present core
  rises while the engine is idle (every cluster gated), those of absent cores read 0;
- CG_CTRL bit 0 set: no counter moves; a write to CG_GATED clears it;
- node-stack scrubbing enabled (SCRUB_CTRL): the clusters' clocks run (no counter moves), and
  idle clusters gate again once it is off;
- light load (one short job on queue 0 at a time with idle gaps, every digest checked): the
  share of gated eclk cycles of all cores is printed (INFO). Jobs offered to gated clusters are
  taken and checked like any other (the scoreboard and every bound checker run throughout)."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge, Timer

from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem
from hce_seq_jobs import HceSeqJobs

REG_FEATURE = 0x018
REG_SCRUB_CTRL = 0x468
ENG_REG_BASE = 0x800
EREG_CG_CTRL = 0x80
EREG_CG_GATED = 0x84
FEAT_CLK_GATE = 21
MAX_CORES = 4


@pyuvm.test()
class test_clk_gate(HceBaseTest):
    SEED = 2121
    MAX_CYCLES = 400_000

    async def gated(self):
        csr = self.env.csr
        return [await csr.read(ENG_REG_BASE + EREG_CG_GATED + 4 * c) for c in range(MAX_CORES)]

    async def eclk_count(self):
        while True:
            await RisingEdge(self.env.dut.eclk)
            self.eclk += 1

    async def body(self):
        env = self.env
        sb = env.sb
        csr = env.csr
        rng = random.Random(self.SEED)
        ncores = self.cfg.num_cores
        self.eclk = 0
        cocotb.start_soon(self.eclk_count())
        feat = await csr.read(REG_FEATURE)
        if not (feat >> FEAT_CLK_GATE) & 1:
            sb.error(f"FEATURE 0x{feat:08x}: bit {FEAT_CLK_GATE} (idle clock gating) clear")
        v = await csr.read(ENG_REG_BASE + EREG_CG_CTRL)
        if v != 0:
            sb.error(f"CG_CTRL after reset 0x{v:08x}, expected 0")
        # Idle engine: every present cluster gated (after its node-stack sweep).
        await Timer(2000, unit="ns")
        g0 = await self.gated()
        await Timer(2000, unit="ns")
        g1 = await self.gated()
        for c in range(MAX_CORES):
            d = g1[c] - g0[c]
            if c < ncores and d < 700:
                sb.error(f"idle engine: core {c} gated {d} eclk in 2 us, expected about 800")
            if c >= ncores and (g0[c] or g1[c]):
                sb.error(f"CG_GATED of absent core {c} reads {g1[c]}, expected 0")
        # Disabled: no counter moves; a write clears.
        await csr.write(ENG_REG_BASE + EREG_CG_CTRL, 1)
        if await csr.read(ENG_REG_BASE + EREG_CG_CTRL) != 1:
            sb.error("CG_CTRL does not read back 1")
        g0 = await self.gated()
        await Timer(1000, unit="ns")
        g1 = await self.gated()
        if g0 != g1:
            sb.error(f"CG_CTRL.disable set: gated counters moved {g0} -> {g1}")
        await csr.write(ENG_REG_BASE + EREG_CG_GATED, 0)
        v = await csr.read(ENG_REG_BASE + EREG_CG_GATED)
        if v != 0:
            sb.error(f"CG_GATED of core 0 after a clear with the gating disabled: {v}")
        await csr.write(ENG_REG_BASE + EREG_CG_CTRL, 0)
        # Node-stack scrubbing keeps the clusters' clocks on.
        await csr.write(REG_SCRUB_CTRL, 1 | 4 << 16)
        await Timer(200, unit="ns")
        g0 = await self.gated()
        await Timer(1000, unit="ns")
        g1 = await self.gated()
        if g0[:ncores] != g1[:ncores]:
            sb.error(f"node-stack scrubbing enabled: gated counters moved {g0} -> {g1}")
        await csr.write(REG_SCRUB_CTRL, 0)
        await Timer(200, unit="ns")
        g0 = await self.gated()
        await Timer(1000, unit="ns")
        g1 = await self.gated()
        for c in range(ncores):
            if g1[c] - g0[c] < 300:
                sb.error(f"scrubbing off again: core {c} gated {g1[c] - g0[c]} eclk in 1 us")
        # Light load: one short job at a time with idle gaps.
        await self.setup_queues([0], sq_log2=2, cq_log2=2)
        n_jobs = 12
        items = []
        for k in range(n_jobs):
            it = HceJobItem(f"light_{k}")
            it.queue = 0
            it.alg = ("sha256", "sha512", "sha3_256", "sha224")[k % 4]
            it.msg = rng.randbytes(rng.randrange(50, 300))
            items.append(it)
        g0 = await self.gated()
        e0 = self.eclk
        await self.run_seqs([HceSeqJobs("light", items=items, rng=rng, max_gap_ns=4000)])
        await self.wait_done()
        g1 = await self.gated()
        cycles = self.eclk - e0
        share = sum(g1[c] - g0[c] for c in range(ncores)) / (ncores * cycles)
        if env.sb.checked_digests != n_jobs:
            sb.error(f"{env.sb.checked_digests} digests checked, {n_jobs} expected")
        self.record_perf(f"gated_share={100 * share:.1f}% eclk={cycles} cores={ncores} "
                         f"jobs={n_jobs}")
        self.logger.info("INFO light load (%d short jobs one at a time, gaps up to 4 us): "
                         "%.1f %% of %d eclk x %d cores gated", n_jobs, 100 * share, cycles,
                         ncores)
        if share <= 0.0:
            sb.error("light load: no cycle gated")
