"""Environment of the key-store unit tests: port drivers, a reference model written from the
interface contract (doc/interfaces.rst, "Key store") and the unit page (doc/units/key.rst),
and a per-cycle checker.

Timing rules the model follows (unit page): after reset nothing is taken until init_done_o.
Load engine: an operation at the FIFO head on a slot at or above NUM_KEYS is taken at once and
changes nothing. An operation on an existing slot is decoded in the first cycle h it is at the
head while its slot has no set-aside operation and no other head is decoded; its slot is pending
from h + 1. In each later cycle, with b = "the slot has a holder or a FETCH stream" (observed on
the load engine's busy input and checked against the model's holders and streams): not b and the
write engine idle and no set-aside operation eligible -> written in the next eight cycles,
taken in the last; b and a zeroize -> set aside (waiting-zeroize bit), taken; b and a load with
the parked-load register free -> parked, taken; else it stays. The idle write engine takes, in
this order, the parked load, then the lowest waiting zeroize, then the head, each only when its
slot is not busy. A slot is pending while it has a decoded, set-aside or written operation. Slot
valid, len, policy and generation change in the cycle after the last write. An ACQUIRE taken in
cycle a is answered in a + 1 from the state of cycle a; with ST_OK the lane holds the slot from
a + 1; a RELEASE taken in a frees it from a + 1. key_kill_o of a lane is high exactly while it
holds a pending slot. A FETCH taken in a streams ceil(len / 8) beats of the slot's key when the
lane holds the slot and it is valid and not pending in a, else beats of zero; beats of one
cluster come in FETCH order.

Key shares (MASKED=1, key page "Key shares"): a load carries share 1 of its key on load_key1_i
(a CSR-style load zero); the slot's key is the XOR of the two. A masked FETCH's beats carry
share 0 in the beat and share 1 on beat_data1_o, whose XOR is the key (bytes at and above
nbytes zero in both); an unmasked FETCH's beats carry the key and a zero share 1. Share 1's
words have their own error state (ram_err1), ECC events on evt1_o and scrub reports on
scrub1_valid_o at address DEPTH + {slot, word}; inj_share1 sends the injection to share 1. The
store's PRNG is seeded by the environment before the first load (every seed word random).

Conventions: inputs are driven after the falling edge; at ReadOnly the combinational outputs
(req_ready_o, load_ready_o) show what the next rising edge samples.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from hce_scrub_rule import ScrubRuleModel

NUM_KEYS = int(os.environ.get("HCE_NUM_KEYS", "16"))
NUM_CORES = int(os.environ.get("HCE_NUM_CORES", "4"))
# MASKED=1 builds the store with MASKED_KECCAK (MASKED_ONLY checked).
MASKED = int(os.environ.get("HCE_MASKED", "0"))
LANES = 2
SLOT_WORDS = 8
DEPTH = NUM_KEYS * SLOT_WORDS
CODE_W = 72
CLK_PS = 2500

REQ_ACQUIRE, REQ_FETCH, REQ_RELEASE = 0, 1, 2
OP_HASH, OP_HMAC, OP_KMAC, OP_CHAIN, OP_TREE = 0, 1, 2, 3, 4
ALG_SHA224, ALG_SHA256, ALG_SHA384, ALG_SHA512, ALG_SHA512_224, ALG_SHA512_256 = range(6)
ALG_SHA3_256, ALG_SHAKE128, ALG_CSHAKE128, ALG_CSHAKE256 = 9, 12, 14, 15
ST_OK, ST_KEY_EMPTY, ST_KEY_POLICY, ST_KEY_ZEROIZED = 0x00, 0x0A, 0x0B, 0x0C

POL_SIDEBAND, POL_HMAC256, POL_HMAC512, POL_KMAC128, POL_KMAC256 = 1, 4, 8, 16, 32
POL_ALL = POL_HMAC256 | POL_HMAC512 | POL_KMAC128 | POL_KMAC256
POL_MASKED_ONLY = 64

# hce_key_req_t: masked (bit 23, the MASKED_ONLY check of a masked build), op, lane, slot,
# jop, alg.
REQ_W = 1 + 2 + 1 + 8 + 8 + 4
RSP_W = 1 + 8 + 7 + 8
BEAT_W = 1 + 64 + 4 + 1 + 1


def pack_load(zeroize, slot, length, policy, key):
    return (zeroize << 535) | (slot << 527) | (length << 520) | (policy << 512) | key


def pack_req(op, lane, slot, jop=OP_HMAC, alg=ALG_SHA256, masked=0):
    return (masked << 23) | (op << 21) | (lane << 20) | (slot << 12) | (jop << 4) | alg


def inj_word(arm, dbl=0, bit_a=0, bit_b=0):
    return (arm << 17) | (dbl << 16) | (bit_a << 8) | bit_b


def scrub_word(enable, interval):
    return (enable << 16) | (interval & 0xFFFF)


def policy_ok(policy, jop, alg, masked=0):
    """The policy table of the contract; MASKED_ONLY refuses an unmasked job in a masked build
    after the table's check."""
    if MASKED and (policy & POL_MASKED_ONLY) and not masked:
        return False
    if jop == OP_HMAC:
        if alg in (ALG_SHA224, ALG_SHA256):
            return bool(policy & POL_HMAC256)
        if alg in (ALG_SHA384, ALG_SHA512, ALG_SHA512_224, ALG_SHA512_256):
            return bool(policy & POL_HMAC512)
        return False
    if jop == OP_KMAC:
        if alg == ALG_CSHAKE128:
            return bool(policy & POL_KMAC128)
        if alg == ALG_CSHAKE256:
            return bool(policy & POL_KMAC256)
    return False


