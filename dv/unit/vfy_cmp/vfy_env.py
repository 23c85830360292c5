"""Environment of the verify compare channel bench (hce_vfy_cmp, written from doc/units/verify.rst,
Compare unit): word packing of hce_out_word_t, one lane driver per run (bursts started only
while the side has room, gaps inside bursts, a kill ends the run with an ST_ABORTED STATUS
word), an output sink with random back-pressure, and the model of the compare rules that gives
each job's expected STATUS word and the bound on the words that may leave.
Inputs are written after the falling edge and outputs sampled in the read-only phase of the
same cycle, so each handshake seen is the one at the next rising edge."""

from __future__ import annotations

import random
from dataclasses import dataclass, field, replace
from typing import List, Optional, Tuple

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLK_PS = 2500
OUT_BURST_WORDS = 16
ADDR_W = 48
ST_OK = 0x00
ST_DATA_BUS = 0x04
ST_DATA_ECC = 0x05
ST_KEY_ZEROIZED = 0x0C
ST_ABORTED = 0x0F
ST_FAULT = 0x12
KIND_DATA, KIND_FLAGS, KIND_TIMEOUT = 0, 1, 2
OUT_DATA, OUT_STATUS = 0, 1


@dataclass
class Word:
    kind: int = OUT_DATA
    job_id: int = 0
    data: int = 0
    nbytes: int = 8
    burst_end: int = 0
    spill: int = 0
    spill_hdr: int = 0
    status: int = 0
    detail: int = 0

    def pack(self) -> int:
        # hce_out_word_t from the MSB: kind, job_id[3:0], data[63:0], nbytes[3:0], burst_end,
        # spill, spill_hdr, status[7:0], detail[15:0]
        v = self.kind
        v = (v << 4) | self.job_id
        v = (v << 64) | self.data
        v = (v << 4) | self.nbytes
        v = (v << 1) | self.burst_end
        v = (v << 1) | self.spill
        v = (v << 1) | self.spill_hdr
        v = (v << 8) | self.status
        v = (v << 16) | self.detail
        return v

    @staticmethod
    def unpack(v: int) -> "Word":
        w = Word()
        w.detail = v & 0xFFFF
        v >>= 16
        w.status = v & 0xFF
        v >>= 8
        w.spill_hdr = v & 1
        v >>= 1
        w.spill = v & 1
        v >>= 1
        w.burst_end = v & 1
        v >>= 1
        w.nbytes = v & 0xF
        v >>= 4
        w.data = v & ((1 << 64) - 1)
        v >>= 64
        w.job_id = v & 0xF
        v >>= 4
        w.kind = v & 1
        return w

    def valid_mask(self) -> int:
        if self.spill_hdr:
            return ((1 << 64) - 1) & ~(3 << ADDR_W)
        return (1 << (8 * self.nbytes)) - 1


def status_word(job_id: int, status: int = ST_OK, detail: int = 0) -> Word:
    return Word(kind=OUT_STATUS, job_id=job_id, nbytes=0, burst_end=1, status=status,
                detail=detail)


def data_stream(rng: random.Random, job_id: int, n_words: int, last_bytes: int = 8,
                spill_at: Optional[int] = None, core: int = 0) -> List[Word]:
    """n_words DATA words cut into bursts of 1..16 words, a spill burst (header and 8 words)
    before word spill_at if given, then an ST_OK STATUS word."""
    words: List[Word] = []
    i = 0
    while i < n_words:
        if spill_at is not None and i == spill_at:
            addr = rng.getrandbits(42) << 6
            words.append(Word(job_id=job_id, data=addr | (core << ADDR_W), nbytes=8, spill=1,
                              spill_hdr=1))
            for k in range(8):
                words.append(Word(job_id=job_id, data=rng.getrandbits(64), nbytes=8, spill=1,
                                  burst_end=int(k == 7)))
            spill_at = None
        blen = min(rng.randint(1, OUT_BURST_WORDS), n_words - i)
        for k in range(blen):
            nb = last_bytes if (i + k == n_words - 1) else 8
            words.append(Word(job_id=job_id, data=rng.getrandbits(64), nbytes=nb,
                              burst_end=int(k == blen - 1)))
        i += blen
    words.append(status_word(job_id))
    return words


