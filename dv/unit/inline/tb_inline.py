"""Environment of the inline-unit bench: stream driver, engine stand-in and output scoreboard.

The expected output of every packet is formed from the specification (doc/units/inline.rst)
and the packet as it was sent; digests come from hashlib. The engine stand-in takes the job
offers, issues read commands on free streams, hashes the bytes it reads with hashlib and
returns the digest and STATUS words; it checks that the bytes it read are the packet's kept
bytes, in order.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import convert, get_sim_time
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from inline_defs import *  # noqa: F401,F403 (constants re-exported to the tests)
from inline_defs import (APPEND, BB, DEPTH, NUM_STREAMS, PKTS, PROF_W, RECORD, ST_ABORTED,
                         ST_DATA_ECC, ST_OK, ST_PACKET_TOO_LONG, ST_STREAM_TID, digest)
from inline_packet import Packet, make_beats  # noqa: F401 (re-exported)
from inline_profile import Profile  # noqa: F401 (re-exported)

CLK_NS = 2                   # aclk period


class InlineEnv:
    """Drivers, engine stand-in and scoreboard around one hce_inline instance."""

    def __init__(self, dut, seed=1, s_valid_prob=0.8, m_ready_prob=0.8, rd_ready_prob=0.8,
                 job_ready_prob=0.5, dg_gap_prob=0.2):
        self.dut = dut
        self.rng = random.Random(seed)
        self.s_valid_prob = s_valid_prob
        self.m_ready_prob = m_ready_prob
        self.rd_ready_prob = rd_ready_prob
        self.job_ready_prob = job_ready_prob
        self.dg_gap_prob = dg_gap_prob
        self.profiles = [Profile(enable=0) for _ in range(16)]
        self.sent = []           # packets in arrival order
        self.tx_queue = []
        self.out_idx = 0         # next packet expected on m_axis
        self.slot_serial = {}    # packet-table index -> packet serial (at allocation)
        self.stream_busy = [False] * NUM_STREAMS
        self.cmd_queue = []
        self.dg_jobs = []        # word lists waiting for the digest port
        self.stream_rx = [[] for _ in range(NUM_STREAMS)]
        self.stream_job = [None] * NUM_STREAMS
        self.jobs = 0
        self.open_jobs = 0
        self.engine_halt = False
        self.errors = []
        self.err_records = []
        self.ecc_corr = 0
        self.ecc_uncorr = 0
        self.out_beats = []
        self.serial = 0
        self.epoch = 0               # engine-only resets so far
        self.job_delay = (0, 30)     # cycles from a job's take to its read command
        self.job_err_prob = 0.0      # share of jobs the engine stand-in ends with a key error
        self.job_err_statuses = (0x0A, 0x0B, 0x0C)  # KEY_EMPTY, KEY_POLICY, KEY_ZEROIZED
        self.capture_only = False    # collect output beats without checking them
        self.delivered = set()       # packet serials whose STATUS word reached the unit
        self.taken = set()           # packet serials whose job was taken
        # s_axis transfers: (time in simulator steps, packet serial, beat index, eng_busy_i,
        # enable_i), the inputs as sampled at the transfer's clock edge.
        self.s_takes = []
        self.clk_steps = 0           # aclk period in simulator steps
        self.allocs = 0              # packet-table entries allocated
        # m_axis_tready is held low once this many packets have left (None: no limit), so a
        # test can let out whole packets only.
        self.out_limit = None

    # ------------------------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLK_NS, unit="ns").start())
        self.clk_steps = int(convert(CLK_NS, "ns", to="step"))
        dut.rst_ni.value = 0
        dut.s_axis_tvalid_i.value = 0
        dut.s_axis_tdata_i.value = 0
        dut.s_axis_tkeep_i.value = 0
        dut.s_axis_tlast_i.value = 0
        dut.s_axis_tid_i.value = 0
        dut.m_axis_tready_i.value = 0
        dut.prof_i.value = 0
        dut.enable_i.value = 0
        dut.flush_i.value = 0
        dut.eng_abort_i.value = 0
        dut.eng_busy_i.value = 0
        dut.eng_cut_i.value = 0
        dut.q_halted_i.value = 0
        dut.job_ready_i.value = 0
        dut.cmd_valid_i.value = 0
        dut.cmd_i.value = 0
        dut.out_ready_i.value = 0
        dut.dg_valid_i.value = 0
        dut.dg_pkt_i.value = 0
        dut.dg_word_i.value = 0
        dut.scrub_i.value = 0
        dut.inj_i.value = 0
        await ClockCycles(dut.clk_i, 5)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)
        for coro in (self._tx(), self._rx(), self._jobs(), self._cmds(), self._streams(),
                     self._dg(), self._mon()):
            cocotb.start_soon(coro)
        # The buffer's init sweep writes every word once before the input opens.
        dut.enable_i.value = 1

    def set_profile(self, tid, prof):
        self.profiles[tid] = prof
        v = 0
        for i, p in enumerate(self.profiles):
            v |= p.bits() << (PROF_W * i)
        self.dut.prof_i.value = v

    # ------------------------------------------------------------------------------------------
    def send(self, tid, nbytes=None, beats=None, null_prob=0.2):
        """Queue one packet and form its expected result from the specification."""
        if beats is None:
            beats = make_beats(nbytes, null_prob=null_prob, rng=self.rng)
        pkt = Packet(self.serial, tid, beats)
        self.serial += 1
        self.expect(pkt, self.profiles[tid])
        self.sent.append(pkt)
        self.tx_queue.append(pkt)
        return pkt

    def expect(self, pkt, prof):
        """Form a packet's expected result from the profile that classifies it."""
        beats = pkt.beats
        pkt.mode = prof.mode
        pkt.hashed = False
        pkt.expect_digest = None
        if not (prof.enable and prof.known()):
            pkt.expect_status = ST_STREAM_TID
        else:
            out_len = prof.resolved_out_len()
            dg_n = (out_len + BB - 1) // BB if prof.mode == APPEND else 0
            too_long = len(pkt.msg) > prof.max_len
            if prof.mode == APPEND and len(beats) + dg_n > DEPTH:
                too_long = True
            pkt.hashed = True
            pkt.out_len = out_len
            pkt.alg = prof.alg
            if too_long:
                pkt.expect_status = ST_PACKET_TOO_LONG
            else:
                pkt.expect_status = ST_OK
                pkt.expect_digest = digest(prof.alg, out_len, pkt.msg)

    async def drain(self, timeout=300_000):
        """Wait until every packet sent has left on m_axis (a cycle watchdog, not wall time)."""
        last_out, quiet = self.out_idx, 0
        for _ in range(timeout):
            await RisingEdge(self.dut.clk_i)
            if self.out_idx == len(self.sent) and not self.tx_queue:
                await ClockCycles(self.dut.clk_i, 20)
                return
            quiet = 0 if self.out_idx != last_out else quiet + 1
            last_out = self.out_idx
            if quiet > 50_000:
                break
        self.dump()
        raise AssertionError(f"watchdog: {self.out_idx} of {len(self.sent)} packets left")

    def dump(self):
        d = self.dut
        log = d._log.info
        p = d.u_ptab
        for name in ("head_q", "tail_q", "vld_q", "in_done_q", "blk_q", "cancel_q", "taken_q",
                     "hsh_on_q", "hrd_done_q", "hash_end_q", "egr_done_q", "job_idx_q",
                     "job_cnt_q", "egr_cnt_q", "job_valid_q", "free_ptr_q"):
            log("ptab %s = %s", name, getattr(p, name).value)
        log("wr_ptr %s in_pkt %s tl %s resv %s", d.u_ing.wr_ptr_q.value, d.u_ing.in_pkt_q.value,
            d.u_ing.tl_q.value, d.u_ing.resv_q.value)
        log("egr st %s idx %s ptr %s", d.u_egr.st_q.value, d.u_egr.idx_q.value,
            d.u_egr.ptr_q.value)
        log("rd rs %s pos %s", d.u_rd.rs_q.value, d.u_rd.pos_q.value)
        log("bench: tx %d cmd %d dg %d busy %s", len(self.tx_queue), len(self.cmd_queue),
            len(self.dg_jobs), self.stream_busy)

    def engine_reset(self):
        """Forget the engine stand-in's jobs in flight (the engine-only reset discards them)."""
        self.cmd_queue.clear()
        self.dg_jobs.clear()
        self.stream_busy = [False] * NUM_STREAMS
        self.stream_job = [None] * NUM_STREAMS
        self.stream_rx = [[] for _ in range(NUM_STREAMS)]
        self.epoch += 1

    async def wait_sent(self, timeout=200_000):
        """Wait until every queued packet has been taken by s_axis (cycle watchdog)."""
        for _ in range(timeout):
            if not self.tx_queue:
                return
            await RisingEdge(self.dut.clk_i)
        self.dump()
        raise AssertionError("watchdog: the input did not take every packet")

    async def idle(self, timeout=200_000):
        """Wait until the packet table is empty (every hash ended, every packet retired)."""
        for _ in range(timeout):
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.pkt_cnt_o.value) == 0 and not self.dg_jobs:
                await ClockCycles(self.dut.clk_i, 5)
                return
        self.dump()
        raise AssertionError("watchdog: the packet table did not empty")

    def expected_records(self):
        """Statuses of the error-log records the specification asks for, in arrival order."""
        out = []
        for p in self.sent:
            st = p.expect_status
            if st == "flushed":
                st = ST_ABORTED
            if st != ST_OK:
                out.append(st)
        return out

    def check(self):
        assert not self.errors, "\n".join(self.errors[:20])

    # ------------------------------------------------------------------------------------------
    async def _tx(self):
        """s_axis driver: beats driven after the edge, the transfer judged in ReadOnly."""
        dut = self.dut
        beat_i = 0
        valid = False
        while True:
            await RisingEdge(dut.clk_i)
            # An offered beat stays offered until it is taken (AXI4-Stream).
            valid = valid or (bool(self.tx_queue) and self.rng.random() < self.s_valid_prob)
            if valid:
                pkt = self.tx_queue[0]
                data, keep = pkt.beats[beat_i]
                dut.s_axis_tdata_i.value = data
                dut.s_axis_tkeep_i.value = keep
                dut.s_axis_tlast_i.value = int(beat_i == len(pkt.beats) - 1)
                dut.s_axis_tid_i.value = pkt.tid
            dut.s_axis_tvalid_i.value = int(valid)
            await ReadOnly()
            if valid and dut.s_axis_tready_o.value:
                # The transfer happens at the next edge; the inputs read here are those it samples
                # (tests drive them just after an edge, as the drivers do).
                self.s_takes.append((get_sim_time() + self.clk_steps, pkt.serial, beat_i,
                                     int(dut.eng_busy_i.value), int(dut.enable_i.value)))
                valid = False
                beat_i += 1
                if beat_i == len(pkt.beats):
                    beat_i = 0
                    self.tx_queue.pop(0)

    async def _rx(self):
        """m_axis scoreboard: packets in arrival order, byte for byte."""
        dut = self.dut
        cur = []
        while True:
            await RisingEdge(dut.clk_i)
            ready = int(self.rng.random() < self.m_ready_prob)
            if self.out_limit is not None and self.out_idx >= self.out_limit:
                ready = 0
            dut.m_axis_tready_i.value = ready
            await ReadOnly()
            if not (ready and dut.m_axis_tvalid_o.value):
                continue
            user = int(dut.m_axis_tuser_o.value)
            beat = (int(dut.m_axis_tdata_o.value), int(dut.m_axis_tkeep_o.value),
                    int(dut.m_axis_tlast_o.value), int(dut.m_axis_tid_o.value),
                    user & 1, (user >> 1) & 0xFF, (user >> 9) & 1)
            self.out_beats.append(beat)
            if self.capture_only:
                continue
            cur.append(beat)
            if beat[2]:
                self._check_packet(cur)
                cur = []

    def _check_packet(self, beats):
        if self.out_idx >= len(self.sent):
            self.errors.append("packet out that was never sent")
            return
        pkt = self.sent[self.out_idx]
        self.out_idx += 1
        tag = f"packet {pkt.serial} (tid {pkt.tid}, {len(pkt.msg)} bytes)"
        status = beats[-1][5]
        if pkt.expect_status == "flushed":
            # A flushed packet leaves nothing, or its start and one null beat with ABORTED.
            if status != ST_ABORTED or beats[-1][1] != 0:
                self.errors.append(f"{tag}: flushed packet did not end with a null ABORTED beat")
            return
        data_beats = [b for b in beats if not b[4]]
        dg_beats = [b for b in beats if b[4]]
        if len(data_beats) != len(pkt.beats):
            self.errors.append(f"{tag}: {len(data_beats)} data beats, expected {len(pkt.beats)}")
            return
        for i, (b, (d, k)) in enumerate(zip(data_beats, pkt.beats)):
            # An uncorrectable word's data is not defined; its TKEEP and TUSER are checked.
            if (b[0] != d and i not in pkt.poison_beats) or b[1] != k:
                self.errors.append(f"{tag}: data beat {i} differs")
                return
            if b[3] != pkt.tid:
                self.errors.append(f"{tag}: TID {b[3]} on beat {i}")
            if b[6] != int(i in pkt.poison_beats):
                self.errors.append(f"{tag}: poison {b[6]} on beat {i}")
        exp = pkt.expect_status
        if status != exp:
            self.errors.append(f"{tag}: status {status:#x}, expected {exp:#x}")
        want_dg = pkt.mode == APPEND and exp == ST_OK
        if want_dg:
            n = (pkt.out_len + BB - 1) // BB
            if len(dg_beats) != n or not beats[-1][4]:
                self.errors.append(f"{tag}: {len(dg_beats)} digest beats, expected {n}")
                return
            got = b""
            for b in dg_beats:
                got += bytes(b[0].to_bytes(BB, "little")[i] for i in range(BB) if (b[1] >> i) & 1)
            if got != pkt.expect_digest:
                self.errors.append(f"{tag}: digest {got.hex()} expected {pkt.expect_digest.hex()}")
            if any(b[2] for b in data_beats):
                self.errors.append(f"{tag}: TLAST on a data beat of an APPEND packet")
        else:
            if dg_beats:
                self.errors.append(f"{tag}: digest beats on a packet with status {exp:#x}")
        if pkt.mode == RECORD and exp == ST_OK and pkt.read_bytes is not None:
            if pkt.read_bytes != pkt.msg:
                self.errors.append(f"{tag}: RECORD job read other bytes than the packet's")

    # ------------------------------------------------------------------------------------------
    async def _mon(self):
        """Packet-table allocations (index -> packet serial), error records, ECC events."""
        dut = self.dut
        alloc_serial = 0
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.u_ing.alloc_o.value):
                self.slot_serial[int(dut.u_ptab.tail_q.value) & (PKTS - 1)] = alloc_serial
                alloc_serial += 1
                self.allocs = alloc_serial
            if int(dut.err_valid_o.value):
                v = int(dut.err_o.value)
                self.err_records.append(((v >> 23) & 0xFF, (v >> 19) & 0xF, v & 0xFFFF))
            evt = int(dut.ecc_evt_o.value)
            self.ecc_corr += (evt >> 17) & 1
            self.ecc_uncorr += (evt >> 16) & 1

    async def _jobs(self):
        """Job offers: taken with random delay; each job waits, then asks for a stream."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            ready = int(self.rng.random() < self.job_ready_prob and not self.engine_halt)
            dut.job_ready_i.value = ready
            await ReadOnly()
            if ready and dut.job_valid_o.value:
                v = int(dut.job_o.value)
                job = {
                    "len": v & 0xFFFFFFFF,
                    "open": (v >> 32) & 1,
                    "out_len": (v >> 33) & 0xFFFF,
                    "alg": (v >> 68) & 0xF,
                    "mode": (v >> 74) & 1,
                    "tid": (v >> 75) & 0xF,
                    "pkt": (v >> 79) & 0x1F,
                }
                job["serial"] = self.slot_serial.get(job["pkt"])
                job["epoch"] = self.epoch
                self.taken.add(job["serial"])
                self.jobs += 1
                if job["open"]:
                    self.open_jobs += 1
                cocotb.start_soon(self._job(job))

    async def _job(self, job):
        await ClockCycles(self.dut.clk_i, self.rng.randint(*self.job_delay))
        if job["epoch"] != self.epoch:
            return
        if not job["open"] and job["len"] == 0:
            self._finish(job, b"", False)
            return
        self.cmd_queue.append(job)

    async def _cmds(self):
        dut = self.dut
        job = None
        while True:
            await RisingEdge(dut.clk_i)
            if job is None and self.cmd_queue and not self.engine_halt:
                free = [s for s in range(NUM_STREAMS) if not self.stream_busy[s]]
                if free:
                    job = self.cmd_queue.pop(0)
                    s = self.rng.choice(free)
                    self.stream_busy[s] = True
                    self.stream_job[s] = job
                    self.stream_rx[s] = []
                    job["stream"] = s
                    dut.cmd_i.value = (s << 5) | job["pkt"]
            dut.cmd_valid_i.value = int(job is not None)
            await ReadOnly()
            if job is not None and dut.cmd_ready_o.value:
                job = None

    async def _streams(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            ready = 0
            for s in range(NUM_STREAMS):
                if self.rng.random() < self.rd_ready_prob and not self.engine_halt:
                    ready |= 1 << s
            dut.out_ready_i.value = ready
            await ReadOnly()
            fire = int(dut.out_valid_o.value) & ready
            if not fire:
                continue
            meta = int(dut.out_meta_o.value)
            data = int(dut.out_data_o.value)
            for s in range(NUM_STREAMS):
                if not (fire >> s) & 1:
                    continue
                m = (meta >> (8 * s)) & 0xFF
                nbytes, last, poison = m >> 3, (m >> 2) & 1, (m >> 1) & 1
                d = (data >> (8 * BB * s)) & ((1 << (8 * BB)) - 1)
                job = self.stream_job[s]
                if job is None:
                    self.errors.append(f"beat on idle stream {s}")
                    continue
                if not last and nbytes != BB:
                    self.errors.append(f"stream {s}: {nbytes}-byte beat before last")
                self.stream_rx[s].append((d.to_bytes(BB, "little")[:nbytes], poison))
                if last:
                    rx = self.stream_rx[s]
                    self.stream_job[s] = None
                    self.stream_busy[s] = False
                    self._finish(job, b"".join(b for b, _ in rx), any(p for _, p in rx))

    def _finish(self, job, msg, poison):
        """The engine stand-in ends a job: digest words and STATUS, or STATUS only."""
        if job["epoch"] != self.epoch:
            return
        serial = job["serial"]
        pkt = self.sent[serial] if serial is not None and serial < len(self.sent) else None
        words = []
        if poison:
            status = ST_DATA_ECC
        elif self.rng.random() < self.job_err_prob:
            # A key error: STATUS only, no output words (as the cluster ends such a job).
            status = self.rng.choice(self.job_err_statuses)
            if pkt is not None and pkt.mode == APPEND and pkt.expect_status == ST_OK:
                pkt.expect_status = status
                pkt.expect_digest = None
        else:
            status = ST_OK
            if pkt is not None:
                pkt.read_bytes = msg
                if pkt.expect_status == ST_OK and msg != pkt.msg:
                    self.errors.append(f"packet {serial}: job read {len(msg)} bytes, "
                                       f"expected {len(pkt.msg)} (or other bytes)")
                if not job["open"] and job["len"] != len(msg):
                    self.errors.append(f"packet {serial}: job length {job['len']}, read "
                                       f"{len(msg)}")
            dg = digest(job["alg"], job["out_len"], msg)
            for i in range(0, len(dg), 8):
                chunk = dg[i:i + 8]
                words.append((0, int.from_bytes(chunk.ljust(8, b"\0"), "little"), len(chunk), 0))
        words.append((1, serial, 0, status))
        self.dg_jobs.append([job["pkt"], words])

    async def _dg(self):
        """Digest port: whole bursts of up to 16 words, bursts of jobs interleaved."""
        dut = self.dut
        burst = []
        while True:
            await RisingEdge(dut.clk_i)
            if not burst and self.dg_jobs and not self.engine_halt and \
                    self.rng.random() >= self.dg_gap_prob:
                idx = self.rng.randrange(len(self.dg_jobs))
                pkt, words = self.dg_jobs[idx]
                n = 16 if words[0][0] == 0 else 1
                burst = [(pkt, w) for w in words[:n] if w[0] == 0][:n] or [(pkt, words[0])]
                del words[:len(burst)]
                if not words:
                    self.dg_jobs.pop(idx)
            if self.engine_halt:
                burst = []
            if burst:
                pkt, (kind, data, nbytes, status) = burst.pop(0)
                if kind == 1:
                    self.delivered.add(data)
                    data = 0
                dut.dg_word_i.value = (kind << 99) | (data << 31) | (nbytes << 27) | (status << 16)
                dut.dg_pkt_i.value = pkt
                dut.dg_valid_i.value = 1
            else:
                dut.dg_valid_i.value = 0