def key_words(key, length):
    """The eight RAM words of a key of length bytes (bytes at and above length zero)."""
    length = min(length, 64)
    masked = key & ((1 << (8 * length)) - 1)
    return [(masked >> (64 * w)) & (2**64 - 1) for w in range(SLOT_WORDS)]


class Slot:
    def __init__(self):
        self.valid = 0
        self.len = 0
        self.policy = 0
        self.gen = 0
        self.words = [0] * SLOT_WORDS


class Op:
    def __init__(self, zeroize, slot, length=0, policy=0, key=0, gap=0, key1=0):
        self.zeroize = zeroize
        self.key1 = key1  # share 1 on load_key1_i (the key is key ^ key1)
        self.slot = slot
        self.len = length
        self.policy = policy
        self.key = key
        self.gap = gap
        self.head = None  # cycle decoded
        self.left = None  # cycle taken from the FIFO
        self.taken = None  # cycle of its last write

    def word(self):
        return pack_load(self.zeroize, self.slot, self.len, self.policy, self.key)


class Req:
    def __init__(self, op, lane, slot, jop=OP_HMAC, alg=ALG_SHA256, gap=0, masked=0):
        self.op = op
        self.masked = masked
        self.lane = lane
        self.slot = slot
        self.jop = jop
        self.alg = alg
        self.gap = gap
        self.offered = None
        self.taken = None
        self.status = None

    def word(self):
        return pack_req(self.op, self.lane, self.slot, self.jop, self.alg, self.masked)


