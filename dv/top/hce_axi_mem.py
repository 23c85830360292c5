"""AXI4 subordinate memory for the Abacus-HCE top-level testbench.

cocotbext-axi's AxiRam (0.1.28) serves one read burst and one write burst at a time, with no
latency control, and can only answer SLVERR (when its memory access raises). This class keeps
AxiRam's memory (cocotbext.axi.Memory over SparseMemory) and its channel drivers
(AxiARSink, AxiRSource, AxiAWSink, AxiWSink, AxiBSource, with their pause generators for
backpressure on all five channels) and replaces the two request loops with:

- any number of outstanding bursts, each answered after a latency drawn per burst from
  [lat_min, lat_max] aclk cycles (first R beat / B response counted from the AR handshake /
  the last W beat);
- optional reordering of responses across different IDs (same-ID order kept, as AXI4
  requires) and optional interleaving of R beats of different IDs;
- SLVERR or DECERR per beat on chosen address ranges (HceErrRange), separately for reads and
  writes; an erroring write burst leaves memory untouched; an erroring read beat carries zero
  data, or random data with every byte non-zero (AXI leaves the data of an error beat
  undefined, so the manager must not use it: a descriptor's tag field then reads non-zero);
- checks of the manager's requests against AXI4 and the project's port rules (INCR, full
  beat size, no 4 KiB crossing, fixed cache/prot/lock/qos values, WLAST placement);
- callbacks on every accepted write burst (the scoreboard watches CQ record writes) and
  on every read burst;
- optionally (start_b_tracking), the cycle of every B handshake: writes_answered() tells
  whether the manager has taken the B of every write burst accepted so far (the completion
  writer logs a job's error record on its record's BRESP, so a test reads the error log only
  after that handshake);
- optionally (set_b_hold, off by default), B responses of chosen IDs held back until several
  of one ID are due or the oldest has waited a bound, so that writes of that ID pile up
  unanswered (the spill credit's condition);
- optionally (start_port_monitor), the view of a subordinate that is not reset with the
  manager: a monitor of every handshake that checks that an offered AR, AW or W stays valid
  with a stable payload until it is taken, across a reset of the manager as well; and, after
  mark_manager_reset(), the port rules of a manager reset while this port keeps running: the
  remaining W beats of a burst accepted (or offered) before the reset carry WSTRB 0, no new
  AR is taken before the last R beat of every read outstanding at the reset, no new AW
  before the B of every write outstanding at the reset.
"""

from __future__ import annotations

import random
from typing import Callable, List, Optional

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiBSource, AxiRSource, AxiWSink
from cocotbext.axi.memory import Memory


class _Burst:
    __slots__ = ("id", "addr", "beats", "due", "resps", "next_beat", "seq")

    def __init__(self, bid, addr, beats, due, resps, seq):
        self.id = bid
        self.addr = addr
        self.beats = beats
        self.due = due
        self.resps = resps
        self.next_beat = 0
        self.seq = seq