def copy_of(rng: random.Random, words: List[Word], core: int = 1) -> List[Word]:
    """The copy's words: equal to the primary's, with random bytes above nbytes and its own
    core in spill headers (neither is compared)."""
    out = []
    for w in words:
        c = replace(w)
        if c.kind == OUT_DATA:
            if c.spill_hdr:
                c.data = (c.data & ~(3 << ADDR_W)) | (core << ADDR_W)
            else:
                c.data = (c.data & c.valid_mask()) | (rng.getrandbits(64) & ~c.valid_mask())
        out.append(c)
    return out


@dataclass
class Expect:
    """Expected end of a job by the rules of the Compare unit section."""
    statuses: List[Tuple[int, int]]   # acceptable (status, detail) of the job's STATUS word
    full: bool                        # every primary word leaves (matched end)
    max_data: int                     # early end: at most this many DATA words leave


def model(prm: List[Word], cpy: List[Word]) -> Expect:
    """Walks the compare position k; the first position where a run has a non-OK STATUS word,
    the two words differ, or both are ST_OK STATUS words decides the end."""
    idx = 0          # DATA words matched
    burst_start = 0  # index after the last matched burst end
    k = 0
    while True:
        p = prm[k] if k < len(prm) else None
        c = cpy[k] if k < len(cpy) else None
        p_err = p is not None and p.kind == OUT_STATUS and p.status != ST_OK
        c_err = c is not None and c.kind == OUT_STATUS and c.status != ST_OK
        if p_err or c_err:
            sts = []
            if p_err:
                sts.append((p.status, p.detail))
            if c_err:
                sts.append((c.status, c.detail))
            return Expect(sts, False, burst_start)
        assert p is not None and c is not None, "streams end with a STATUS word"
        if p.kind == OUT_STATUS and c.kind == OUT_STATUS:
            return Expect([(p.status, p.detail)], True, len(prm))
        flags_eq = (p.kind, p.nbytes, p.burst_end, p.spill, p.spill_hdr) == \
            (c.kind, c.nbytes, c.burst_end, c.spill, c.spill_hdr)
        if not flags_eq:
            return Expect([(ST_FAULT, (KIND_FLAGS << 12) | (idx & 0xFFF))], False, burst_start)
        if (p.data ^ c.data) & p.valid_mask():
            return Expect([(ST_FAULT, (KIND_DATA << 12) | (idx & 0xFFF))], False, burst_start)
        idx += 1
        k += 1
        if p.burst_end:
            burst_start = k


