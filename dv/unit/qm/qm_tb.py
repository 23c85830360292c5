"""Testbench environment of hce_qm (no test in this file).

One cycle loop drives every input at the falling edge and samples the outputs after ReadOnly():
- software: descriptor rings in a byte memory, doorbells, CQ head updates, restart and abort
  commands, queue configuration (the CSR block's role);
- a descriptor-read responder on desc_ar / desc_r: random AR ready and latency, in-order beats
  per ID, optional interleaving of IDs, SLVERR/DECERR on chosen descriptors (on one beat and
  possibly later ones, often the beat that holds the tag; an erroring beat carries random
  non-zero data, as AXI leaves its data undefined);
- an engine and completion-writer model: random job and dcpl ready, random job latency, one
  record written per cycle (cq_tail, cw_cpl_done, cw_err, cw_job_free), CQ room checked;
- a scoreboard: per queue, every submitted descriptor leaves exactly once, in SQ order, as a job
  with the same descriptor or as a direct completion with the expected status, detail and tag
  (tag 0 for DESC_BUS and DESC_ECC, and for ABORTED of a descriptor whose read fails; expected
  values from qm_model, written from the specification); no job or DESC_* completion
  of a queue leaves whose offer started while the queue was halted; a descriptor read after a
  halt may start again at the first descriptor that has not left (the prefetch refill).
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import qm_model as m

CLK_PS = 2000
RING_IDX_W = 12
JOB_ID_W = 4
QID_W = 3


class Struct:
    """Packed struct layout, fields from the most significant down (as in the package)."""

    def __init__(self, fields):
        self.width = sum(w for _, w in fields)
        self.offs = {}
        pos = self.width
        for name, width in fields:
            pos -= width
            self.offs[name] = (pos, width)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            lsb, width = self.offs[name]
            assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
            word |= value << lsb
        return word

    def unpack(self, word):
        return {n: (word >> lsb) & ((1 << w) - 1) for n, (lsb, w) in self.offs.items()}


QCFG = Struct([("sq_base", 48), ("cq_base", 48), ("sq_log2", 4), ("cq_log2", 4), ("enable", 1),
               ("halt_policy", 1), ("weight", 8), ("sq_tail", 12), ("cq_head", 12), ("verify", 1)])
AX = Struct([("id", 6), ("addr", 48), ("len", 8), ("size", 3)])
RINFO = Struct([("id", 6), ("resp", 2), ("last", 1)])
# hce_job_vfy_t: en, mode, reserved core, compare time-out
JOB = Struct([("job_id", JOB_ID_W), ("queue", QID_W), ("sq_idx", 16), ("desc", 512),
              ("vfy_en", 1), ("vfy_mode", 1), ("vfy_core", 2), ("vfy_tmo", 24)])
JT = Struct([("queue", QID_W), ("sq_idx", 16), ("tag", 32), ("dst_addr", 48), ("out_len", 32),
             ("irq", 1)])
DCPL = Struct([("queue", QID_W), ("sq_idx", 16), ("tag", 32), ("status", 8), ("detail", 16)])
VFY_CFG = Struct([("mode", 1), ("core", 2), ("tmo", 24)])
INJ = Struct([("arm", 1), ("dbl", 1), ("bit_a", 8), ("bit_b", 8)])
EVT = Struct([("corr", 1), ("uncorr", 1), ("addr", 16)])


class Queue:
    """Software view of one queue."""

    def __init__(self, q):
        self.q = q
        self.sq_base = 0x10000 + q * 0x20000
        self.cq_base = 0x200000 + q * 0x1000
        self.sq_log2 = 4
        self.cq_log2 = 8
        self.enable = 0
        self.halt_policy = 0
        self.verify = 0  # QREG_CTRL[2] VERIFY policy
        self.weight = 1
        self.sq_tail = 0
        self.cq_head = 0
        self.cq_tail = 0
        self.subs = []  # submitted entries in SQ order
        self.next_out = 0  # index in subs of the next expected output
        self.done = 0  # records written
        self.feed = []  # descriptors still to submit
        self.cq_frozen = False
        self.cq_early = 0  # records in memory whose BRESP (tail move) is still to come
        self.fetch_idx = 0  # next SQ index the fetch must ask for
        self.outputs = []  # (cycle, status) per output
        self.abort_cut = None  # index in subs from which ABORTED is accepted

    @property
    def sq_size(self):
        return 1 << self.sq_log2

    @property
    def cq_size(self):
        return 1 << self.cq_log2

    def cfg(self):
        return QCFG.pack(sq_base=self.sq_base, cq_base=self.cq_base, sq_log2=self.sq_log2,
                         cq_log2=self.cq_log2, enable=self.enable, halt_policy=self.halt_policy,
                         weight=self.weight, sq_tail=self.sq_tail, cq_head=self.cq_head,
                         verify=self.verify)


class Burst:
    def __init__(self, rid, beats, ready_at):
        self.rid = rid
        self.beats = beats  # list of (data, resp)
        self.ready_at = ready_at


class QmTb:
    def __init__(self, dut, seed, num_queues=8, beat_bytes=16, window=16, num_contexts=64,
                 num_keys=16, verify=False):
        self.dut = dut
        # Recomputation (VERIFY build): VERIFY_CTRL / VERIFY_TIMEOUT as driven on vfy_cfg_i;
        # vfy_cfg_loose: a test that changes them under traffic accepts either stamp.
        self.verify = verify
        self.vfy_cfg = {"mode": 0, "core": 0, "tmo": 0}
        self.vfy_cfg_prev = None
        self.rng = random.Random(seed)
        self.nq = num_queues
        self.beat_bytes = beat_bytes
        self.beats = 64 // beat_bytes
        self.window = window
        self.ncx = num_contexts
        self.nkeys = num_keys
        self.queues = [Queue(q) for q in range(num_queues)]
        self.mem = bytearray(1 << 22)
        self.cycle = 0
        # knobs
        self.p_ar_ready = 0.8
        self.r_latency = (4, 30)
        self.p_r_gap = 0.2
        self.p_interleave = 0.3
        self.p_job_ready = 0.7
        self.job_ready_period = 0  # if set, job_ready_i is high once every this many cycles
        self.p_dcpl_ready = 0.7
        self.job_latency = (10, 60)
        self.p_cw = 0.8
        # cycles from a record reaching memory (software may take it) to its BRESP, which moves
        # cq_tail and pulses cw_cpl_done; 0: both in the cycle of the write
        self.cw_b_delay = 0
        self.p_consume = 0.5
        self.p_doorbell = 0.3
        self.p_abort_ready = 0.5
        self.eng_enable = 1
        self.job_status = lambda q, idx: m.ST_OK
        self.check_fetch = True
        self.err_first_beat = None  # if set, the first erroring beat of every bus error
        self.garbage_or = {}  # beat -> bits set in the random data of an erroring beat
        # state
        self.err_entries = {}  # entry address -> {beat: resp} of the erroring beats
        self.bus_err_cpls = 0  # direct completions of descriptors whose read failed
        self.bus_err_tag_beat = 0  # of them, with an error on the beat that holds the tag
        self.bus_err_aborted = 0  # of them, ABORTED
        self.bursts = {}  # rid -> list of Burst in order
        self.r_cur = None  # (rid, burst) presenting its head beat
        self.jobs = {}  # job id -> (queue, sq_idx, done_at, status)
        self.records = []  # (queue, status, job id or None) waiting to be written
        self.cw_flight = []  # (BRESP cycle, queue, status, job id): one per queue, in memory
        self.pending_pulses = {"sq_tail_wr_i": 0, "cq_head_wr_i": 0, "restart_i": 0,
                               "abort_i": 0}
        self.cfg_dirty = True
        self.inj = 0
        self.inj_fired = 0
        self.inj_clear_in = 0
        self.evt_corr = 0
        self.evt_uncorr = 0
        self.eng_aborts = []
        self.cw_err_at = {}  # queue -> cycles of cw_err pulses
        self.ar_log = []  # (cycle, queue, idx, n)
        self.jobs_seen = 0
        self.vfy_jobs = 0  # verified jobs launched
        self.max_inflight = 0
        self.on_output = None
        self.tails_dirty = False
        self.doorbell_log = []  # (cycle of the sq_tail_wr pulse, queue)
        self.r_beat_log = []  # cycles of accepted R beats
        self.halt_pulse = None  # queue for a cw_halt pulse in the next cycle
        self.check_prefetch = False  # peek the launch grants: fetched - granted <= 4 per queue
        self.prefetch_open = [0] * num_queues
        self.prefetch_max = [0] * num_queues
        self.halt_events = [0] * num_queues  # halts seen since the last refill of the queue
        self.refetches = [0] * num_queues  # descriptor reads that restarted at the SQ head
        self.offer = {}  # port -> (queue, sq_idx, halted when the offer started)
        self.on_cycle = None  # called at the start of every cycle (test actions)
        self.job_offer_log = []  # (cycle, queue) of job offers that had to wait for ready
        self.dcpl_offer_log = []  # (cycle, queue) of direct-completion offers that waited
        self.byp_grants = 0  # launch grants served by the buffer bypass (peeked)
        self.rd_grants = 0  # launch grants served by a buffer read (peeked)

    # ---------------------------------------------------------------------------------------------
    # Setup and software actions
    # ---------------------------------------------------------------------------------------------
    async def start(self, clock=True):
        d = self.dut
        d.rst_ni.value = 0
        for name in ("sq_tail_wr_i", "cq_head_wr_i", "restart_i", "abort_i", "desc_ar_ready_i",
                     "desc_r_valid_i", "desc_r_i", "desc_r_data_i", "job_ready_i",
                     "dcpl_ready_i", "cw_job_free_valid_i", "cw_job_free_id_i",
                     "cw_cpl_done_valid_i", "cw_cpl_done_queue_i", "cw_err_valid_i",
                     "cw_err_queue_i", "cw_halt_valid_i", "cw_halt_queue_i", "cq_tail_i",
                     "eng_abort_ready_i", "inj_i"):
            getattr(d, name).value = 0
        d.eng_enable_i.value = self.eng_enable
        d.qcfg_i.value = self.cfg_word()
        self.drive_vfy_cfg()
        if clock:
            cocotb.start_soon(Clock(d.clk_i, CLK_PS, unit="ps").start())
        for _ in range(5):
            await RisingEdge(d.clk_i)
        await FallingEdge(d.clk_i)
        d.rst_ni.value = 1

    def vfy_cfg_word(self, cfg):
        return VFY_CFG.pack(**cfg)

    def drive_vfy_cfg(self):
        self.dut.vfy_cfg_i.value = self.vfy_cfg_word(self.vfy_cfg)

    def set_vfy_cfg(self, **fields):
        """New VERIFY_CTRL / VERIFY_TIMEOUT; jobs decoded before the change keep the old stamp,
        so until the next check_all_done either stamp is accepted."""
        self.vfy_cfg_prev = dict(self.vfy_cfg)
        self.vfy_cfg.update(fields)
        self.cfg_dirty = True  # driven at the next falling edge with the queue configuration

    def expect_vfy(self, q, desc, job):
        """The job's recomputation fields by the specification (doc/units/verify.rst,
        Selection and placement): verified when the descriptor flag or the queue's policy is set;
        every job carries the mode and reserved core; only a verified job the time-out. Without
        the option every field is zero."""
        got = {k: job["vfy_" + k] for k in ("en", "mode", "core", "tmo")}
        if not self.verify:
            assert got == {"en": 0, "mode": 0, "core": 0, "tmo": 0}, \
                f"queue {q} SQ {job['sq_idx']}: recomputation fields {got} in a build without it"
            return
        en = int(bool(desc.get("flags_rsvd", 0) & m.FLAG_VERIFY) or
                 bool(self.queues[q].verify))
        wants = []
        for cfg in [self.vfy_cfg] + ([self.vfy_cfg_prev] if self.vfy_cfg_prev else []):
            wants.append({"en": en, "mode": cfg["mode"], "core": cfg["core"],
                          "tmo": cfg["tmo"] if en else 0})
        assert got in wants, f"queue {q} SQ {job['sq_idx']}: recomputation fields {got}, " \
            f"expected {wants[0]}" + (f" or {wants[1]}" if len(wants) > 1 else "")
        self.vfy_jobs += en

    def cfg_word(self):
        word = 0
        for q in self.queues:
            word |= q.cfg() << (q.q * QCFG.width)
        return word

    def configure(self, q, **fields):
        qq = self.queues[q]
        for k, v in fields.items():
            setattr(qq, k, v)
        self.cfg_dirty = True

    def sq_room(self, q):
        qq = self.queues[q]
        return qq.sq_size - 1 - (len(qq.subs) - qq.done)

    def submit(self, q, descs, bus_err=None, ecc=None):
        """Writes descriptors at the SQ tail and rings the doorbell once.
        bus_err: dict index-in-descs -> resp code of the first erroring beat (the detail);
        ecc: dict index -> expected status."""
        qq = self.queues[q]
        assert len(descs) <= self.sq_room(q), "SQ overflow in the test"
        for i, desc in enumerate(descs):
            idx = qq.sq_tail
            addr = qq.sq_base + idx * 64
            self.mem[addr:addr + 64] = m.desc_bytes(desc)
            status, detail = m.expected(desc, self.ncx, self.nkeys, self.verify)
            if ecc and i in ecc:
                status, detail = ecc[i], None
            if bus_err and i in bus_err:
                self.err_entries[addr] = self.bus_err_beats(bus_err[i])
                status, detail = m.ST_DESC_BUS, bus_err[i]
            qq.subs.append({"idx": idx, "desc": desc, "status": status, "detail": detail,
                            "addr": addr})
            qq.sq_tail = (qq.sq_tail + 1) & (qq.sq_size - 1)
        self.cfg_dirty = True
        self.pending_pulses["sq_tail_wr_i"] |= 1 << q
        self.doorbell_log.append((self.cycle + 1, q))

    def tag_beat(self):
        return m.FIELDS["tag"][0] // (8 * self.beat_bytes)

    def bus_err_beats(self, resp):
        """Erroring beats of a descriptor read: the first one (half the time the beat that holds
        the tag) has resp, each later one errs with either code at random."""
        first = self.tag_beat() if self.rng.random() < 0.5 else self.rng.randrange(self.beats)
        if self.err_first_beat is not None:
            first = self.err_first_beat
        errs = {first: resp}
        for b in range(first + 1, self.beats):
            if self.rng.random() < 0.5:
                errs[b] = self.rng.choice([2, 3])
        return errs

    def garbage_beat(self, b):
        """Random non-zero data of an erroring beat; on the tag's beat the tag bits are non-zero."""
        lsb = m.FIELDS["tag"][0] - 8 * self.beat_bytes * b
        mask = ((1 << 32) - 1) << lsb if 0 <= lsb < 8 * self.beat_bytes else 0
        while True:
            data = self.rng.getrandbits(8 * self.beat_bytes) | self.garbage_or.get(b, 0)
            if data != 0 and (mask == 0 or data & mask):
                return data

    async def reinit_queue(self, q, **fields):
        """Disables a drained queue, returns its rings to index 0 (as software and the completion
        writer do) and enables it again with the given configuration."""
        qq = self.queues[q]
        assert qq.done == len(qq.subs) and not qq.feed, f"queue {q} not drained"
        self.configure(q, enable=0)
        await self.run(5)
        qq.sq_tail = qq.cq_tail = qq.cq_head = qq.fetch_idx = 0
        qq.subs.clear()
        qq.next_out = qq.done = 0
        qq.outputs.clear()
        qq.abort_cut = None
        self.tails_dirty = True
        await self.run(2)
        self.configure(q, enable=1, **fields)

    def restart(self, q):
        self.pending_pulses["restart_i"] |= 1 << q

    def abort(self, q):
        qq = self.queues[q]
        qq.abort_cut = qq.next_out
        self.pending_pulses["abort_i"] |= 1 << q

    def outstanding(self, q):
        qq = self.queues[q]
        return len(qq.subs) - qq.done

    def all_done(self):
        return all(not q.feed and q.done == len(q.subs) for q in self.queues)

    # ---------------------------------------------------------------------------------------------
    # Cycle loop
    # ---------------------------------------------------------------------------------------------
    async def run_until(self, cond, limit, what):
        for _ in range(limit):
            if cond():
                return
            await self.step()
        assert cond(), f"watchdog: {what} not reached in {limit} cycles"

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def step(self):
        d = self.dut
        rng = self.rng
        await FallingEdge(d.clk_i)
        self.cycle += 1
        if self.on_cycle:
            self.on_cycle()
        # software: feed lists and CQ consumption
        for qq in self.queues:
            if qq.feed and rng.random() < self.p_doorbell and qq.enable:
                n = min(len(qq.feed), self.sq_room(qq.q), rng.randrange(1, 6))
                if n > 0:
                    batch = qq.feed[:n]
                    del qq.feed[:n]
                    self.submit(qq.q, batch)
            # records in memory, including those whose BRESP is still to come
            used = (qq.cq_tail + qq.cq_early - qq.cq_head) & (qq.cq_size - 1)
            if used and not qq.cq_frozen and rng.random() < self.p_consume:
                qq.cq_head = (qq.cq_head + 1) & (qq.cq_size - 1)
                self.cfg_dirty = True
                self.pending_pulses["cq_head_wr_i"] |= 1 << qq.q
        if self.cfg_dirty:
            d.qcfg_i.value = self.cfg_word()
            self.drive_vfy_cfg()
            self.cfg_dirty = False
        for name, value in self.pending_pulses.items():
            getattr(d, name).value = value
            self.pending_pulses[name] = 0
        d.eng_enable_i.value = self.eng_enable
        d.inj_i.value = self.inj
        d.desc_ar_ready_i.value = int(rng.random() < self.p_ar_ready)
        if self.job_ready_period:
            d.job_ready_i.value = int(self.cycle % self.job_ready_period == 0)
        else:
            d.job_ready_i.value = int(rng.random() < self.p_job_ready)
        d.dcpl_ready_i.value = int(rng.random() < self.p_dcpl_ready)
        d.eng_abort_ready_i.value = int(rng.random() < self.p_abort_ready)
        self.drive_r()
        self.drive_cw()
        await ReadOnly()
        self.sample()

    # R channel: one beat at a time, held until accepted (ready is always high in this design).
    def drive_r(self):
        d = self.dut
        rng = self.rng
        if self.r_cur is None:
            ready = [rid for rid, lst in self.bursts.items() if lst and lst[0].ready_at <=
                     self.cycle]
            if ready and rng.random() >= self.p_r_gap:
                # in-order per ID; switch IDs between beats only when interleaving
                rid = rng.choice(ready)
                self.r_cur = rid
        if self.r_cur is None:
            d.desc_r_valid_i.value = 0
            return
        burst = self.bursts[self.r_cur][0]
        data, resp = burst.beats[0]
        last = int(len(burst.beats) == 1)
        d.desc_r_valid_i.value = 1
        d.desc_r_i.value = RINFO.pack(id=burst.rid, resp=resp, last=last)
        d.desc_r_data_i.value = data

    def r_accepted(self):
        self.r_beat_log.append(self.cycle)
        burst = self.bursts[self.r_cur][0]
        burst.beats.pop(0)
        if not burst.beats:
            self.bursts[self.r_cur].pop(0)
            self.r_cur = None
        elif self.rng.random() < self.p_interleave:
            self.r_cur = None

    # Completion writer: at most one record per cycle.
    def drive_cw(self):
        d = self.dut
        rng = self.rng
        for jid, (q, idx, done_at, status) in list(self.jobs.items()):
            if done_at <= self.cycle and not any(r[2] == jid for r in self.records):
                self.records.append((q, status, jid))
                self.jobs[jid] = (q, idx, float("inf"), status)
        d.cw_job_free_valid_i.value = 0
        d.cw_cpl_done_valid_i.value = 0
        d.cw_err_valid_i.value = 0
        d.cw_halt_valid_i.value = 0
        if self.halt_pulse is not None:
            d.cw_halt_valid_i.value = 1
            d.cw_halt_queue_i.value = self.halt_pulse
            self.halt_events[self.halt_pulse] += 1
            self.halt_pulse = None
        b_due = None
        if self.cw_b_delay:
            # the record write in memory, then its BRESP: one record per queue in flight
            due = [f for f in self.cw_flight if f[0] <= self.cycle]
            if due:
                b_due = due[0]
                self.cw_flight.remove(b_due)
            busy = {f[1] for f in self.cw_flight}
            if b_due is not None:
                busy.add(b_due[1])
            if self.records and self.records[0][0] not in busy and rng.random() < self.p_cw:
                q, status, jid = self.records.pop(0)
                qq = self.queues[q]
                used = (qq.cq_tail + qq.cq_early - qq.cq_head) & (qq.cq_size - 1)
                assert used < qq.cq_size - 1, f"queue {q}: record written into a full CQ"
                qq.cq_early += 1
                self.cw_flight.append((self.cycle + self.cw_b_delay, q, status, jid))
        elif self.records and rng.random() < self.p_cw:
            q, status, jid = self.records.pop(0)
            b_due = (self.cycle, q, status, jid)
            qq = self.queues[q]
            used = (qq.cq_tail - qq.cq_head) & (qq.cq_size - 1)
            assert used < qq.cq_size - 1, f"queue {q}: record written into a full CQ"
        if b_due is not None:
            _, q, status, jid = b_due
            qq = self.queues[q]
            if self.cw_b_delay:
                qq.cq_early -= 1
            qq.cq_tail = (qq.cq_tail + 1) & (qq.cq_size - 1)
            qq.done += 1
            d.cw_cpl_done_valid_i.value = 1
            d.cw_cpl_done_queue_i.value = q
            if status != m.ST_OK:
                d.cw_err_valid_i.value = 1
                d.cw_err_queue_i.value = q
                if qq.halt_policy:
                    self.halt_events[q] += 1
                self.cw_err_at.setdefault(q, []).append(self.cycle)
            if jid is not None:
                del self.jobs[jid]
                d.cw_job_free_valid_i.value = 1
                d.cw_job_free_id_i.value = jid
            self.tails_dirty = True
        if self.tails_dirty:
            tails = 0
            for x in self.queues:
                tails |= x.cq_tail << (x.q * RING_IDX_W)
            d.cq_tail_i.value = tails
            self.tails_dirty = False

    def check_offer(self, port, valid, ready, q, sq_idx, checked):
        """An offer that starts while its queue is halted must not go out (HALT stops issuing);
        an offer made before the halt is held until the transfer (valid/ready)."""
        if not valid:
            self.offer.pop(port, None)
            return
        if port not in self.offer:
            self.offer[port] = (q, sq_idx, self.halted(q))
        oq, oidx, o_halted = self.offer[port]
        assert (oq, oidx) == (q, sq_idx), f"{port}: offer changed while stalled"
        if ready:
            if checked:
                assert not o_halted, \
                    f"queue {q} SQ {sq_idx}: {port} offered while the queue was halted"
            self.offer.pop(port)
        elif port == "job":
            self.job_offer_log.append((self.cycle, q))
        else:
            self.dcpl_offer_log.append((self.cycle, q))

    def sample(self):
        d = self.dut
        job = JOB.unpack(int(d.job_o.value))
        self.check_offer("job", int(d.job_valid_o.value), int(d.job_ready_i.value), job["queue"],
                         job["sq_idx"], True)
        dc = DCPL.unpack(int(d.dcpl_o.value))
        self.check_offer("dcpl", int(d.dcpl_valid_o.value), int(d.dcpl_ready_i.value),
                         dc["queue"], dc["sq_idx"], dc["status"] != m.ST_ABORTED)
        if int(d.desc_ar_valid_o.value) and int(d.desc_ar_ready_i.value):
            self.accept_ar(AX.unpack(int(d.desc_ar_o.value)))
        if int(d.desc_r_valid_i.value):
            assert int(d.desc_r_ready_o.value) == 1, "desc_r_ready_o low"
            self.r_accepted()
        job_fire = int(d.job_valid_o.value) and int(d.job_ready_i.value)
        assert int(d.jt_wr_valid_o.value) == job_fire, "jt_wr_valid_o is not the job transfer"
        if job_fire:
            self.accept_job(JOB.unpack(int(d.job_o.value)), int(d.jt_wr_job_id_o.value),
                            JT.unpack(int(d.jt_wr_entry_o.value)))
        if int(d.dcpl_valid_o.value) and int(d.dcpl_ready_i.value):
            self.accept_dcpl(DCPL.unpack(int(d.dcpl_o.value)))
        if int(d.eng_abort_valid_o.value) and int(d.eng_abort_ready_i.value):
            self.eng_aborts.append((self.cycle, int(d.eng_abort_mask_o.value)))
        if int(d.inj_fired_o.value):
            self.inj_fired += 1
            # the CSR block clears arm when the RAM reports the flip, here 1 to 4 cycles later
            self.inj_clear_in = self.rng.randrange(1, 5)
        if self.inj_clear_in:
            self.inj_clear_in -= 1
            if self.inj_clear_in == 0:
                self.inj = 0
        launch = d.u_qm.u_launch
        self.byp_grants += int(launch.byp_fire.value)
        self.rd_grants += int(launch.rd_fire.value)
        if self.check_prefetch:
            grants = int(launch.grant_o.value)
            for q in range(self.nq):
                if (grants >> q) & 1:
                    self.prefetch_open[q] -= 1
                    assert self.prefetch_open[q] >= 0, f"queue {q}: grant without a descriptor"
        evt = EVT.unpack(int(d.evt_o.value))
        self.evt_corr += evt["corr"]
        self.evt_uncorr += evt["uncorr"]

    # ---------------------------------------------------------------------------------------------
    # Checks
    # ---------------------------------------------------------------------------------------------
    def accept_ar(self, ar):
        cls, q = ar["id"] >> 4, ar["id"] & 0xF
        assert cls == 1, f"AR class {cls} is not IDC_DESC"
        assert q < self.nq, f"AR for queue {q}"
        assert ar["size"] == (self.beat_bytes.bit_length() - 1), "ARSIZE not the full width"
        nbeats = ar["len"] + 1
        assert nbeats % self.beats == 0 and nbeats <= 16, f"AR len {ar['len']}"
        n = nbeats // self.beats
        qq = self.queues[q]
        offset = ar["addr"] - qq.sq_base
        assert offset % 64 == 0, "AR not on a descriptor"
        idx = offset // 64
        if self.check_fetch:
            if idx != qq.fetch_idx and self.halt_events[q] and qq.next_out < len(qq.subs) \
                    and idx == qq.subs[qq.next_out]["idx"]:
                # refill after a halt: from the first descriptor that has not left
                self.halt_events[q] = 0
                self.refetches[q] += 1
                qq.fetch_idx = idx
            assert idx == qq.fetch_idx, f"queue {q}: AR for SQ {idx}, expected {qq.fetch_idx}"
            assert idx + n <= qq.sq_size, f"queue {q}: burst wraps the ring"
            submitted = (qq.sq_tail - qq.fetch_idx) & (qq.sq_size - 1)
            assert n <= submitted, \
                f"queue {q}: fetch beyond the tail (SQ {idx}, n {n}, tail {qq.sq_tail})"
            qq.fetch_idx = (qq.fetch_idx + n) & (qq.sq_size - 1)
        assert (ar["addr"] & 0xFFF) + nbeats * self.beat_bytes <= 0x1000, "AR crosses 4 KiB"
        beats = []
        for e in range(n):
            eaddr = ar["addr"] + 64 * e
            # the error belongs to the descriptor until it leaves (a read again after a halt
            # fails again)
            err = self.err_entries.get(eaddr)
            for b in range(self.beats):
                a = eaddr + b * self.beat_bytes
                resp = err.get(b, 0) if err else 0
                if resp:
                    data = self.garbage_beat(b)
                else:
                    data = int.from_bytes(self.mem[a:a + self.beat_bytes], "little")
                beats.append((data, resp))
        lat = self.rng.randrange(*self.r_latency)
        self.bursts.setdefault(ar["id"], []).append(Burst(ar["id"], beats, self.cycle + lat))
        self.ar_log.append((self.cycle, q, idx, n))
        if self.check_prefetch:
            self.prefetch_open[q] += n
            self.prefetch_max[q] = max(self.prefetch_max[q], self.prefetch_open[q])
            assert self.prefetch_open[q] <= 4, \
                f"queue {q}: {self.prefetch_open[q]} descriptors in flight or buffered"

    def next_expected(self, q, sq_idx, status):
        qq = self.queues[q]
        assert qq.next_out < len(qq.subs), f"queue {q}: output for SQ {sq_idx} never submitted"
        entry = qq.subs[qq.next_out]
        assert sq_idx == entry["idx"], \
            f"queue {q}: output SQ {sq_idx}, expected SQ {entry['idx']} (SQ order)"
        if qq.abort_cut is not None and qq.next_out >= qq.abort_cut:
            if status == m.ST_ABORTED:
                qq.aborted_seen = True
            else:
                assert not getattr(qq, "aborted_seen", False), \
                    f"queue {q}: SQ {sq_idx} not aborted after an earlier ABORTED"
        entry["err_beats"] = self.err_entries.pop(entry["addr"], None)
        qq.next_out += 1
        qq.outputs.append((self.cycle, status))
        if self.on_output:
            self.on_output(q, sq_idx, status)
        return entry

    def accept_job(self, job, jt_id, jt):
        q = job["queue"]
        entry = self.next_expected(q, job["sq_idx"], m.ST_OK)
        if entry["status"] != m.ST_ABORTED:
            assert entry["status"] == m.ST_OK, \
                f"queue {q} SQ {job['sq_idx']}: launched, expected status {entry['status']:#x}" \
                f" detail {entry['detail']}"
        want = m.pack(m.FIELDS, entry["desc"])
        assert job["desc"] == want, f"queue {q} SQ {job['sq_idx']}: descriptor differs"
        self.expect_vfy(q, entry["desc"], job)
        jid = job["job_id"]
        assert jid < self.window, f"job id {jid} outside the window"
        assert jid not in self.jobs, f"job id {jid} handed out twice"
        assert jt_id == jid, "jt_wr_job_id_o differs from job_o.job_id"
        desc = entry["desc"]
        assert jt == {"queue": q, "sq_idx": job["sq_idx"], "tag": desc.get("tag", 0),
                      "dst_addr": desc.get("dst_addr", 0), "out_len": m.resolved_out_len(desc),
                      "irq": int(bool(desc.get("flags", 0) & m.F_IRQ))}, f"job table entry {jt}"
        status = self.job_status(q, job["sq_idx"])
        self.jobs[jid] = (q, job["sq_idx"], self.cycle + self.rng.randrange(*self.job_latency),
                          status)
        self.jobs_seen += 1
        self.max_inflight = max(self.max_inflight, len(self.jobs))

    def accept_dcpl(self, c):
        q = c["queue"]
        entry = self.next_expected(q, c["sq_idx"], c["status"])
        tag = entry["desc"].get("tag", 0)
        # DESC_ECC, DESC_BUS: the descriptor's words are unknown (a buffer error, or beats whose
        # data AXI leaves undefined), so the tag is 0 and the SQ index names the descriptor. A
        # descriptor whose read fails fails on every read, so also its ABORTED completion has
        # tag 0; an ECC flip hits one buffer write only, so an ABORTED completion of such a
        # descriptor (perhaps read again) may carry either tag.
        if c["status"] == m.ST_DESC_ECC or entry["err_beats"]:
            tag = 0
        assert c["tag"] == tag or (c["status"] == m.ST_ABORTED and entry["status"] ==
                                   m.ST_DESC_ECC and c["tag"] == 0), \
            f"queue {q} SQ {c['sq_idx']}: tag {c['tag']:#x} != {tag:#x}"
        if entry["err_beats"]:
            self.bus_err_cpls += 1
            self.bus_err_tag_beat += int(self.tag_beat() in entry["err_beats"])
            self.bus_err_aborted += int(c["status"] == m.ST_ABORTED)
        qq = self.queues[q]
        aborted_ok = qq.abort_cut is not None and qq.next_out - 1 >= qq.abort_cut
        if c["status"] == m.ST_ABORTED:
            assert aborted_ok, f"queue {q} SQ {c['sq_idx']}: ABORTED without an abort"
            assert c["detail"] == 0, "ABORTED with a detail"
        else:
            if qq.halt_policy and c["status"] in (m.ST_DESC_INVALID, m.ST_DESC_BUS,
                                                   m.ST_DESC_ECC):
                self.halt_events[q] += 1
            assert c["status"] == entry["status"], \
                f"queue {q} SQ {c['sq_idx']}: status {c['status']:#x} detail {c['detail']}," \
                f" expected {entry['status']:#x} detail {entry['detail']} ({entry['desc']})"
            if entry["detail"] is not None:
                assert c["detail"] == entry["detail"], \
                    f"queue {q} SQ {c['sq_idx']}: detail {c['detail']}, expected" \
                    f" {entry['detail']} ({entry['desc']})"
        self.records.append((q, c["status"], None))

    def check_all_done(self):
        self.dut._log.info("launch grants: %d through the buffer bypass, %d through a buffer read",
                           self.byp_grants, self.rd_grants)
        for qq in self.queues:
            assert qq.next_out == len(qq.subs), \
                f"queue {qq.q}: {len(qq.subs) - qq.next_out} descriptors never left"
            assert qq.done == len(qq.subs), f"queue {qq.q}: records missing"
        assert not self.jobs, "jobs still in flight"

    def sq_head(self, q):
        return (int(self.dut.sq_head_o.value) >> (q * RING_IDX_W)) & ((1 << RING_IDX_W) - 1)

    def halted(self, q):
        return (int(self.dut.halted_o.value) >> q) & 1

    def model_outstanding(self, q):
        """Completions outstanding of queue q as the specification counts them: jobs launched
        and not freed, and direct completions handed on whose record has no BRESP yet."""
        jobs = sum(1 for (qq, _, _, _) in self.jobs.values() if qq == q)
        dcpls = sum(1 for r in self.records if r[0] == q and r[2] is None)
        dcpls += sum(1 for f in self.cw_flight if f[1] == q and f[3] is None)
        return jobs + dcpls

    def inflight(self, q):
        return (int(self.dut.inflight_o.value) >> (q * 8)) & 0xFF


def enable_all(tb, queues=None, **fields):
    for q in queues if queues is not None else range(tb.nq):
        tb.configure(q, enable=1, **fields)


def valid_descs(tb, count, tag_base=0):
    return [m.random_valid(tb.rng, tb.ncx, tb.nkeys, tag_base + i) for i in range(count)]
