"""Behavioural key store on the cluster's key port, written from the interface contract
(doc/interfaces.rst, "Key store (eclk)" and "Key use in the cluster"): requests are valid/ready
with random ready backpressure. ACQUIRE checks valid (KEY_EMPTY), pending (KEY_ZEROIZED) and
the policy (KEY_POLICY) in that order and, with OK, makes the lane a holder; each ACQUIRE is
answered once, in request order, after a random delay. FETCH streams the held slot's key in
ceil(len / 8) beats (byte 0 in bits 7:0, bytes above nbytes zero) with random gaps, one FETCH
at a time; a slot with an injected uncorrectable word answers that beat with err and
invalidates the slot. RELEASE clears the holder. A zeroize of a held slot makes it pending and
raises key_kill_i of every holder until the last holder has released; then the slot is
cleared and its generation bumped. Protocol checks: FETCH and RELEASE only from a holder, one
ACQUIRE per job, every holder released before its job's STATUS word (checked by the tests
through holders())."""

from cluster_codes import (KEY_REQ_ACQUIRE, KEY_REQ_FETCH, KEY_REQ_RELEASE, ST_KEY_EMPTY,
                           ST_KEY_POLICY, ST_KEY_ZEROIZED)
from hce_codes import OP_HMAC, OP_KMAC, ST_OK
from tb_cycle_loop import reader

POL_HMAC_SHA256 = 1 << 2
POL_HMAC_SHA512 = 1 << 3
POL_KMAC128 = 1 << 4
POL_KMAC256 = 1 << 5
POL_ALL = POL_HMAC_SHA256 | POL_HMAC_SHA512 | POL_KMAC128 | POL_KMAC256
POL_MASKED_ONLY = 1 << 6  # MASKED_KECCAK builds: only masked jobs may use the slot

ALG_SHA224, ALG_SHA256, ALG_CSHAKE128, ALG_CSHAKE256 = 0, 1, 14, 15


def policy_bit(jop, alg):
    """Policy bit an ACQUIRE of (operation, algorithm code) needs."""
    if jop == OP_HMAC:
        return POL_HMAC_SHA256 if alg in (ALG_SHA224, ALG_SHA256) else POL_HMAC_SHA512
    if jop == OP_KMAC:
        return POL_KMAC128 if alg == ALG_CSHAKE128 else POL_KMAC256
    return 0


class KeySlot:
    def __init__(self):
        self.valid = False
        self.key = b""
        self.policy = 0
        self.gen = 0
        self.pending = False
        self.ecc_word = None  # word index answered with err on the next FETCH