class HceAxiMem(Memory):
    """Memory model behind the engine's m_axi port (see module docstring)."""

    def __init__(self, bus, clock, clock_period_ps: int, rng: random.Random,
                 size: int = 2**48, log=None):
        super().__init__(size)
        self.clock = clock
        self.period = clock_period_ps
        self.rng = rng
        self.log = log
        self.ar = AxiARSink(bus.read.ar, clock)
        self.r = AxiRSource(bus.read.r, clock)
        self.aw = AxiAWSink(bus.write.aw, clock)
        self.w = AxiWSink(bus.write.w, clock)
        self.b = AxiBSource(bus.write.b, clock)
        self.r.queue_occupancy_limit = 2
        self.b.queue_occupancy_limit = 2
        self.beat_bytes = len(self.w.bus.wdata) // 8
        self.size_log2 = (self.beat_bytes - 1).bit_length()
        self.rd_lat = (20, 20)
        self.wr_lat = (20, 20)
        self.reorder = False
        self.interleave = False
        self.err_ranges: List = []      # HceErrRange objects (shared with the model)
        self.violations: List[str] = []
        self.write_callbacks: List[Callable] = []
        self.read_callbacks: List[Callable] = []
        self.pending_b: List[tuple] = []  # (lo, hi, id) of writes whose B is not yet sent
        self.rd_bursts = 0
        self.wr_bursts = 0
        self.rd_err_beats = 0
        self._err_rdata_rng: Optional[random.Random] = None
        self.wr_err_bursts = 0
        self._rd_pending: List[_Burst] = []
        self._b_pending: List[tuple] = []
        self._rd_event = Event()
        self._b_event = Event()
        self._tasks = []
        self._seq = 0
        self._in_reset = False
        # B tracking (start_b_tracking) and B hold (set_b_hold)
        self._b_track_task = None
        self._b_open = set()        # write numbers whose B the manager has not taken
        self._b_order = []          # write numbers of the Bs queued at the B source, in order
        self.b_taken = 0
        self.last_b_cycle = -1
        self.b_hold_match = None    # AWID predicate; None: no B is held
        self.b_hold_count = 0
        self.b_hold_cycles = 0
        self.open_by_id = {}        # AWID -> writes accepted and not answered (tracking on)
        self.max_open_by_id = {}
        # port monitor and manager-reset rules (start_port_monitor, mark_manager_reset)
        self._bus = bus
        self._mon_task = None
        self.hs = {"ar": 0, "aw": 0, "w": 0, "rlast": 0, "b": 0}
        self._offer = {"ar": None, "aw": None, "w": None}   # payload offered, not yet taken
        self.mgr_reset = None       # counts at the manager's reset (dict), None before one
        self._ar_idx = 0            # AR / AW processed by the request loops, W beats consumed
        self._aw_idx = 0
        self._w_idx = 0
        self.post_reset_strobed = []  # (cycle, addr, strb) of strobed beats of old bursts
        self._start()

    # -- configuration ----------------------------------------------------------------------
    def set_latency(self, rd=(20, 20), wr=(20, 20)):
        self.rd_lat = tuple(rd)
        self.wr_lat = tuple(wr)

    def set_backpressure(self, p_ar=0.0, p_r=0.0, p_aw=0.0, p_w=0.0, p_b=0.0):
        """Per-cycle pause probability of each channel (0 removes the pause generator)."""
        for ch, p in ((self.ar, p_ar), (self.r, p_r), (self.aw, p_aw), (self.w, p_w),
                      (self.b, p_b)):
            if p > 0:
                ch.set_pause_generator(self._pause_gen(p, self.rng.randrange(1 << 30)))
            else:
                ch.clear_pause_generator()
                ch.pause = False

    def set_error_read_data(self, random_data: bool, seed: int = 0):
        """Data of an erroring read beat: zero, or random with every byte in 1..255 from its
        own generator (seeded, so the other stimulus does not change)."""
        self._err_rdata_rng = random.Random(seed) if random_data else None

    @staticmethod
    def _pause_gen(p, seed):
        rng = random.Random(seed)
        while True:
            # bursts of pause as well as single-cycle gaps
            if rng.random() < p:
                for _ in range(rng.choice((1, 1, 1, 2, 3, 8))):
                    yield True
            else:
                yield False

    def now(self) -> int:
        """Current aclk cycle number."""
        return int(get_sim_time("ps")) // self.period

    # -- reset ----------------------------------------------------------------------------------
    def set_reset(self, active: bool) -> None:
        """Reset the memory's port (the interconnect is reset with the engine's bus side):
        outstanding bursts are dropped, valid and ready go low."""
        if active == self._in_reset:
            return
        self._in_reset = active
        for ch in (self.ar, self.r, self.aw, self.w, self.b):
            ch.assert_reset(active)
            if active:
                ch.clear()
        if active:
            for tsk in self._tasks:
                tsk.cancel()
            self._tasks = []
            self._rd_pending.clear()
            self._b_pending.clear()
            self.pending_b.clear()
            self._b_open.clear()
            self._b_order.clear()
            self.open_by_id.clear()
        else:
            self._start()

    def _start(self):
        self._tasks = [cocotb.start_soon(self._ar_loop()), cocotb.start_soon(self._r_loop()),
                       cocotb.start_soon(self._aw_loop()), cocotb.start_soon(self._b_loop())]

    # -- subordinate not reset with the manager ------------------------------------------------
    _CH = {
        "ar": ("arvalid", "arready", ("arid", "araddr", "arlen", "arsize", "arburst")),
        "aw": ("awvalid", "awready", ("awid", "awaddr", "awlen", "awsize", "awburst")),
        "w": ("wvalid", "wready", ("wdata", "wstrb", "wlast")),
    }

    def start_port_monitor(self):
        """Start the handshake monitor; call it while no burst is outstanding (the request
        loops' counters restart from 0 with it)."""
        self.hs = {k: 0 for k in self.hs}
        self._offer = {k: None for k in self._offer}
        self._ar_idx = self._aw_idx = self._w_idx = 0
        self.mgr_reset = None
        if self._mon_task is None:
            self._mon_task = cocotb.start_soon(self._port_monitor())

    @staticmethod
    def _val(sig) -> int:
        try:
            return int(sig.value)
        except ValueError:
            return -1

    def _sig(self, ch, name):
        return getattr(getattr(self._bus.read if ch in ("ar", "r") else self._bus.write, ch),
                       name)

    async def _port_monitor(self):
        sigs = {}
        for ch, (v, r, pay) in self._CH.items():
            sigs[ch] = (self._sig(ch, v), self._sig(ch, r), [self._sig(ch, n) for n in pay])
        rv, rr, rl = self._sig("r", "rvalid"), self._sig("r", "rready"), self._sig("r", "rlast")
        bv, br = self._sig("b", "bvalid"), self._sig("b", "bready")
        while True:
            await RisingEdge(self.clock)
            for ch, (v, r, pay) in sigs.items():
                valid = self._val(v)
                ready = self._val(r)
                off = self._offer[ch]
                if off is not None:
                    now_pay = tuple(self._val(p) for p in pay)
                    if valid != 1:
                        self._violation(f"{ch.upper()}VALID dropped before its handshake "
                                        f"(payload {off})")
                    elif now_pay != off:
                        self._violation(f"{ch.upper()} payload changed while VALID waited for "
                                        f"READY: {off} -> {now_pay}")
                if valid == 1 and ready == 1:
                    self._on_handshake(ch)
                    self._offer[ch] = None
                elif valid == 1:
                    self._offer[ch] = tuple(self._val(p) for p in pay)
                else:
                    self._offer[ch] = None
            if self._val(rv) == 1 and self._val(rr) == 1 and self._val(rl) == 1:
                self.hs["rlast"] += 1
            if self._val(bv) == 1 and self._val(br) == 1:
                self.hs["b"] += 1

    def _on_handshake(self, ch):
        idx = self.hs[ch]
        self.hs[ch] += 1
        mr = self.mgr_reset
        if mr is None or ch == "w":
            return
        # a new AR (AW) of the manager after its reset, while responses of the transactions
        # outstanding at the reset are still due: the old R (B) would be taken for the new one
        if ch == "ar" and idx >= mr["ar"] and self.hs["rlast"] < mr["ar"]:
            self._violation(f"AR handshake {idx} after the manager's reset while "
                            f"{mr['ar'] - self.hs['rlast']} reads outstanding at the reset "
                            f"have not returned their last R beat")
        if ch == "aw" and idx >= mr["aw"] and self.hs["b"] < mr["aw"]:
            self._violation(f"AW handshake {idx} after the manager's reset while "
                            f"{mr['aw'] - self.hs['b']} writes outstanding at the reset have "
                            f"not returned their B")

    def mark_manager_reset(self):
        """The manager is reset now while this port keeps running. Transactions taken or
        offered so far are the old ones: their responses are still sent (the manager must take
        and drop them), their remaining W beats must carry WSTRB 0, and their writes and reads
        are no longer reported to the callbacks (their jobs were dropped)."""
        self.mgr_reset = {
            "cycle": self.now(),
            "ar": self.hs["ar"] + (1 if self._offer["ar"] is not None else 0),
            "aw": self.hs["aw"] + (1 if self._offer["aw"] is not None else 0),
            # a W beat offered at the reset must be sent unchanged (AXI), so it counts as sent
            # before the reset
            "w": self.hs["w"] + (1 if self._offer["w"] is not None else 0),
            "rd_out": self.hs["ar"] - self.hs["rlast"],
            "wr_out": self.hs["aw"] - self.hs["b"],
        }

    def old_transactions_done(self) -> bool:
        """After mark_manager_reset: every read and write outstanding at the reset has had its
        last R beat and its B taken by the manager."""
        mr = self.mgr_reset
        return mr is None or (self.hs["rlast"] >= mr["ar"] and self.hs["b"] >= mr["aw"])

    def _old(self, kind: str, idx: int) -> bool:
        mr = self.mgr_reset
        return mr is not None and idx < mr[kind]

    # -- helpers --------------------------------------------------------------------------------
    def _violation(self, msg: str) -> None:
        self.violations.append(f"cycle {self.now()}: {msg}")
        if self.log:
            self.log.error("AXI rule: %s", msg)

    def _beat_resp(self, beat_addr: int, write: bool) -> int:
        for rng in self.err_ranges:
            if rng.hits(beat_addr, beat_addr + self.beat_bytes, self.beat_bytes, write):
                return rng.resp
        return 0

    def _check_ax(self, kind, t, addr, length, size, burst):
        if burst != 1:
            self._violation(f"{kind} burst type {burst}, INCR required")
        if size != self.size_log2:
            self._violation(f"{kind}SIZE {size}, full width {self.size_log2} required")
        nbytes = (length + 1) << size
        start = addr - addr % (1 << size)
        if (start & 0xFFF) + nbytes > 0x1000:
            self._violation(f"{kind} burst at 0x{addr:x} len {length + 1} crosses 4 KiB")
        for sig, want in (("cache", 0b0011), ("prot", 0), ("lock", 0), ("qos", 0)):
            name = kind.lower() + sig
            if hasattr(t, name):
                try:
                    val = int(getattr(t, name))
                except ValueError:
                    val = -1
                if val != want:
                    self._violation(f"{name.upper()} = {val}, {want} required")

    # -- read path ------------------------------------------------------------------------------
    async def _ar_loop(self):
        while True:
            t = await self.ar.recv()
            addr = int(t.araddr)
            length = int(t.arlen)
            size = int(t.arsize)
            self._check_ax("AR", t, addr, length, size, int(t.arburst))
            bb = self.beat_bytes
            base = addr - addr % bb
            resps = [self._beat_resp(base + n * bb, False) for n in range(length + 1)]
            due = self.now() + self.rng.randint(*self.rd_lat)
            self._seq += 1
            burst = _Burst(int(t.arid), base, length + 1, due, resps, self._seq)
            self._rd_pending.append(burst)
            self.rd_bursts += 1
            old = self._old("ar", self._ar_idx)
            self._ar_idx += 1
            for cb in self.read_callbacks if not old else ():
                cb(burst.id, addr, length + 1, self.now())
            self._rd_event.set()

    def _eligible(self, now):
        """Bursts that may send now: due, and the oldest pending burst of their ID."""
        seen = set()
        out = []
        for b in self._rd_pending:
            if b.id in seen:
                continue
            seen.add(b.id)
            if b.due <= now:
                out.append(b)
        return out

    async def _r_loop(self):
        current: Optional[_Burst] = None
        while True:
            if not self._rd_pending:
                self._rd_event.clear()
                await self._rd_event.wait()
                continue
            now = self.now()
            if current is None or self.interleave:
                cands = self._eligible(now)
                if not cands:
                    await RisingEdge(self.clock)
                    continue
                if self.reorder or self.interleave:
                    current = self.rng.choice(cands)
                else:
                    current = min(cands, key=lambda b: b.seq)
            b = current
            n = b.next_beat
            beat_addr = b.addr + n * self.beat_bytes
            resp = b.resps[n]
            if resp:
                data = 0
                if self._err_rdata_rng is not None:
                    data = int.from_bytes(bytes(self._err_rdata_rng.randint(1, 255)
                                                for _ in range(self.beat_bytes)), "little")
                self.rd_err_beats += 1
            else:
                data = int.from_bytes(self.read(beat_addr, self.beat_bytes), "little")
            r = self.r._transaction_obj()
            r.rid = b.id
            r.rdata = data
            r.rresp = resp
            r.rlast = int(n == b.beats - 1)
            b.next_beat += 1
            if b.next_beat == b.beats:
                self._rd_pending.remove(b)
                current = None
            await self.r.send(r)
            if self.r.full():
                await RisingEdge(self.clock)

    # -- write path -----------------------------------------------------------------------------
    async def _aw_loop(self):
        while True:
            t = await self.aw.recv()
            addr = int(t.awaddr)
            length = int(t.awlen)
            size = int(t.awsize)
            awid = int(t.awid)
            self._check_ax("AW", t, addr, length, size, int(t.awburst))
            bb = self.beat_bytes
            base = addr - addr % bb
            resp = 0
            writes = []
            aw_idx = self._aw_idx
            self._aw_idx += 1
            for n in range(length + 1):
                w = await self.w.recv()
                beat_addr = base + n * bb
                w_idx = self._w_idx
                self._w_idx += 1
                if self._old("aw", aw_idx) and not self._old("w", w_idx) and int(w.wstrb):
                    self.post_reset_strobed.append((self.now(), beat_addr, int(w.wstrb)))
                    self._violation(f"W beat {n} of the burst at 0x{addr:x} (AWID 0x{awid:x}, "
                                    f"accepted before the manager's reset) sent after the "
                                    f"reset with WSTRB 0x{int(w.wstrb):x}: it lands in memory")
                last = int(w.wlast)
                if last != int(n == length):
                    self._violation(f"WLAST={last} on beat {n} of a {length + 1}-beat burst "
                                    f"at 0x{addr:x}")
                strb = int(w.wstrb)
                data = int(w.wdata).to_bytes(bb, "little")
                r = self._beat_resp(beat_addr, True)
                if r:
                    resp = r
                if strb == 0:
                    continue
                i = 0
                while i < bb:
                    if strb >> i & 1:
                        j = i
                        while j < bb and strb >> j & 1:
                            j += 1
                        writes.append((beat_addr + i, data[i:j]))
                        i = j
                    else:
                        i += 1
            old = self._old("aw", aw_idx)
            self.wr_bursts += 1
            if resp:
                self.wr_err_bursts += 1
            else:
                for a, d in writes:
                    self.write(a, d)
            lo = base
            hi = base + (length + 1) * bb
            wr_no = self.wr_bursts - 1
            if self._b_track_task is not None:
                self._b_open.add(wr_no)
                n_open = self.open_by_id.get(awid, 0) + 1
                self.open_by_id[awid] = n_open
                self.max_open_by_id[awid] = max(self.max_open_by_id.get(awid, 0), n_open)
            self.pending_b.append((lo, hi, awid))
            for cb in self.write_callbacks if not old else ():
                cb(awid, writes, resp, self.now())
            due = self.now() + self.rng.randint(*self.wr_lat)
            self._seq += 1
            self._b_pending.append((due, self._seq, awid, resp, (lo, hi, awid), wr_no))
            self._b_event.set()

    async def _b_loop(self):
        while True:
            if not self._b_pending:
                self._b_event.clear()
                await self._b_event.wait()
                continue
            now = self.now()
            seen = set()
            cands = []
            for ent in self._b_pending:
                if ent[2] in seen:
                    continue
                seen.add(ent[2])
                if ent[0] <= now and not self._b_hold(ent, now):
                    cands.append(ent)
            if not cands:
                await RisingEdge(self.clock)
                continue
            ent = self.rng.choice(cands) if self.reorder else min(cands, key=lambda e: e[1])
            self._b_pending.remove(ent)
            b = self.b._transaction_obj()
            b.bid = ent[2]
            b.bresp = ent[3]
            await self.b.send(b)
            self._b_order.append(ent[5])
            if ent[4] in self.pending_b:
                self.pending_b.remove(ent[4])
            if self.b.full():
                await RisingEdge(self.clock)

    # -- B hold (set_b_hold) --------------------------------------------------------------------
    def set_b_hold(self, match: Optional[Callable[[int], bool]], count: int = 5,
                   max_cycles: int = 2000):
        """Hold the B of a write whose AWID satisfies match (None: hold nothing, the default)
        past its latency until count writes of its ID are due, or until it has waited
        max_cycles past its latency (so a manager that waits for that B before it writes
        again is never stalled for good). Same-ID order is kept. Off by default."""
        self.b_hold_match = match
        self.b_hold_count = count
        self.b_hold_cycles = max_cycles

    def _b_hold(self, ent, now) -> bool:
        if self.b_hold_match is None or not self.b_hold_match(ent[2]):
            return False
        if now - ent[0] >= self.b_hold_cycles:
            return False
        due = sum(1 for e in self._b_pending if e[2] == ent[2] and e[0] <= now)
        return due < self.b_hold_count

    # -- B tracking (start_b_tracking) ----------------------------------------------------------
    def start_b_tracking(self):
        """Follow every B handshake from now on (one monitor of BVALID and BREADY per aclk
        cycle); call it while no write is outstanding. Off by default."""
        if self._b_track_task is None:
            self._b_open.clear()
            self._b_order.clear()
            self.open_by_id.clear()
            self._b_track_task = cocotb.start_soon(self._b_track())

    async def _b_track(self):
        bv = self._sig("b", "bvalid")
        br = self._sig("b", "bready")
        bid = self._sig("b", "bid")
        while True:
            await RisingEdge(self.clock)
            if self._val(bv) == 1 and self._val(br) == 1:
                self.b_taken += 1
                self.last_b_cycle = self.now()
                if self._b_order:
                    self._b_open.discard(self._b_order.pop(0))
                awid = self._val(bid)
                if self.open_by_id.get(awid, 0) > 0:
                    self.open_by_id[awid] -= 1

    def writes_answered(self, upto: Optional[int] = None) -> bool:
        """Every write burst accepted before number upto (default: every one so far) has had
        its B taken by the manager. Needs start_b_tracking."""
        return self.unanswered(upto) == 0

    def unanswered(self, upto: Optional[int] = None) -> int:
        """Write bursts accepted before number upto (default: all so far) whose B the manager
        has not taken. Needs start_b_tracking."""
        assert self._b_track_task is not None, "unanswered needs start_b_tracking()"
        if upto is None:
            upto = self.wr_bursts
        return sum(1 for n in self._b_open if n < upto)
