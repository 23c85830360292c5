"""Shared steps of the midstate tests (test_midstate_parity and the RAM_MIDSTATE rows of
test_reliability_matrix): a monitor of the context-store READ requests of every cluster, the
detail of a midstate STATE_PARITY end, and a placement step that keeps every core but one busy
so that an injection armed into one core's midstate store is taken by the target job.

Context-store READs are counted on the engine-side request ports (hce_eng_top's
cl_ctx_req_valid/ready/cl_ctx_req, read-only probes of hce_top_public.vlt): a restore is one
READ of the metadata word (CTX_W_META) followed by the count and state words."""

from __future__ import annotations

import random
from typing import List, Optional, Tuple

import cocotb
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_seq_bulk import make_item

# hce_ctx_req_t: op[78:77] slot[76:71] widx[70:65] set_valid[64] wdata[63:0]
CTX_REQ_W = 2 + 6 + 6 + 1 + 64
CTX_OP_READ = 0
CTX_W_META = 0               # metadata word of a slot (hce_pkg CTX_W_META)
FILLER_BYTES = 16384


def mid_detail(groups: int, word: int) -> int:
    """Detail of a STATE_PARITY end by the midstate check: halves, lowest word, midstate bit."""
    return ((groups & 0x3) << tlm.DET_PAR_GRP_LSB) | ((word & 0x1F) << tlm.DET_PAR_LANE_LSB) | \
        (1 << tlm.DET_PAR_MID_BIT)


class HceCtxReadMonitor:
    """Counts, per core, the context-store READ requests and the restores (READs of the
    metadata word) taken by the store."""

    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        et = dut.u_eng_top
        self.h_v = et.cl_ctx_req_valid
        self.h_r = et.cl_ctx_req_ready
        self.h_req = et.cl_ctx_req
        self.reads = [0] * cfg.num_cores
        self.restores = [0] * cfg.num_cores
        self.running = False

    def start(self):
        if not self.running:
            self.running = True
            cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    def totals(self) -> Tuple[int, int]:
        """(restores, READs) of all cores so far."""
        return sum(self.restores), sum(self.reads)

    async def _run(self):
        mask = (1 << CTX_REQ_W) - 1
        while self.running:
            await RisingEdge(self.dut.eclk)
            try:
                hs = int(self.h_v.value) & int(self.h_r.value)
                if not hs:
                    continue
                req = int(self.h_req.value)
            except ValueError:
                continue
            for c in range(self.cfg.num_cores):
                if not (hs >> c) & 1:
                    continue
                w = (req >> (CTX_REQ_W * c)) & mask
                if (w >> 77) & 0x3 != CTX_OP_READ:
                    continue
                self.reads[c] += 1
                if (w >> 65) & 0x3F == CTX_W_META:
                    self.restores[c] += 1


async def hold_other_cores(test, rng: random.Random, queues: List[int]
                           ) -> Tuple[Optional[int], list]:
    """Long SHA-512 jobs (both lanes of a core) on every core but one, submitted on the given
    queues; returns (the free core, the fillers) once every filler runs, (None, fillers) when
    they do not spread as expected (reported). One core: (0, [])."""
    ncores = test.cfg.num_cores
    if ncores == 1:
        return 0, []
    fillers = []
    for i in range(ncores - 1):
        it = make_item(rng, queues[i % len(queues)], "sha512", FILLER_BYTES)
        it.out_len = 0
        fillers.append(it)
        await test.env.driver.submit(it)
    cores = set()
    for it in fillers:
        loc = await test.wait_running(it)
        if loc is None:
            return None, fillers
        cores.add(loc[0])
    free = set(range(ncores)) - cores
    if len(free) != 1:
        test.env.sb.error(f"fillers run on cores {sorted(cores)}: not one free core")
        return None, fillers
    return free.pop(), fillers