class KeyStore:
    def __init__(self, env, rng, ready_prob=0.8, max_delay=5, beat_gap_prob=0.3, slots=16):
        self.env = env
        self.loop = env.loop
        self.dut = dut = env.dut
        self.rng = rng
        self.ready_prob = ready_prob
        self.max_delay = max_delay
        self.beat_gap_prob = beat_gap_prob
        self.slots = [KeySlot() for _ in range(slots)]
        self.hold = [None, None]  # slot held by each lane
        self.log = []  # (cycle, op, lane, slot, jop, alg)
        self.masked_log = []  # (cycle, op, lane, masked) of every request
        self.answers = []  # (due cycle, lane, status, len, gen)
        self.fetches = []  # queued FETCH streams: [lane, slot, beats]
        self.beat = None  # beat on the port: (lane, data, nbytes, last, err, share 1)
        self.kills = []  # (cycle, lane): key_kill_i raised
        self.last_activity = 0
        self._ready = None
        self._rsp_on = False
        self._kill = None
        self.on_acquire = None  # test hook: (cycle, lane, slot, status) of every ACQUIRE
        self.on_fetch = None  # test hook: (cycle, lane, slot) of every FETCH
        self.r_valid = reader(dut.key_req_valid_o)
        self.r_op = reader(dut.key_req_op_o)
        self.r_lane = reader(dut.key_req_lane_o)
        self.r_slot = reader(dut.key_req_slot_o)
        self.r_jop = reader(dut.key_req_jop_o)
        self.r_alg = reader(dut.key_req_alg_o)
        self.r_masked = reader(dut.key_req_masked_o)
        self.r_beat_ready = reader(dut.key_beat_ready_o)

    # ---- test controls ----------------------------------------------------------------------
    def load(self, slot, key, policy=POL_ALL):
        s = self.slots[slot]
        s.valid = True
        s.key = bytes(key)
        s.policy = policy
        s.gen = (s.gen + 1) & 0xFF
        s.pending = False
        s.ecc_word = None

    def zeroize(self, slot):
        """Zeroize now, or (held) mark pending until the holders release."""
        s = self.slots[slot]
        if slot in self.hold:
            s.pending = True
        else:
            self._clear(slot)

    def _clear(self, slot):
        s = self.slots[slot]
        s.valid = False
        s.key = b""
        s.policy = 0
        s.pending = False
        s.gen = (s.gen + 1) & 0xFF

    def holders(self):
        return [ln for ln in (0, 1) if self.hold[ln] is not None]

    def requests(self, op=None, lane=None):
        return [e for e in self.log if (op is None or e[1] == op) and
                (lane is None or e[2] == lane)]

    # ---- cycle loop ---------------------------------------------------------------------------
    def reset(self):
        self.answers = []
        self.fetches = []
        self.beat = None
        self.hold = [None, None]
        for s in self.slots:
            s.pending = False
        self._set_ready(0)
        dut = self.dut
        dut.key_rsp_valid_i.value = 0
        dut.key_beat_valid_i.value = 0
        dut.key_beat_data1_i.value = 0
        dut.key_kill_i.value = 0
        self._rsp_on = False
        self._kill = 0

    def _set_ready(self, val):
        if self._ready != val:
            self.dut.key_req_ready_i.value = val
            self._ready = val

    def idle(self):
        return not self.answers and not self.fetches and self.beat is None

    def drive(self, cycle):
        dut = self.dut
        p = self.ready_prob
        self._set_ready(1 if p >= 1.0 or self.rng.random() < p else 0)
        if self.answers and self.answers[0][0] <= cycle:
            _, lane, status, ln, gen = self.answers.pop(0)
            dut.key_rsp_valid_i.value = 1
            dut.key_rsp_lane_i.value = lane
            dut.key_rsp_status_i.value = status
            dut.key_rsp_len_i.value = ln
            dut.key_rsp_gen_i.value = gen
            self._rsp_on = True
        elif self._rsp_on:
            dut.key_rsp_valid_i.value = 0
            dut.key_rsp_len_i.value = self.rng.getrandbits(7)  # no meaning without valid
            self._rsp_on = False
        # Beats: the one on the port stays until taken; a new one after a random gap.
        if self.beat is None and self.fetches and self.rng.random() >= self.beat_gap_prob:
            lane, slot, beats = self.fetches[0]
            self.beat = beats.pop(0)
            if not beats:
                self.fetches.pop(0)
            lane, data, nb, last, err, share1 = self.beat
            dut.key_beat_valid_i.value = 1
            dut.key_beat_data1_i.value = share1
            dut.key_beat_lane_i.value = lane
            dut.key_beat_data_i.value = data
            dut.key_beat_nbytes_i.value = nb
            dut.key_beat_last_i.value = last
            dut.key_beat_err_i.value = err
        elif self.beat is None:
            dut.key_beat_valid_i.value = 0
        kill = 0
        for ln in (0, 1):
            if self.hold[ln] is not None and self.slots[self.hold[ln]].pending:
                kill |= 1 << ln
        if kill != self._kill:
            for ln in (0, 1):
                if kill >> ln & 1 and not self._kill >> ln & 1:
                    self.kills.append((cycle, ln))
            dut.key_kill_i.value = kill
            self._kill = kill

    def sample(self, cycle):
        if self.beat is not None and self.r_beat_ready():
            self.beat = None
            self.last_activity = cycle
        if not (self._ready and self.r_valid()):
            return
        self.last_activity = cycle
        op, lane, slot = self.r_op(), self.r_lane(), self.r_slot()
        jop, alg = self.r_jop(), self.r_alg()
        self.log.append((cycle, op, lane, slot, jop, alg))
        masked = self.r_masked()
        self.masked_log.append((cycle, op, lane, masked))
        if slot >= len(self.slots):
            self.loop.error(f"key request for slot {slot}")
            return
        s = self.slots[slot]
        if op == KEY_REQ_ACQUIRE:
            if self.hold[lane] is not None:
                self.loop.error(f"ACQUIRE of lane {lane} while it holds slot {self.hold[lane]}")
            if not s.valid:
                status = ST_KEY_EMPTY
            elif s.pending:
                status = ST_KEY_ZEROIZED
            elif not s.policy & policy_bit(jop, alg):
                status = ST_KEY_POLICY
            elif self.env.masked_build and s.policy & POL_MASKED_ONLY and not masked:
                status = ST_KEY_POLICY
            else:
                status = ST_OK
                self.hold[lane] = slot
            due = cycle + 1 + self.rng.randrange(self.max_delay + 1)
            if self.answers:
                due = max(due, self.answers[-1][0] + 1)
            self.answers.append((due, lane, status, len(s.key) if status == ST_OK else 0,
                                 s.gen if status == ST_OK else 0))
            if self.on_acquire:
                self.on_acquire(cycle, lane, slot, status)
        elif op == KEY_REQ_FETCH:
            if self.hold[lane] != slot:
                self.loop.error(f"FETCH of slot {slot} by lane {lane}, which holds "
                                f"{self.hold[lane]}")
                return
            beats = []
            key = s.key
            nwords = (len(key) + 7) // 8
            for w in range(nwords):
                chunk = key[8 * w:8 * w + 8]
                err = int(s.ecc_word == w)
                word = int.from_bytes(chunk, "little")
                # Key shares (MASKED_KECCAK builds, key page "Key shares"): a masked job's
                # beat carries share 0 and share 1 (random, bytes above nbytes zero), whose XOR
                # is the key; an unmasked job's beat the key and share 1 zero.
                share1 = 0
                if self.env.masked_build and masked:
                    share1 = self.rng.getrandbits(8 * len(chunk))
                beats.append((lane, word ^ share1, len(chunk), int(w == nwords - 1), err,
                              share1))
            if s.ecc_word is not None and s.ecc_word < nwords:
                # The store invalidates the slot (holders keep running until they release).
                s.ecc_word = None
                s.valid = False
                s.gen = (s.gen + 1) & 0xFF
            if beats:
                self.fetches.append([lane, slot, beats])
            if self.on_fetch:
                self.on_fetch(cycle, lane, slot)
        elif op == KEY_REQ_RELEASE:
            if self.hold[lane] != slot:
                self.loop.error(f"RELEASE of slot {slot} by lane {lane}, which holds "
                                f"{self.hold[lane]}")
                return
            if any(f[0] == lane for f in self.fetches) or \
                    (self.beat is not None and self.beat[0] == lane):
                self.loop.error(f"RELEASE of lane {lane} before its FETCH beats were taken")
            self.hold[lane] = None
            if s.pending and slot not in self.hold:
                self._clear(slot)
        else:
            self.loop.error(f"key request with op {op}")
