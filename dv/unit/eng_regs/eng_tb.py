"""Environment of the engine-register unit tests: a CSR port driver, pulse drivers for the RAS
event sources and the job events, and a model of the RAS event collector and of the counters
written from the unit pages (doc/units/dispatcher.rst, engine registers and RAS event
collector; doc/registers.rst, the engine block).

Model rules: each source k of the collector has its own FIFO of SRC_DEPTH entries and the
collector's output skid buffer holds two words; with the output held (out_ready_i low) an event
of source k is lost (drop_o[k], counted once in RAS_DROPPED) exactly when source k's FIFO holds
SRC_DEPTH words. RAS_DROPPED [23:0] is the saturating count of lost events, bits 30:24 the sticky
bits of sources 0..6 (state bank 0..3, context store, context-store scrub, retry), bit 31 any
key-store or node-stack source (7..16); a write clears all (the events of the clearing cycle
stay). JOBS_DONE counts STATUS words whose status is not ST_RETRY; a write clears it. Every
collector output word is checked against the source's events in order (RAM id, core, flags,
address)."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

NUM_CORES = int(os.environ.get("HCE_NUM_CORES", "4"))
MAX_CORES = 4
NUM_SRC = 4 * MAX_CORES + 5
SRC_DEPTH = 4
SKID = 2
CLK_PS = 2500
ENG_BASE = 0x800
EREG_JOBS_IN, EREG_JOBS_DONE, EREG_JOBS_ABORTED, EREG_RAS_DROPPED = 0x18, 0x1C, 0x20, 0x24
EREG_CG_CTRL, EREG_CG_GATED = 0x80, 0x84
ST_OK, ST_RETRY, ST_DATA_ECC = 0x00, 0x7F, 0x03
RAM_CTX, RAM_KEY, RAM_NODE_STACK, RAM_STATE_BANK, RAM_MIDSTATE = 2, 3, 4, 5, 6
EVT_W = 18
CORE_W = 2

SRC_CTX, SRC_CTX_SCRUB, SRC_RETRY, SRC_KEY, SRC_KEY_SCRUB = 4, 5, 6, 7, 8
SRC_STACK, SRC_STACK_SCRUB, SRC_MID = 9, 13, 17


def evt_word(corr, uncorr, addr):
    return (corr << 17) | (uncorr << 16) | (addr & 0xFFFF)


def ras_word(ram, core, evt):
    return (ram << (CORE_W + EVT_W)) | (core << EVT_W) | evt


def present_sources():
    """Source indexes the build has (cores at or above NUM_CORES are absent)."""
    out = list(range(NUM_CORES)) + [SRC_CTX, SRC_CTX_SCRUB, SRC_RETRY, SRC_KEY, SRC_KEY_SCRUB]
    out += [SRC_STACK + c for c in range(NUM_CORES)]
    out += [SRC_STACK_SCRUB + c for c in range(NUM_CORES)]
    out += [SRC_MID + c for c in range(NUM_CORES)]
    return out


def expected_word(src, addr, corr=0, uncorr=1):
    """The collector's output word for an event of source src."""
    if src < MAX_CORES:
        return ras_word(RAM_STATE_BANK, src, evt_word(corr, uncorr, addr))
    if src == SRC_CTX:
        return ras_word(RAM_CTX, 0, evt_word(corr, uncorr, addr))
    if src == SRC_CTX_SCRUB:
        return ras_word(RAM_CTX, 0, evt_word(0, 0, addr))
    if src == SRC_RETRY:
        return ras_word(RAM_STATE_BANK, 1, evt_word(1, 0, addr))
    if src == SRC_KEY:
        return ras_word(RAM_KEY, 0, evt_word(corr, uncorr, addr))
    if src == SRC_KEY_SCRUB:
        return ras_word(RAM_KEY, 0, evt_word(0, 0, addr))
    if src < SRC_STACK_SCRUB:
        return ras_word(RAM_NODE_STACK, src - SRC_STACK, evt_word(corr, uncorr, addr))
    if src < SRC_MID:
        return ras_word(RAM_NODE_STACK, src - SRC_STACK_SCRUB, evt_word(0, 0, addr))
    return ras_word(RAM_MIDSTATE, src - SRC_MID, evt_word(corr, uncorr, addr))


class EngEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.fifo = {k: 0 for k in range(NUM_SRC)}  # words held per source (model)
        self.skid = 0
        self.expect = {k: [] for k in range(NUM_SRC)}  # words per source, in order
        self.dropped = 0
        self.sticky = 0
        self.drops_seen = [0] * NUM_SRC
        self.out_words = []
        self.jobs_done = 0
        self.out_ready = 0

    async def start(self):
        dut = self.dut
        for sig in (dut.req_valid_i, dut.req_i, dut.rsp_ready_i, dut.job_taken_i,
                    dut.job_aborted_i, dut.done_valid_i, dut.done_status_i, dut.par_evt_i,
                    dut.ctx_evt_i, dut.ctx_scrub_valid_i, dut.ctx_scrub_addr_i,
                    dut.retry_evt_valid_i, dut.retry_evt_i, dut.key_evt_i,
                    dut.key_scrub_valid_i, dut.key_scrub_addr_i, dut.stack_evt_i,
                    dut.stack_scrub_valid_i, dut.stack_scrub_addr_i, dut.mid_evt_i,
                    dut.out_ready_i, dut.cg_gated_i, dut.vfy_fault_valid_i, dut.vfy_fault_i,
                    dut.disp_issue_pending_i, dut.disp_bad_job_id_i, dut.disp_win_count_i,
                    dut.disp_win_valid_i, dut.disp_win_running_i, dut.disp_lane_assigned_i,
                    dut.cl_lane_busy_i, dut.cl_lane_sha256_i, dut.ctx_slot_valid_i,
                    dut.key_slot_valid_i, dut.key_slot_pending_i):
            sig.value = 0
        dut.disp_idle_i.value = 1  # an idle dispatcher
        dut.rst_ni.value = 0
        await Timer(CLK_PS, unit="ps")
        cocotb.start_soon(Clock(dut.clk_i, CLK_PS, unit="ps").start())
        cocotb.start_soon(self.monitor())
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk_i)

    async def monitor(self):
        """Every cycle, before its rising edge (inputs change at the falling edge): drop
        pulses and the output words taken at that edge."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_ni.value):
                continue
            drop = int(dut.drop_o.value)
            for k in range(NUM_SRC):
                if (drop >> k) & 1:
                    self.drops_seen[k] += 1
            if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
                self.out_words.append(int(dut.out_o.value))

    # -- CSR --------------------------------------------------------------------------------
    async def csr(self, off, write=False, wdata=0, wstrb=0xF):
        """One access: the request is taken at the edge after a cycle with ready high (seen
        before that edge); the response is taken at the first edge with it valid."""
        dut = self.dut
        addr = ENG_BASE + off
        await FallingEdge(dut.clk_i)
        dut.req_valid_i.value = 1
        dut.req_i.value = (addr << 37) | (int(write) << 36) | ((wdata & 0xFFFFFFFF) << 4) | wstrb
        dut.rsp_ready_i.value = 1
        for _ in range(50):
            await ReadOnly()
            ready = int(dut.req_ready_o.value)
            await RisingEdge(dut.clk_i)
            if ready:
                break
        else:
            raise AssertionError(f"request to 0x{addr:03x} not taken")
        await FallingEdge(dut.clk_i)
        dut.req_valid_i.value = 0
        for _ in range(20):
            await ReadOnly()
            if int(dut.rsp_valid_o.value):
                rsp = int(dut.rsp_o.value)
                await RisingEdge(dut.clk_i)
                return rsp >> 1, rsp & 1
            await RisingEdge(dut.clk_i)
            await FallingEdge(dut.clk_i)
        raise AssertionError(f"no CSR response to 0x{addr:03x}")

    async def read(self, off):
        data, err = await self.csr(off)
        assert not err, f"SLVERR on a read of 0x{off:02x}"
        return data

    async def write(self, off, value):
        _, err = await self.csr(off, True, value)
        assert not err, f"SLVERR on a write of 0x{off:02x}"

    # -- event pulses ------------------------------------------------------------------------
    def _drive_src(self, src, addr, on):
        dut = self.dut
        e = evt_word(0, 1, addr) if on else 0
        if src < MAX_CORES:
            dut.par_evt_i.value = e << (EVT_W * src)
        elif src == SRC_CTX:
            dut.ctx_evt_i.value = e
        elif src == SRC_CTX_SCRUB:
            dut.ctx_scrub_valid_i.value = int(on)
            dut.ctx_scrub_addr_i.value = addr if on else 0
        elif src == SRC_RETRY:
            dut.retry_evt_valid_i.value = int(on)
            dut.retry_evt_i.value = ras_word(RAM_STATE_BANK, 1, evt_word(1, 0, addr)) if on else 0
        elif src == SRC_KEY:
            dut.key_evt_i.value = e
        elif src == SRC_KEY_SCRUB:
            dut.key_scrub_valid_i.value = int(on)
            dut.key_scrub_addr_i.value = addr if on else 0
        elif src < SRC_STACK_SCRUB:
            dut.stack_evt_i.value = e << (EVT_W * (src - SRC_STACK))
        elif src >= SRC_MID:
            dut.mid_evt_i.value = e << (EVT_W * (src - SRC_MID))
        else:
            c = src - SRC_STACK_SCRUB
            dut.stack_scrub_valid_i.value = (1 << c) if on else 0
            dut.stack_scrub_addr_i.value = (addr << (16 * c)) if on else 0

    async def pulses(self, src, n):
        """n events of source src on consecutive cycles (the model decides each drop)."""
        for i in range(n):
            await FallingEdge(self.dut.clk_i)
            addr = self.rng.randrange(1 << 16)
            self._drive_src(src, addr, True)
            if self.fifo[src] < SRC_DEPTH:
                self.fifo[src] += 1
                self.expect[src].append(expected_word(src, addr))
            else:
                self.dropped += 1
                self.sticky |= 1 << src
        await FallingEdge(self.dut.clk_i)
        self._drive_src(src, 0, False)

    async def done_pulses(self, statuses):
        dut = self.dut
        for st in statuses:
            await FallingEdge(dut.clk_i)
            dut.done_valid_i.value = 1
            dut.done_status_i.value = st
            if st != ST_RETRY:
                self.jobs_done += 1
        await FallingEdge(dut.clk_i)
        dut.done_valid_i.value = 0

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk_i)

    def ras_dropped_model(self):
        low = 0
        for k in range(7):
            if (self.sticky >> k) & 1:
                low |= 1 << (24 + k)
        any_hi = any((self.sticky >> k) & 1 for k in range(7, NUM_SRC))
        return (int(any_hi) << 31) | low | min(self.dropped, 0xFFFFFF)
