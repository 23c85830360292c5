"""Environment of the context-store unit tests: port drivers, a reference model written from
the interface contract and the unit page (doc/units/ctx.rst), and a per-cycle checker.

Timing rules the model follows (from the unit page): a request taken in cycle a has its RAM
cycle in a + 1 and a READ's response in a + 3 on its own port. A READ sees every WRITE taken in
cycle a or earlier (a WRITE of the same word taken in the same cycle included). Slot valid bits
change in the update cycle of their cause: a set_valid WRITE and an INVAL in a + 1, a register
invalidation in the cycle it is driven, an uncorrectable user READ in a + 3; a clear wins over
a set in the same cycle; slot_valid_o shows the result one cycle later and a READ's slot_valid
is the value after the updates of its RAM cycle. Every invalidation is reported on
inval_valid_o no earlier than 2 cycles after its update cycle; a report covers all earlier
invalidations of its slot, and none may stay unreported.

After reset requests are taken at once (the RAM is zeroed slot by slot beside them): a READ
of a slot not yet swept reads zero with slot_valid 0, and a WRITE may wait until its slot is
swept, for at most (NUM_CORES + 1) * 64 write-port cycles free of other WRITEs (the slot being
swept and the slots other ports wait for), bounded here by twice that, only while init_done_o
is low.

Conventions: inputs are driven after the falling edge; at ReadOnly the combinational outputs
(req_ready_o) show what the next rising edge samples.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from hce_scrub_rule import ScrubRuleModel

NUM_CORES = int(os.environ.get("HCE_NUM_CORES", "4"))
NUM_CONTEXTS = int(os.environ.get("HCE_NUM_CONTEXTS", "64"))
WIDX_W = 6
SLOT_WORDS = 1 << WIDX_W
DEPTH = NUM_CONTEXTS * SLOT_WORDS
CODE_W = 72
W_META = 0
W_USED = 49
OP_READ, OP_WRITE, OP_INVAL = 0, 1, 2

REQ_W = 2 + 6 + 6 + 1 + 64
RSP_W = 64 + 3
INVAL_LAT = 2
CLK_PS = 2500


def pack_req(op, slot, widx=0, set_valid=0, wdata=0):
    return (op << 77) | (slot << 71) | (widx << 65) | (set_valid << 64) | (wdata & (2**64 - 1))


def unpack_req(v):
    return (v >> 77) & 3, (v >> 71) & 63, (v >> 65) & 63, (v >> 64) & 1, v & (2**64 - 1)


def inj_word(arm, dbl=0, bit_a=0, bit_b=0):
    return (arm << 17) | (dbl << 16) | (bit_a << 8) | bit_b


def scrub_word(enable, interval):
    return (enable << 16) | (interval & 0xFFFF)


def addr_of(slot, widx):
    return slot * SLOT_WORDS + widx


class Req:
    """One request of a port sequence."""

    def __init__(self, op, slot, widx=0, set_valid=0, wdata=0, gap=0):
        self.op = op
        self.slot = slot
        self.widx = widx
        self.set_valid = set_valid
        self.wdata = wdata
        self.gap = gap  # idle cycles before it is offered
        self.offered = None
        self.taken = None

    def word(self):
        return pack_req(self.op, self.slot, self.widx, self.set_valid, self.wdata)


class CtxEnv:
    def __init__(self, dut, seed=1, stall_max=3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.n = NUM_CORES
        self.queues = [[] for _ in range(self.n)]
        self.cur = [None] * self.n
        self.gap = [0] * self.n
        self.cycle = 0
        # Model state
        self.mem = [(0, 0)] * DEPTH  # (data, err) after the initialization: zero, no error
        self.valid = [0] * NUM_CONTEXTS
        self.sched = {}  # update cycle -> (set slots, clear slots)
        self.expect_rsp = {}  # cycle -> (port, addr, data, err, slot_valid, bypass)
        self.inval_events = [[] for _ in range(NUM_CONTEXTS)]  # uncovered update cycles
        self.last_write = {}  # addr -> cycle of the last user write
        self.taken_writes = {}  # cycle -> [addr]
        self.csr = None  # (slot) driven in the current cycle
        self.inj_kind = 0
        self.inj_hits = []  # (cycle, addr)
        self.scrub_on = False
        self.scrub_evts = []  # (cycle, addr, corr, uncorr)
        self.scrub_rule = ScrubRuleModel()
        self.scrub_unc_seen = []
        self.repaired = 0
        self.user_evts = 0
        self.inval_pulses = []  # (cycle, slot)
        self.responses = [0] * self.n
        self.reads_taken = [0] * self.n
        self.taken = [0] * self.n
        self.max_wait = 0
        self.max_write_wait_init = 0
        self.init_done = True
        self.bypass_reads = 0
        self.errors = []
        self.init_cycles = None
        self.stall_max = stall_max
        self.inj_plan = None  # None, ("want", word, kind), ("arm", word, kind), ("release",)

    # ---------------------------------------------------------------------------------------------
    # Start, reset, initialization
    # ---------------------------------------------------------------------------------------------
    async def start(self, wait_init=True):
        dut = self.dut
        dut.req_valid_i.value = 0
        dut.req_i.value = 0
        dut.csr_inval_valid_i.value = 0
        dut.csr_inval_slot_i.value = 0
        dut.inj_i.value = 0
        dut.scrub_i.value = 0
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLK_PS, unit="ps").start())
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        if not wait_init:
            self.init_done = False
            return
        n = 0
        while True:
            await ReadOnly()
            assert int(dut.req_ready_o.value) == 0 or int(dut.init_done_o.value), "ready in init"
            if int(dut.init_done_o.value):
                break
            await RisingEdge(dut.clk_i)
            n += 1
            assert n <= DEPTH + 8, "initialization does not end"
        self.init_cycles = n
        await RisingEdge(dut.clk_i)

    async def reset(self, cycles=3):
        """Asserts rst_ni between two edges under traffic, drops every sequence and model
        state, and waits for the initialization again."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        await Timer(CLK_PS // 4, unit="ps")
        dut.rst_ni.value = 0
        dut.req_valid_i.value = 0
        dut.csr_inval_valid_i.value = 0
        dut.inj_i.value = 0
        dut.scrub_i.value = 0
        self.__init__(dut, seed=self.rng.getrandbits(32), stall_max=self.stall_max)
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        n = 0
        while True:
            await ReadOnly()
            if int(dut.req_ready_o.value) and not int(dut.init_done_o.value):
                self.fail("ready during the initialization")
            if int(dut.slot_valid_o.value) or int(dut.inval_valid_o.value):
                self.fail("slot state not reset")
            if int(dut.init_done_o.value):
                break
            await RisingEdge(dut.clk_i)
            n += 1
            assert n <= DEPTH + 8, "initialization does not end"
        self.init_cycles = n
        await RisingEdge(dut.clk_i)

    # ---------------------------------------------------------------------------------------------
    # Sequences
    # ---------------------------------------------------------------------------------------------
    def push(self, port, req):
        if not self.queues[port]:
            self.gap[port] = req.gap
        self.queues[port].append(req)

    def idle_ports(self):
        return all(not q for q in self.queues) and all(c is None for c in self.cur)

    # ---------------------------------------------------------------------------------------------
    # One cycle
    # ---------------------------------------------------------------------------------------------
    async def step(self, csr_slot=None, inj=None, scrub=None):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        valid = 0
        word = 0
        for p in range(self.n):
            if self.cur[p] is None and self.queues[p]:
                if self.gap[p] > 0:
                    self.gap[p] -= 1
                else:
                    self.cur[p] = self.queues[p].pop(0)
                    self.gap[p] = self.queues[p][0].gap if self.queues[p] else 0
                    self.cur[p].offered = self.cycle
            if self.cur[p] is not None:
                valid |= 1 << p
                word |= self.cur[p].word() << (p * REQ_W)
        dut.req_valid_i.value = valid
        dut.req_i.value = word
        if csr_slot is not None:
            dut.csr_inval_valid_i.value = 1
            dut.csr_inval_slot_i.value = csr_slot
        else:
            dut.csr_inval_valid_i.value = 0
        if inj is not None:
            dut.inj_i.value = inj
        elif self.inj_plan is not None and self.inj_plan[0] == "arm":
            # The WRITE taken in the previous cycle is in its RAM cycle now.
            dut.inj_i.value = self.inj_plan[1]
            self.inj_kind = self.inj_plan[2]
            self.inj_plan = ("release",)
        elif self.inj_plan is not None and self.inj_plan[0] == "release":
            dut.inj_i.value = 0
            self.inj_plan = None
        if scrub is not None:
            dut.scrub_i.value = scrub
            self.scrub_on = self.scrub_on or bool(scrub >> 16)
        await ReadOnly()
        self.check(csr_slot)
        await RisingEdge(dut.clk_i)
        self.cycle += 1

    def fail(self, msg):
        raise AssertionError(f"cycle {self.cycle}: {msg}")

    def sched_upd(self, u, sets=(), clears=()):
        s, c = self.sched.setdefault(u, (set(), set()))
        s.update(sets)
        c.update(clears)

    def check(self, csr_slot):
        dut = self.dut
        c = self.cycle
        ready = int(dut.req_ready_o.value)
        if int(dut.init_done_o.value):
            self.init_done = True
        # Injection fired in this cycle: it hit the RAM write of this cycle, which is the user
        # WRITE taken in the previous cycle (the tests arm it with the scrub off).
        if int(dut.inj_fired_o.value):
            ws = self.taken_writes.get(c - 1, [])
            if len(ws) != 1:
                self.fail(f"injection fired without a user write in its RAM cycle ({ws})")
            a = ws[0]
            self.mem[a] = (self.mem[a][0], self.inj_kind)
            self.inj_hits.append((c, a))
        self.taken_writes.pop(c - 2, None)
        # Requests taken in this cycle: writes first (a READ of the same cycle sees them).
        taken = []
        for p in range(self.n):
            r = self.cur[p]
            if r is not None and (ready >> p) & 1:
                taken.append((p, r))
                r.taken = c
                self.max_wait = max(self.max_wait, c - r.offered)
                self.cur[p] = None
                self.taken[p] += 1
            elif r is not None and r.op == OP_WRITE and not self.init_done:
                self.max_write_wait_init = max(self.max_write_wait_init, c - r.offered)
                if c - r.offered >= 2 * (self.n + 1) * SLOT_WORDS:
                    self.fail(f"port {p}: WRITE waited {c - r.offered} cycles after reset")
            elif r is not None and c - r.offered >= self.n:
                self.fail(f"port {p} waited {c - r.offered} cycles")
        wr_now = set()
        for p, r in taken:
            if r.op == OP_WRITE and self.inj_plan is not None and self.inj_plan[0] == "want":
                self.inj_plan = ("arm",) + self.inj_plan[1:]
            if r.op == OP_WRITE:
                a = addr_of(r.slot, r.widx)
                self.mem[a] = (r.wdata, 0)
                self.last_write[a] = c
                wr_now.add(a)
                self.taken_writes.setdefault(c, []).append(a)
                if r.set_valid:
                    self.sched_upd(c + 1, sets=[r.slot])
            elif r.op == OP_INVAL:
                self.sched_upd(c + 1, clears=[r.slot])
                self.inval_events[r.slot].append(c + 1)
        if csr_slot is not None and csr_slot < NUM_CONTEXTS:
            self.sched_upd(c, clears=[csr_slot])
            self.inval_events[csr_slot].append(c)
        nreads = 0
        for p, r in taken:
            if r.op == OP_READ:
                a = addr_of(r.slot, r.widx)
                data, err = self.mem[a]
                nreads += 1
                self.expect_rsp[c + 3] = [p, a, data, err, None, a in wr_now, r.slot, c]
                self.reads_taken[p] += 1
        if nreads > 1:
            self.fail("two READs taken in one cycle")
        # An uncorrectable user READ answered now clears its slot in this cycle's update.
        e = self.expect_rsp.get(c)
        if e is not None and e[3] == 2 and not e[5]:
            self.sched_upd(c, clears=[e[6]])
            self.inval_events[e[6]].append(c)
        # Valid-bit update of this cycle; READs whose RAM cycle is now (taken in c - 1) carry
        # the value after it.
        self.apply_update(c)
        e = self.expect_rsp.get(c + 2)
        if e is not None and e[4] is None:
            e[4] = self.valid[e[6]]
        self.check_outputs(c)

    def apply_update(self, u):
        sets, clears = self.sched.pop(u, (set(), set()))
        new = list(self.valid)
        for s in sets:
            new[s] = 1
        for s in clears:
            new[s] = 0
        # slot_valid_o in this cycle is the value after the previous cycle's updates.
        got = int(self.dut.slot_valid_o.value)
        exp = sum(b << i for i, b in enumerate(self.valid))
        if got != exp:
            self.fail(f"slot_valid_o {got:#x} != {exp:#x}")
        self.valid = new

    def check_outputs(self, c):
        dut = self.dut
        rsp_valid = int(dut.rsp_valid_o.value)
        evt = int(dut.evt_o.value)
        evt_corr, evt_uncorr, evt_addr = (evt >> 17) & 1, (evt >> 16) & 1, evt & 0xFFFF
        e = self.expect_rsp.pop(c, None)
        user_evt = False
        if e is None:
            if rsp_valid:
                self.fail(f"response without a READ: {rsp_valid:#x}")
        else:
            p, a, data, err, sv, byp, slot, taken = e
            if rsp_valid != (1 << p):
                self.fail(f"response on {rsp_valid:#x}, expected port {p} (READ of {a})")
            rsp = (int(dut.rsp_o.value) >> (p * RSP_W)) & ((1 << RSP_W) - 1)
            rdata, rsv, rcorr, runc = rsp >> 3, (rsp >> 2) & 1, (rsp >> 1) & 1, rsp & 1
            self.responses[p] += 1
            if byp:
                err = 0
                self.bypass_reads += 1
            if err == 1 and self.scrub_on and rcorr == 0:
                # Repaired by the scrub before this READ.
                err = 0
                if self.mem[a] == (data, 1):
                    self.mem[a] = (data, 0)
                self.repaired += 1
            if rsv != sv:
                self.fail(f"READ of slot {slot} word {a % SLOT_WORDS}: slot_valid {rsv} != {sv}")
            if rcorr != int(err == 1) or runc != int(err == 2):
                self.fail(f"READ of {a}: corr {rcorr} uncorr {runc}, expected error kind {err}")
            if err != 2 and rdata != data:
                self.fail(f"READ of {a} taken in {taken}: data {rdata:#x} != {data:#x}")
            if not byp:
                user_evt = True
                if (evt_corr, evt_uncorr) != (rcorr, runc) or (err and evt_addr != a):
                    self.fail(f"evt {evt:#x} does not match the READ of {a}")
                if err:
                    self.user_evts += 1
        if not user_evt and (evt_corr or evt_uncorr):
            # A scrub read (2 cycles ago) of a word in error.
            if not self.scrub_on:
                self.fail(f"ECC event {evt:#x} without a read")
            st = self.mem[evt_addr][1] if evt_addr < DEPTH else None
            recent = c - self.last_write.get(evt_addr, -10) <= 3
            if not recent and st != (1 if evt_corr else 2):
                self.fail(f"scrub event {evt:#x} on a word in state {st}")
            self.scrub_evts.append((c, evt_addr, evt_corr, evt_uncorr))
        # Scrub reports of uncorrectable words: the report rule's model (dv/model) on the scrub
        # controller's RAM-side signals, and the store's port equal to the controller's report.
        rule_err = self.scrub_rule.step_dut(dut.u_scrub)
        if rule_err:
            self.fail(f"scrub report rule: {rule_err}")
        su = int(dut.scrub_uncorr_o.value)
        if su != int(dut.u_scrub.uncorr_o.value):
            self.fail(f"scrub_uncorr_o {su} is not the scrub controller's report")
        if su:
            sa = int(dut.scrub_uncorr_addr_o.value)
            if sa != int(dut.u_scrub.uncorr_addr_o.value):
                self.fail(f"scrub_uncorr_addr_o {sa} is not the reported address")
            self.scrub_unc_seen.append(sa)
        # Invalidation reports.
        if int(dut.inval_valid_o.value):
            s = int(dut.inval_slot_o.value)
            if s >= NUM_CONTEXTS:
                self.fail(f"report of slot {s}")
            ev = self.inval_events[s]
            covered = [t for t in ev if t <= c - INVAL_LAT]
            if not covered:
                self.fail(f"invalidation report of slot {s} without a cause ({ev})")
            self.inval_events[s] = [t for t in ev if t > c - INVAL_LAT]
            self.inval_pulses.append((c, s))
        bound = NUM_CONTEXTS + 1
        for s in range(NUM_CONTEXTS):
            if self.inval_events[s] and c - self.inval_events[s][0] > bound:
                self.fail(f"invalidation of slot {s} in cycle {self.inval_events[s][0]} unreported")

    async def run_until_idle(self, limit=200000, **kw):
        n = 0
        while not self.idle_ports():
            await self.step(**kw)
            n += 1
            if n > limit:
                self.fail("watchdog: port sequences did not finish")
        await self.drain()

    async def drain(self, cycles=None):
        for _ in range(cycles if cycles is not None else NUM_CONTEXTS + 8):
            await self.step()

    def finish(self):
        for p in range(self.n):
            if self.responses[p] != self.reads_taken[p]:
                self.fail(f"port {p}: {self.responses[p]} responses, {self.reads_taken[p]} READs")
        if self.expect_rsp:
            self.fail(f"responses missing: {sorted(self.expect_rsp)}")
        for s in range(NUM_CONTEXTS):
            if self.inval_events[s]:
                self.fail(f"slot {s}: invalidations {self.inval_events[s]} unreported")

    def inject_next_write(self, dbl, bit_a, bit_b=0):
        """Arms the injection in the RAM cycle of the next WRITE taken (any port)."""
        kind = 2 if dbl and bit_a != bit_b else 1
        self.inj_plan = ("want", inj_word(1, dbl, bit_a, bit_b), kind)

    # ---------------------------------------------------------------------------------------------
    # Sequence helpers
    # ---------------------------------------------------------------------------------------------
    def save(self, port, slot, words=None, gap_max=0):
        """A save: the words (default 1..48) and last META with set_valid."""
        rng = self.rng
        words = list(range(1, W_USED)) if words is None else words
        out = {}
        for w in words:
            d = rng.getrandbits(64)
            out[w] = d
            self.push(port, Req(OP_WRITE, slot, w, 0, d, gap=rng.randint(0, gap_max)))
        meta = rng.getrandbits(64)
        out[W_META] = meta
        self.push(port, Req(OP_WRITE, slot, W_META, 1, meta, gap=rng.randint(0, gap_max)))
        return out

    def restore(self, port, slot, words=None, gap_max=0):
        rng = self.rng
        words = list(range(0, W_USED)) if words is None else words
        for w in words:
            self.push(port, Req(OP_READ, slot, w, gap=rng.randint(0, gap_max)))
