"""The output arbiter with compare channels (hce_out_arb, VERIFY = 1, four cores; doc/units/
verify.rst, Compare unit): a scheduler places jobs on free core-lanes as the dispatcher would
(a verified job's primary and copy on two lanes of different cores in the same cycle, with a
free channel allocated before either run's first word); each stand-in cluster sends its two
lanes' words in bursts, switching lanes only at burst boundaries and starting no burst on a
held lane (vfy_hold_o); a killed lane (vfy_kill_o) ends its run with an ST_ABORTED STATUS word.
Random gaps, output back-pressure and corrupted copies or early error ends. Checks: the words
of an unverified job leave unchanged; a verified job's output and STATUS word follow the model
(vfy_env.model); the copy's words never leave; no burst of one requester interleaves with
another's; every job ends (no deadlock)."""

import random
from dataclasses import dataclass, field, replace
from typing import Dict, List, Optional

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from vfy_env import (CLK_PS, OUT_DATA, OUT_STATUS, ST_ABORTED, ST_DATA_BUS, ST_FAULT, Word,
                     check_job, copy_of, data_stream, model, status_word)

CORES = 4
LANES = 2
JOBS = 300
WORD_BITS = 100  # $bits(hce_out_word_t)


@dataclass
class Run:
    job: int
    lane: int
    words: List[Word]
    pos: int = 0
    start: int = 0          # first cycle it may offer a word (after its channel's allocation)
    killed: bool = False
    aborted: bool = False


@dataclass
class Job:
    job_id: int
    verified: bool
    prm: List[Word]
    cpy: Optional[List[Word]] = None
    lanes: List[tuple] = field(default_factory=list)
    chan: int = -1
    out: List[Word] = field(default_factory=list)
    done: bool = False


def pack_alloc(chan, job_id, pc, pl, cc, cl, tmo):
    v = chan
    v = (v << 4) | job_id
    v = (v << 2) | pc
    v = (v << 1) | pl
    v = (v << 2) | cc
    v = (v << 1) | cl
    v = (v << 24) | tmo
    return v


class Cluster:
    """One stand-in cluster: two lanes, one output port, bursts never interleaved."""

    def __init__(self, core, rng):
        self.core = core
        self.rng = rng
        self.lanes: List[Optional[Run]] = [None, None]
        self.cur: Optional[int] = None   # lane whose burst is open
        self.turn = 0

    def free(self, lane):
        return self.lanes[lane] is None

    def offer(self, hold, cycle):
        """The word this cluster offers in this cycle (lane, word) or None."""
        if self.cur is not None:
            lane = self.cur
        else:
            lane = None
            for k in range(LANES):
                cand = (self.turn + k) % LANES
                r = self.lanes[cand]
                if r is None or r.pos >= len(r.words) or hold[cand] or r.start > cycle:
                    continue
                lane = cand
                break
            if lane is None:
                return None
        r = self.lanes[lane]
        if r.killed and not r.aborted:
            # End the run: its remaining DATA words are dropped, its STATUS is ST_ABORTED.
            r.aborted = True
            # A burst in progress is closed by the STATUS word, as the cluster's is.
            r.words = r.words[:r.pos] + [status_word(r.words[0].job_id, ST_ABORTED)]
        if r.pos >= len(r.words):
            return None
        return lane, r.words[r.pos]

    def taken(self, lane, word):
        r = self.lanes[lane]
        r.pos += 1
        if word.kind == OUT_STATUS or word.burst_end:
            self.cur = None
            self.turn = (lane + 1) % LANES
        else:
            self.cur = lane