class KeyEnv:
    def __init__(self, dut, seed=1, beat_ready=1.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.n = NUM_CORES
        self.cycle = 0
        self.beat_ready = beat_ready
        self.slots = [Slot() for _ in range(NUM_KEYS)]
        self.ram_err = [0] * DEPTH  # 0 clean, 1 single-bit, 2 double-bit error
        self.ram_err1 = [0] * DEPTH  # the same for share 1's RAM (MASKED)
        self.inj_share1 = 0  # the injection targets share 1 (MASKED)
        self.events1 = []  # (cycle, corr, uncorr, addr) of evt1_o
        self.scrub_reports1 = []
        self.scrub_rule1 = ScrubRuleModel() if MASKED else None
        self.share1_beats = []  # share-1 words of masked FETCH beats (MASKED)
        self.holders = {}  # (port, lane) -> slot
        self.hold_upd = []  # holder changes applied at the next cycle
        self.loads = []
        # Load engine model
        self.head_op = None  # decoded head
        self.zwait = {}  # slot -> waiting zeroize op
        self.park = None  # parked load op
        self.wr = None  # (op, src, slot, first write cycle)
        self.last_held = {}  # slot -> last cycle it had a holder
        self.busy = 0
        self.reqs = [[] for _ in range(self.n)]
        self.cur = [None] * self.n
        self.gap = [0] * self.n
        self.expect_rsp = {}  # cycle -> (port, lane, status, len, gen)
        self.expect_beats = [[] for _ in range(self.n)]  # (lane, data, nbytes, last, err, addr)
        self.streams = [[] for _ in range(self.n)]  # slots of FETCHes with beats left
        self.responses = []
        self.beats_seen = [0] * self.n
        self.kill_seen = set()
        self.inj_fired = []
        self.events = []  # (cycle, corr, uncorr, addr)
        self.scrub_reports = []
        self.scrub_rule = ScrubRuleModel()
        self.fuzzy_valid = set()  # slots whose valid bit may move with a pending error beat
        self.done_ops = []
        self.max_wait = 0
        self.errors = 0

    # ---------------------------------------------------------------------------------------------
    # Start and reset
    # ---------------------------------------------------------------------------------------------
    def drive_idle(self):
        dut = self.dut
        dut.load_valid_i.value = 0
        dut.load_i.value = 0
        dut.req_valid_i.value = 0
        dut.req_i.value = 0
        dut.beat_ready_i.value = 0
        dut.inj_i.value = 0
        dut.scrub_i.value = 0
        dut.load_key1_i.value = 0
        dut.inj_share1_i.value = 0
        dut.seed_valid_i.value = 0
        dut.seed_i.value = 0

    async def seed_source(self):
        """Entropy distribution of a masked build: a fresh random word on offer every cycle."""
        dut = self.dut
        rng = random.Random(self.rng.getrandbits(32))
        while True:
            await FallingEdge(dut.clk_i)
            dut.seed_valid_i.value = 1
            dut.seed_i.value = rng.getrandbits(64)
    async def start(self):
        dut = self.dut
        self.drive_idle()
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        # Reset is applied before the first clock edge, so no checker samples random state.
        await Timer(CLK_PS, unit="ps")
        cocotb.start_soon(Clock(dut.clk_i, CLK_PS, unit="ps").start())
        if MASKED:
            cocotb.start_soon(self.seed_source())
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await self.wait_init()

    async def wait_init(self):
        dut = self.dut
        n = 0
        while True:
            await ReadOnly()
            if int(dut.init_done_o.value):
                break
            if int(dut.slot_valid_o.value) or int(dut.slot_pending_o.value):
                self.fail("slot state not reset")
            if int(dut.key_kill_o.value) or int(dut.rsp_valid_o.value):
                self.fail("kill or response during the initialization")
            await RisingEdge(dut.clk_i)
            n += 1
            assert n <= DEPTH + 8, "initialization does not end"
        assert n >= DEPTH, f"initialization took {n} cycles for {DEPTH} words"
        self.init_cycles = n
        # MASKED: a load waits for the PRNG's first value (8 seed words, then 20 cycles), so
        # the sequences start once it is offered (a load's timing is then the model's).
        m = 0
        while MASKED and not int(dut.u_store.gen_share1.u_prng.rnd_ready_o.value):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            m += 1
            assert m <= 64, "key-store PRNG not seeded 64 cycles after the initialization"
        await RisingEdge(dut.clk_i)

    async def reset(self, cycles=3):
        """Asserts rst_ni between two edges and drops every sequence and model state."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        await Timer(CLK_PS // 4, unit="ps")
        dut.rst_ni.value = 0
        self.drive_idle()
        seed = self.rng.getrandbits(32)
        self.__init__(dut, seed=seed, beat_ready=self.beat_ready)
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await self.wait_init()

    # ---------------------------------------------------------------------------------------------
    # Sequences
    # ---------------------------------------------------------------------------------------------
    def load(self, slot, key=None, length=None, policy=POL_ALL, gap=0, key1=None):
        """A load of key (the XOR of the shares); key1 is share 1 on the port (MASKED: random
        unless given, 0 for a CSR-style load; ignored without the option)."""
        key = self.rng.getrandbits(512) if key is None else key
        length = self.rng.randint(0, 64) if length is None else length
        if key1 is None:
            key1 = self.rng.getrandbits(512) if MASKED else 0
        op = Op(0, slot, length, policy, key ^ key1, gap, key1)
        self.loads.append(op)
        return op

    def zeroize(self, slot, gap=0, junk=True):
        # The key and length fields of a zeroize are ignored: fill them to prove it.
        key = self.rng.getrandbits(512) if junk else 0
        op = Op(1, slot, 64 if junk else 0, 0xFF if junk else 0, key, gap)
        self.loads.append(op)
        return op

    def push(self, port, req):
        if self.cur[port] is None and not self.reqs[port]:
            self.gap[port] = req.gap
        self.reqs[port].append(req)
        return req

    def acquire(self, port, lane, slot, jop=OP_HMAC, alg=ALG_SHA256, gap=0, masked=0):
        return self.push(port, Req(REQ_ACQUIRE, lane, slot, jop, alg, gap, masked))

    def fetch(self, port, lane, slot, gap=0, masked=0):
        return self.push(port, Req(REQ_FETCH, lane, slot, gap=gap, masked=masked))

    def release(self, port, lane, slot=0, gap=0):
        return self.push(port, Req(REQ_RELEASE, lane, slot, gap=gap))

    def idle(self):
        return (not self.loads and self.wr is None and self.park is None and not self.zwait and
                all(not q for q in self.reqs) and
                all(c is None for c in self.cur) and all(not b for b in self.expect_beats) and
                not self.expect_rsp)

    # ---------------------------------------------------------------------------------------------
    # One cycle
    # ---------------------------------------------------------------------------------------------
    def fail(self, msg):
        raise AssertionError(f"cycle {self.cycle}: {msg}")

    async def step(self, inj=None, scrub=None):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        # Load port: the head entry is offered until taken.
        if self.loads and self.loads[0].gap > 0 and self.loads[0].head is None:
            self.loads[0].gap -= 1
            dut.load_valid_i.value = 0
        elif self.loads:
            dut.load_valid_i.value = 1
            dut.load_i.value = self.loads[0].word()
            dut.load_key1_i.value = self.loads[0].key1 if MASKED else 0
        else:
            dut.load_valid_i.value = 0
        valid = 0
        word = 0
        for p in range(self.n):
            if self.cur[p] is None and self.reqs[p]:
                if self.gap[p] > 0:
                    self.gap[p] -= 1
                else:
                    self.cur[p] = self.reqs[p].pop(0)
                    self.gap[p] = self.reqs[p][0].gap if self.reqs[p] else 0
                    self.cur[p].offered = self.cycle
            if self.cur[p] is not None:
                valid |= 1 << p
                word |= self.cur[p].word() << (p * REQ_W)
        dut.req_valid_i.value = valid
        dut.req_i.value = word
        ready = 0
        for p in range(self.n):
            if self.rng.random() < self.beat_ready:
                ready |= 1 << p
        dut.beat_ready_i.value = ready
        if inj is not None:
            dut.inj_i.value = inj
            dut.inj_share1_i.value = self.inj_share1
        if scrub is not None:
            dut.scrub_i.value = scrub
        await ReadOnly()
        self.check(ready)
        await RisingEdge(dut.clk_i)
        self.cycle += 1

    def pending_set(self):
        pend = set(self.zwait)
        if self.park is not None:
            pend.add(self.park.slot)
        if self.head_op is not None:
            pend.add(self.head_op.slot)
        if self.wr is not None:
            pend.add(self.wr[2])
        return pend

    def engine(self, c):
        """Load engine of cycle c: expected load_ready_o and the state of cycle c + 1."""
        head = self.loads[0] if self.loads and self.loads[0].gap <= 0 and \
            int(self.dut.load_valid_i.value) else None
        busy = self.busy
        ready = False
        done = None
        if head is not None and head.slot >= NUM_KEYS:
            return True, None, head, None
        nxt_head = self.head_op
        wr = self.wr
        # Set aside the decoded head whose slot is busy.
        h = self.head_op
        set_aside = None
        if h is not None and (busy >> h.slot) & 1 and not (wr is not None and wr[1] == "head"):
            if h.zeroize:
                set_aside = "zero"
            elif self.park is None:
                set_aside = "park"
        # Write engine.
        if wr is not None:
            op, src, slot, first = wr
            if c - first == 7:
                done = wr
                if src == "head":
                    ready = True
        else:
            if self.park is not None and not (busy >> self.park.slot) & 1:
                wr = (self.park, "park", self.park.slot, c + 1)
            else:
                park_slot = self.park.slot if self.park is not None else None
                elig = [z for z in sorted(self.zwait) if z != park_slot and not (busy >> z) & 1]
                if elig:
                    wr = (self.zwait[elig[0]], "zero", elig[0], c + 1)
                elif h is not None and not (busy >> h.slot) & 1:
                    wr = (h, "head", h.slot, c + 1)
        if set_aside is not None:
            ready = True
        return ready, set_aside, head, (wr, done)

    def check(self, beat_ready):
        dut = self.dut
        c = self.cycle
        # Holder changes of the previous cycle take effect now.
        for key, value in self.hold_upd:
            if value is None:
                self.holders.pop(key, None)
            else:
                self.holders[key] = value
        self.hold_upd = []
        # Load engine: the busy input is checked against the model's holders and streams.
        self.busy = int(dut.u_store.u_load.busy_i.value)
        for sl in range(NUM_KEYS):
            held = sl in self.holders.values()
            if held:
                self.last_held[sl] = c
            b = (self.busy >> sl) & 1
            if held and not b:
                self.fail(f"slot {sl} has a holder but is not busy")
            if b and not held and not self.streams_of(sl):
                self.fail(f"slot {sl} busy without a holder or a stream")
        pend_set = self.pending_set()
        pend = pend_set
        # Slot state outputs.
        exp_pend = sum(1 << sl for sl in pend_set)
        got_pend = int(dut.slot_pending_o.value)
        if got_pend != exp_pend:
            self.fail(f"slot_pending_o {got_pend:#x} != {exp_pend:#x}")
        got_valid = int(dut.slot_valid_o.value)
        for s in range(NUM_KEYS):
            if s not in self.fuzzy_valid and ((got_valid >> s) & 1) != self.slots[s].valid:
                self.fail(f"slot_valid_o {got_valid:#x}: slot {s} expected "
                          f"{self.slots[s].valid}")
        kill = int(dut.key_kill_o.value)
        for p in range(self.n):
            for lane in range(LANES):
                exp = int(self.holders.get((p, lane), -1) in pend_set)
                got = (kill >> (p * LANES + lane)) & 1
                if got != exp:
                    self.fail(f"key_kill_o[{p}][{lane}] {got}, expected {exp}")
                if got:
                    self.kill_seen.add((p, lane))
        # Responses due now.
        self.check_rsp(c)
        # Requests taken.
        ready = int(dut.req_ready_o.value)
        valid = int(dut.req_valid_i.value)
        if ready & ~valid:
            self.fail(f"req_ready_o {ready:#x} without valid {valid:#x}")
        if bin(ready).count("1") > 1:
            self.fail(f"two requests taken in one cycle ({ready:#x})")
        for p in range(self.n):
            r = self.cur[p]
            if r is None:
                continue
            if (ready >> p) & 1:
                self.take_req(p, r, c, pend)
                self.cur[p] = None
                self.max_wait = max(self.max_wait, c - r.offered)
            elif r.op != REQ_FETCH and c - r.offered >= self.n:
                self.fail(f"port {p} waited {c - r.offered} cycles for a non-FETCH request")
        # Load engine: the slot changes in the next cycle, after this cycle's requests.
        self.step_engine(c)
        # Beats.
        bv = int(dut.beat_valid_o.value)
        beats = int(dut.beat_o.value)
        beats1 = int(dut.beat_data1_o.value)
        for p in range(self.n):
            if not (bv >> p) & 1 or not (beat_ready >> p) & 1:
                continue
            b = (beats >> (p * BEAT_W)) & ((1 << BEAT_W) - 1)
            lane, data = b >> 70, (b >> 6) & (2**64 - 1)
            nbytes, last, err = (b >> 2) & 0xF, (b >> 1) & 1, b & 1
            if not self.expect_beats[p]:
                self.fail(f"cluster {p}: beat without a FETCH ({b:#x})")
            e_lane, e_data, e_nb, e_last, e_err, addr, slot, blind, masked = \
                self.expect_beats[p].pop(0)
            if e_err == 1 and not blind:
                e_err = 0  # corrected
            data1 = (beats1 >> (p * 64)) & (2**64 - 1)
            if data1 >> (8 * nbytes):
                self.fail(f"cluster {p}: share 1 {data1:#018x} has bytes above nbytes {nbytes}")
            if MASKED and masked and not blind:
                self.share1_beats.append(data1)
                data ^= data1  # the key is the XOR of the beat's two shares
            elif data1:
                self.fail(f"cluster {p}: share 1 {data1:#018x} of an unmasked or blind FETCH")
            if (lane, nbytes, last) != (e_lane, e_nb, e_last):
                self.fail(f"cluster {p}: beat lane/nbytes/last {(lane, nbytes, last)} != "
                          f"{(e_lane, e_nb, e_last)}")
            if err != int(e_err == 2):
                self.fail(f"cluster {p}: beat err {err}, RAM word {addr} error kind {e_err}")
            if not err and data != e_data:
                self.fail(f"cluster {p}: beat data {data:#018x} != {e_data:#018x}")
            if err:
                # The store invalidated the slot and bumped its generation.
                s = self.slots[slot]
                s.valid = 0
                s.gen = (s.gen + 1) & 0xFF
                self.fuzzy_valid.discard(slot)
            if last:
                self.streams[p].pop(0)
            self.beats_seen[p] += 1
        # ECC events and scrub reports.
        evt = int(dut.evt_o.value)
        corr, unc, addr = (evt >> 17) & 1, (evt >> 16) & 1, evt & 0xFFFF
        if corr or unc:
            if addr >= DEPTH or self.ram_err[addr] != (1 if corr else 2):
                self.fail(f"ECC event {evt:#x} on a word in state "
                          f"{self.ram_err[addr] if addr < DEPTH else None}")
            self.events.append((c, corr, unc, addr))
        # Scrub reports: the report rule's model (dv/model) on the scrub controller's RAM-side
        # signals; the store's port is the controller's report.
        rule_err = self.scrub_rule.step_dut(dut.u_store.u_scrub)
        if rule_err:
            self.fail(f"scrub report rule: {rule_err}")
        if int(dut.scrub_valid_o.value) != int(dut.u_store.u_scrub.uncorr_o.value):
            self.fail("scrub_valid_o is not the scrub controller's report")
        if int(dut.scrub_valid_o.value):
            sa = int(dut.scrub_addr_o.value)
            if sa >= DEPTH or sa != int(dut.u_store.u_scrub.uncorr_addr_o.value):
                self.fail(f"scrub report of word {sa} is not the reported address")
            self.scrub_reports.append((c, sa))
        if int(dut.inj_fired_o.value):
            self.inj_fired.append(c)
        self.check_share1(c)

    def check_share1(self, c):
        """Share 1's ECC events and scrub reports (MASKED), none without the option."""
        dut = self.dut
        evt = int(dut.evt1_o.value)
        corr, unc, addr = (evt >> 17) & 1, (evt >> 16) & 1, evt & 0xFFFF
        if not MASKED:
            if evt or int(dut.scrub1_valid_o.value):
                self.fail(f"share-1 event {evt:#x} in a build without the option")
            return
        if corr or unc:
            a = addr - DEPTH
            if not 0 <= a < DEPTH or self.ram_err1[a] != (1 if corr else 2):
                self.fail(f"share-1 ECC event {evt:#x} on a word in state "
                          f"{self.ram_err1[a] if 0 <= a < DEPTH else None}")
            self.events1.append((c, corr, unc, a))
        sc1 = dut.u_store.gen_share1.u_scrub1
        rule_err = self.scrub_rule1.step_dut(sc1)
        if rule_err:
            self.fail(f"share-1 scrub report rule: {rule_err}")
        if int(dut.scrub1_valid_o.value) != int(sc1.uncorr_o.value):
            self.fail("scrub1_valid_o is not the share-1 scrub controller's report")
        if int(dut.scrub1_valid_o.value):
            sa = int(dut.scrub1_addr_o.value) - DEPTH
            if not 0 <= sa < DEPTH or sa != int(sc1.uncorr_addr_o.value):
                self.fail(f"share-1 scrub report of word {sa} is not the reported address")
            self.scrub_reports1.append((c, sa))

    def check_rsp(self, c):
        dut = self.dut
        rv = int(dut.rsp_valid_o.value)
        e = self.expect_rsp.pop(c, None)
        if e is None:
            if rv:
                self.fail(f"response without an ACQUIRE ({rv:#x})")
            return
        p, lane, status, length, gen, req = e
        if rv != 1 << p:
            self.fail(f"response on {rv:#x}, expected cluster {p}")
        r = (int(dut.rsp_o.value) >> (p * RSP_W)) & ((1 << RSP_W) - 1)
        got = (r >> 23, (r >> 15) & 0xFF, (r >> 8) & 0x7F, r & 0xFF)
        exp = (lane, status, length if status == ST_OK else got[2],
               gen if status == ST_OK else got[3])
        if got != exp:
            self.fail(f"ACQUIRE answer (lane, status, len, gen) {got} != {exp}")
        req.status = status
        self.responses.append((c, p, status))

    def step_engine(self, c):
        dut = self.dut
        exp_ready, set_aside, head, upd = self.engine(c)
        got_ready = int(dut.load_valid_i.value) and int(dut.load_ready_o.value)
        if bool(got_ready) != bool(exp_ready):
            self.fail(f"load_ready_o {got_ready}, expected {int(exp_ready)} (head "
                      f"{head and (head.zeroize, head.slot)}, decoded "
                      f"{self.head_op and self.head_op.slot}, set aside {set_aside}, busy "
                      f"{self.busy:#x}, park {self.park and self.park.slot}, waiting zeroizes "
                      f"{sorted(self.zwait)}, write {self.wr and self.wr[1:]})")
        if upd is None:
            # Dropped operation of a missing slot.
            op = self.loads.pop(0)
            op.left = op.taken = c
            return
        wr, done = upd
        # The head is decoded against this cycle's set-aside operations.
        blocked = head is not None and (head.slot in self.zwait or (
            self.park is not None and self.park.slot == head.slot))
        if done is not None:
            self.write_done(c, done)
            wr = None if wr is done else wr
        if set_aside is not None:
            op = self.head_op
            if set_aside == "zero":
                self.zwait[op.slot] = op
            else:
                self.park = op
        if exp_ready:
            op = self.loads.pop(0)
            if op is not self.head_op:
                self.fail("operation taken before it was decoded")
            op.left = c
            self.head_op = None
        self.wr = wr
        # Decode of the head for the next cycle.
        if self.head_op is None and head is not None and not exp_ready and not blocked:
            self.head_op = head
            head.head = c

    def write_done(self, c, wr):
        op, src, slot, first = wr
        op.taken = c
        if self.last_held.get(slot, -100) >= first - 1:
            self.fail(f"operation on slot {slot} written while a lane held it")
        if src == "zero":
            del self.zwait[slot]
        elif src == "park":
            self.park = None
        s = self.slots[slot]
        s.valid = 0 if op.zeroize else 1
        s.len = 0 if op.zeroize else min(op.len, 64)
        s.policy = 0 if op.zeroize else op.policy
        s.gen = (s.gen + 1) & 0xFF
        s.words = [0] * SLOT_WORDS if op.zeroize else key_words(op.key ^ op.key1, op.len)
        base = slot * SLOT_WORDS
        for w in range(SLOT_WORDS):
            self.ram_err[base + w] = 0
            self.ram_err1[base + w] = 0
        errs = self.ram_err1 if (MASKED and self.inj_share1) else self.ram_err
        for f in self.inj_fired:
            if c - 7 <= f <= c:
                errs[base + 7 - (c - f)] = self.inj_kind
        self.done_ops.append(op)

    inj_kind = 1

    def streams_of(self, slot):
        return any(slot in st for st in self.streams)

    def take_req(self, p, r, c, pend):
        r.taken = c
        in_range = r.slot < NUM_KEYS
        s = self.slots[r.slot] if in_range else None
        if r.op == REQ_ACQUIRE:
            if not in_range or not s.valid:
                st = ST_KEY_EMPTY
            elif r.slot in pend:
                st = ST_KEY_ZEROIZED
            elif not policy_ok(s.policy, r.jop, r.alg, r.masked):
                st = ST_KEY_POLICY
            else:
                st = ST_OK
            self.expect_rsp[c + 1] = (p, r.lane, st, s.len if s else 0, s.gen if s else 0, r)
            if st == ST_OK:
                self.hold_upd.append(((p, r.lane), r.slot))
        elif r.op == REQ_RELEASE:
            self.hold_upd.append(((p, r.lane), None))
        else:
            right = (in_range and self.holders.get((p, r.lane)) == r.slot and s.valid and
                     r.slot not in pend)
            length = min(s.len, 64) if in_range else 0
            nw = (length + 7) // 8
            if nw:
                self.streams[p].append(r.slot)
            for w in range(nw):
                nb = min(8, length - 8 * w)
                data = s.words[w] & ((1 << (8 * nb)) - 1) if right else 0
                addr = r.slot * SLOT_WORDS + w
                err = max(self.ram_err[addr], self.ram_err1[addr]) if right else 0
                if err == 2:
                    self.fuzzy_valid.add(r.slot)
                self.expect_beats[p].append((r.lane, data, nb, int(w == nw - 1), err, addr,
                                             r.slot, not right, r.masked))

    async def run_until_idle(self, limit=20000, **kw):
        n = 0
        while not self.idle():
            await self.step(**kw)
            n += 1
            if n > limit:
                self.fail(f"watchdog: sequences did not finish (loads {len(self.loads)}, "
                          f"beats {[len(b) for b in self.expect_beats]})")
        await self.drain(4)

    async def drain(self, cycles=4, **kw):
        for _ in range(cycles):
            await self.step(**kw)

    def finish(self):
        if self.expect_rsp:
            self.fail(f"responses missing: {sorted(self.expect_rsp)}")
        for p in range(self.n):
            if self.expect_beats[p]:
                self.fail(f"cluster {p}: {len(self.expect_beats[p])} beats missing")