class Lane:
    """One run's output port: bursts start only while room is high; a kill drops the run's
    remaining DATA words and sends an ST_ABORTED STATUS word unless its STATUS word was sent."""

    def __init__(self, dut, prefix: str, rng: random.Random, gap: float):
        self.dut = dut
        self.valid = getattr(dut, f"{prefix}_valid_i")
        self.ready = getattr(dut, f"{prefix}_ready_o")
        self.word = getattr(dut, f"{prefix}_word_i")
        self.room = getattr(dut, f"{prefix}_room_o")
        self.kill = getattr(dut, f"kill_{prefix}_o")
        self.rng = rng
        self.gap = gap
        self.killed = 0
        self.valid.value = 0
        self.word.value = 0

    async def watch_kill(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if int(self.kill.value):
                self.killed += 1

    async def run(self, words: List[Word], stall_after: Optional[int] = None):
        """Sends words; with stall_after, sends nothing after that many words until killed."""
        dut = self.dut
        i = 0
        in_burst = False
        aborted = False
        while i < len(words):
            await FallingEdge(dut.clk_i)
            if self.killed and not aborted:
                aborted = True
                words = words[:i] + [status_word(words[0].job_id, ST_ABORTED)]
            if stall_after is not None and i >= stall_after and not aborted:
                self.valid.value = 0
                continue
            if not in_burst and not int(self.room.value):
                self.valid.value = 0
                continue
            if self.rng.random() < self.gap:
                self.valid.value = 0
                continue
            w = words[i]
            self.word.value = w.pack()
            self.valid.value = 1
            while True:
                await ReadOnly()
                rdy = int(self.ready.value)
                await RisingEdge(dut.clk_i)
                if rdy:
                    break
                await FallingEdge(dut.clk_i)
            i += 1
            in_burst = (w.kind == OUT_DATA) and not w.burst_end
        await FallingEdge(dut.clk_i)
        self.valid.value = 0


class Env:
    def __init__(self, dut, seed: int, gap: float = 0.2, back: float = 0.3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.gap = gap
        self.back = back
        self.out: List[Word] = []
        self.faults: List[int] = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLK_PS, unit="ps").start(start_high=False))
        dut.alloc_i.value = 0
        dut.alloc_job_id_i.value = 0
        dut.alloc_tmo_i.value = 0
        dut.out_ready_i.value = 0
        self.prm = Lane(dut, "prm", random.Random(self.rng.random()), self.gap)
        self.cpy = Lane(dut, "cpy", random.Random(self.rng.random()), self.gap)
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self._sink())
        cocotb.start_soon(self._faults())
        cocotb.start_soon(self.prm.watch_kill())
        cocotb.start_soon(self.cpy.watch_kill())

    async def _sink(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            dut.out_ready_i.value = int(self.rng.random() >= self.back)
            await ReadOnly()
            if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
                self.out.append(Word.unpack(int(dut.out_o.value)))

    async def _faults(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.fault_valid_o.value):
                self.faults.append(int(dut.fault_detail_o.value))

    async def job(self, job_id: int, prm: List[Word], cpy: List[Word], tmo: int = 0,
                  prm_stall: Optional[int] = None, cpy_stall: Optional[int] = None,
                  copy_delay: int = 2, limit: int = 20000) -> List[Word]:
        """Allocates the channel, runs both lanes (the copy copy_delay cycles later) and returns
        the words that left for this job, its STATUS word last."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        while True:
            await ReadOnly()
            busy = int(dut.busy_o.value)
            await FallingEdge(dut.clk_i)
            if not busy:
                break
        dut.alloc_i.value = 1
        dut.alloc_job_id_i.value = job_id
        dut.alloc_tmo_i.value = tmo
        await FallingEdge(dut.clk_i)
        dut.alloc_i.value = 0
        start = len(self.out)
        self.prm.killed = 0
        self.cpy.killed = 0
        tp = cocotb.start_soon(self.prm.run(prm, prm_stall))
        for _ in range(copy_delay):
            await RisingEdge(dut.clk_i)
        tc = cocotb.start_soon(self.cpy.run(cpy, cpy_stall))
        cycles = 0
        while not (len(self.out) > start and self.out[-1].kind == OUT_STATUS):
            await RisingEdge(dut.clk_i)
            cycles += 1
            assert cycles < limit, f"job {job_id}: no STATUS word after {limit} cycles"
        await tp
        await tc
        return self.out[start:]


def check_job(tag: str, exp: Expect, got: List[Word], prm: List[Word]):
    """The words that left: the whole primary stream (matched end), or a prefix of the
    primary's DATA words no longer than max_data and then one STATUS word of exp.statuses."""
    assert got, f"{tag}: nothing left the channel"
    sts = got[-1]
    body = got[:-1]
    assert sts.kind == OUT_STATUS, f"{tag}: last word is not a STATUS word"
    assert all(w.kind == OUT_DATA for w in body), f"{tag}: STATUS word before the end"
    assert (sts.status, sts.detail) in exp.statuses, \
        f"{tag}: STATUS {sts.status:#x}/{sts.detail:#x}, expected one of " \
        f"{[(hex(s), hex(d)) for s, d in exp.statuses]}"
    assert sts.job_id == prm[0].job_id, f"{tag}: STATUS word of job {sts.job_id}"
    if exp.full:
        assert len(body) == len(prm) - 1, f"{tag}: {len(body)} of {len(prm) - 1} words left"
    else:
        assert len(body) <= exp.max_data, \
            f"{tag}: {len(body)} words left, at most {exp.max_data} (burst before the end)"
    for i, w in enumerate(body):
        assert w == prm[i], f"{tag}: word {i} is not the primary's"