@cocotb.test()
async def test_vfy_arb_random(dut):
    rng = random.Random(99)
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, CLK_PS, unit="ps").start(start_high=False))
    dut.cl_valid_i.value = 0
    dut.cl_word_i.value = 0
    dut.sts_valid_i.value = 0
    dut.sts_i.value = 0
    dut.out_ready_i.value = 0
    dut.rew_tgl_i.value = 0
    dut.vfy_alloc_valid_i.value = 0
    dut.vfy_alloc_i.value = 0
    dut.spill_ret_gray_i.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    clusters = [Cluster(c, random.Random(rng.random())) for c in range(CORES)]
    jobs: Dict[int, Job] = {}
    free_ids = list(range(16))
    made = 0
    finished = 0
    offered: List[Optional[tuple]] = [None] * CORES  # (lane, word) held until taken
    last_out: Optional[Word] = None
    counts = {"verified": 0, "plain": 0, "fault": 0, "kills": 0}
    cycle = 0

    def free_lanes():
        return [(c, l) for c in range(CORES) for l in range(LANES) if clusters[c].free(l)]

    while finished < JOBS:
        await FallingEdge(dut.clk_i)
        cycle += 1
        assert cycle < 400_000, f"deadlock: {finished} of {JOBS} jobs finished"
        dut.vfy_alloc_valid_i.value = 0
        busy = int(dut.vfy_busy_o.value)
        hold = int(dut.vfy_hold_o.value)
        kill = int(dut.vfy_kill_o.value)
        # Kills of the previous cycle.
        for c in range(CORES):
            for l in range(LANES):
                if (kill >> (2 * c + l)) & 1:
                    r = clusters[c].lanes[l]
                    assert r is not None, f"kill of idle lane {c}.{l}"
                    r.killed = True
                    counts["kills"] += 1
        # Placement: one job per cycle at most, as the dispatcher loads one per cycle.
        if made < JOBS and free_ids and rng.random() < 0.3:
            fl = free_lanes()
            verified = rng.random() < 0.6
            jid = free_ids[0]
            nw = rng.choice([1, 4, 8, rng.randint(1, 60)])
            prm = data_stream(rng, jid, nw, last_bytes=rng.randint(1, 8),
                              spill_at=rng.randrange(nw) if rng.random() < 0.1 else None)
            if verified:
                chans = [k for k in range(CORES) if not (busy >> k) & 1]
                pairs = [(a, b) for a in fl for b in fl if a[0] != b[0]]
                if chans and pairs:
                    (pc, pl), (cc, cl) = rng.choice(pairs)
                    cpy = copy_of(rng, prm, core=cc)
                    u = rng.random()
                    if u < 0.25:
                        k = rng.choice([i for i, w in enumerate(prm) if w.kind == OUT_DATA])
                        cpy[k] = replace(cpy[k], data=cpy[k].data ^ (1 << rng.randrange(
                            8 * cpy[k].nbytes if not cpy[k].spill_hdr else 48)))
                    elif u < 0.32:
                        k = rng.randrange(len(prm) - 1)
                        prm = prm[:k] + [status_word(jid, ST_DATA_BUS)]
                        cpy = cpy[:k] + [status_word(jid, ST_DATA_BUS)]
                    job = Job(jid, True, prm, cpy, [(pc, pl), (cc, cl)], chans[0])
                    dut.vfy_alloc_i.value = pack_alloc(chans[0], jid, pc, pl, cc, cl, 0)
                    dut.vfy_alloc_valid_i.value = 1
                    clusters[pc].lanes[pl] = Run(jid, pl, list(prm), start=cycle + 1)
                    clusters[cc].lanes[cl] = Run(jid, cl, list(cpy),
                                                 start=cycle + 1 + rng.randint(0, 6))
                    jobs[jid] = job
                    free_ids.pop(0)
                    made += 1
                    counts["verified"] += 1
            elif fl:
                c, l = rng.choice(fl)
                jobs[jid] = Job(jid, False, prm, None, [(c, l)])
                clusters[c].lanes[l] = Run(jid, l, list(prm))
                free_ids.pop(0)
                made += 1
                counts["plain"] += 1
        # Cluster offers (a stalled offer stays).
        valid = 0
        words = 0
        for c in range(CORES):
            if offered[c] is None:
                o = clusters[c].offer([(hold >> (2 * c + l)) & 1 for l in range(LANES)], cycle)
                offered[c] = o if (o is not None and rng.random() >= 0.15) else None
            if offered[c] is not None:
                valid |= 1 << c
                words |= offered[c][1].pack() << (WORD_BITS * c)
        dut.cl_valid_i.value = valid
        dut.cl_word_i.value = words
        dut.out_ready_i.value = int(rng.random() >= 0.3)
        # Spill credits: this bench's write DMA returns a spill burst's BRESP in the cycle after
        # its header passed (the Gray count of the arbiter's own header count), so no core
        # reaches its SPILL_CREDITS; the credit itself is tested with the write DMA.
        sent = int(dut.spill_sent_q.value)
        ret = 0
        for c in range(CORES):
            n = (sent >> (3 * c)) & 7
            ret |= (n ^ (n >> 1)) << (3 * c)
        dut.spill_ret_gray_i.value = ret
        await ReadOnly()
        ready = int(dut.cl_ready_o.value)
        out = None
        if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
            out = Word.unpack(int(dut.out_o.value))
        await RisingEdge(dut.clk_i)
        for c in range(CORES):
            if (valid >> c) & 1 and (ready >> c) & 1:
                lane, w = offered[c]
                clusters[c].taken(lane, w)
                offered[c] = None
        if out is not None:
            if last_out is not None and last_out.kind == OUT_DATA and not last_out.burst_end:
                assert out.job_id == last_out.job_id, \
                    f"bursts of two jobs interleaved: {last_out} then {out}, cycle {cycle}"
            last_out = out
            job = jobs[out.job_id]
            assert not job.done, f"word of finished job {out.job_id}"
            job.out.append(out)
            if out.kind == OUT_STATUS:
                job.done = True
                tag = f"job {out.job_id} ({'verified' if job.verified else 'plain'})"
                if job.verified:
                    check_job(tag, model(job.prm, job.cpy), job.out, job.prm)
                    if out.status == ST_FAULT:
                        counts["fault"] += 1
                else:
                    assert job.out == job.prm, f"{tag}: words changed"
                for c, l in job.lanes:
                    r = clusters[c].lanes[l]
                    assert r is not None and r.pos == len(r.words), \
                        f"{tag}: lane {c}.{l} not finished at the job's STATUS word"
                    clusters[c].lanes[l] = None
                del jobs[out.job_id]
                free_ids.append(out.job_id)
                finished += 1
    dut._log.info("jobs: %s in %d cycles", counts, cycle)
    assert counts["fault"] > 20 and counts["plain"] > 50 and counts["kills"] > 10
    _ = ST_ABORTED
