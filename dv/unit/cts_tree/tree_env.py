"""Environment of the hce_cts_tree unit test: the cluster around the tree sequencer, modelled
from the interface contract.

Components (one per-cycle loop, tb_cycle_loop.CycleLoop):
  JobCtl     the cluster controller's start, kill, done, error and idle signals
  SeqModel   the lane's sequencer and read DMA: the template segment first, then the tree
             sequencer's read commands in order over a test memory (random command stalls,
             latency and gaps); a spill read is held until spill_seq_ok(done, spill_seq)
  CoreModel  the controller, padding unit, core and squeeze for passes: takes pass
             descriptors and messages (random stalls), hashes prefix || message with hashlib
             and returns node_len bytes of feedback after a core latency; the last pass's
             digest is the root
  OutModel   the output mux and write DMA: takes spill bursts and the one-leaf root (random
             backpressure), writes spill bursts to the scratch memory and counts their BRESPs
             after a random delay (the core's spill_done_cnt)
  Ras        node-stack injection and scrub control, ECC event and scrub report monitor
Checks: every handshake (payload and valid held while stalled, except in a kill cycle), leaf
read addresses and lengths, spill-read addresses and sequence numbers, spill-burst layout, pass
descriptors, the rule that a pass is offered only after the previous feedback, the root against
tree_model, idle after the job.
"""

import random

from hce_scrub_rule import ScrubRuleModel
from tb_cycle_loop import CycleLoop, reader
from tree_model import DIGEST, NO_OFF, TreeSpec, blocks_of

CORE_ID = 0
MASK64 = (1 << 64) - 1
ADDR_MASK = (1 << 48) - 1
OP_TREE = 4
PASS_INIT_RESTORE = 1
PASS_INIT_MID = 2
ST_STACK_ECC = 0x07
# Core latency model of a pass after its last message word (rounds per block plus the
# chaining update, then the digest copy and squeeze).
CYCLES_PER_BLOCK = {1: 68, 3: 84, 13: 26}
DIGEST_LAT = 8


def pack(fields):
    """Pack (value, width) pairs, first pair in the most significant bits."""
    v = 0
    for val, w in fields:
        v = (v << w) | (val & ((1 << w) - 1))
    return v


def words_of(data):
    """Byte string -> list of (data, nbytes, last) 64-bit words, byte 0 in bits 7:0."""
    out = []
    for i in range(0, len(data), 8):
        chunk = data[i:i + 8]
        out.append((int.from_bytes(chunk, "little"), len(chunk), i + 8 >= len(data)))
    return out


def byte_word(data, nbytes, last):
    return pack([(data, 64), (nbytes, 4), (1 if last else 0, 1)])


def unpack_byte_word(v):
    return (v >> 5) & MASK64, (v >> 1) & 0xF, v & 1


def unpack_out_word(v):
    return {
        "kind": (v >> 99) & 1,
        "job_id": (v >> 95) & 0xF,
        "data": (v >> 31) & MASK64,
        "nbytes": (v >> 27) & 0xF,
        "burst_end": (v >> 26) & 1,
        "spill": (v >> 25) & 1,
        "spill_hdr": (v >> 24) & 1,
    }


def out_word(job_id, data, nbytes, burst_end):
    return pack([(0, 1), (job_id, 4), (data, 64), (nbytes, 4), (burst_end, 1), (0, 1), (0, 1),
                 (0, 8), (0, 16)])


def spill_seq_ok(done, seq):
    return ((done - seq) & 0x80) == 0


class TreeJob:
    """A TREE job: the spec (what the result is) and the descriptor fields around it."""

    def __init__(self, spec, job_id=0, src_addr=0x1000, scratch_addr=0x80000, stack_limit=0,
                 pair=None):
        self.spec = spec
        # Both lanes (the cluster pairs a SHA-224/256 tree of TREE_PAIR_LEAVES or more);
        # None: the environment draws it.
        self.pair = pair
        self.job_id = job_id
        self.src_addr = src_addr
        self.scratch_addr = scratch_addr
        self.stack_limit = stack_limit
        self.mem = b"".join(spec.leaves)

    def word(self):
        s = self.spec
        params = pack([(self.scratch_addr, 64), (self.stack_limit, 8), (s.node_len, 8),
                       (s.index_off, 8), (s.height_off, 8), (s.child_off, 8), (0, 8),
                       (len(s.leaves), 16)])
        return pack([(self.job_id, 4), (OP_TREE, 8), (s.alg, 4), (len(s.template), 16),
                     (params, 128), (self.src_addr, 48), (s.node_len, 32),
                     (DIGEST[s.alg], 8), (0, 8)])


def random_spec(rng, alg, n, node_len=None, prefix_blocks=None, offsets="random",
                tmpl_len=None):
    """A random TREE spec of n leaves: template length, offsets and prefix drawn inside the
    decode rules."""
    from tree_model import BLOCK, TMPL_MAX

    nl = node_len if node_len is not None else rng.choice([16, 24, 32, DIGEST[alg]])
    nl = min(nl, DIGEST[alg])
    tmax = TMPL_MAX[alg]
    if tmpl_len is None:
        tmpl_len = rng.randint(2 * nl, tmax)
    co = rng.randint(0, tmpl_len - 2 * nl)
    if offsets == "none":
        ho, io = NO_OFF, NO_OFF
    elif offsets == "fixed":
        ho = 0 if co >= 1 else NO_OFF
        io = tmpl_len - 4 if tmpl_len >= 4 else NO_OFF
    else:
        ho = rng.choice([NO_OFF, rng.randrange(tmpl_len)])
        io = rng.choice([NO_OFF, rng.randrange(tmpl_len - 3)]) if tmpl_len >= 4 else NO_OFF
    if prefix_blocks is None:
        prefix_blocks = rng.randint(0, 1)
    prefix = bytes(rng.getrandbits(8) for _ in range(prefix_blocks * BLOCK[alg]))
    template = bytes(rng.getrandbits(8) for _ in range(tmpl_len))
    leaves = [bytes(rng.getrandbits(8) for _ in range(nl)) for _ in range(n)]
    return TreeSpec(alg, leaves, nl, template, co, ho, io, prefix)


class JobCtl:
    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.s_start = dut.ctrl_cts_start_i
        self.s_job = dut.ctrl_cts_job_i
        self.s_kill = dut.ctrl_cts_kill_i
        self.s_pair = dut.ctrl_cts_pair_i
        self.r_idle = reader(dut.cts_ctrl_idle_o)
        self.r_done = reader(dut.cts_ctrl_done_o)
        self.r_err = reader(dut.cts_ctrl_err_o)
        self.r_err_status = reader(dut.cts_ctrl_err_status_o)
        self.r_err_detail = reader(dut.cts_ctrl_err_detail_o)
        self.start_req = None
        self.kill_req = False
        self.on = False
        self.idle = 0
        self.dones = []
        self.errs = []

    def reset(self):
        self.s_start.value = 0
        self.s_pair.value = 0
        self.s_job.value = 0
        self.s_kill.value = 0
        self.start_req = None
        self.kill_req = False
        self.on = False

    def drive(self, cycle):
        if self.on:
            self.s_start.value = 0
            self.s_pair.value = 0
            self.s_kill.value = 0
            self.on = False
        if self.start_req is not None:
            self.s_job.value = self.start_req.word()
            self.s_start.value = 1
            self.s_pair.value = 1 if self.start_req.pair else 0
            self.start_req = None
            self.on = True
        if self.kill_req:
            self.s_kill.value = 1
            self.kill_req = False
            self.on = True
            self.env.on_kill()

    def sample(self, cycle):
        self.idle = self.r_idle()
        if self.r_done() & 1:
            self.dones.append(cycle)
        if self.r_err():
            self.errs.append((cycle, self.r_err_status(), self.r_err_detail()))


class SeqModel:
    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.s_valid = dut.seq_cts_valid_i
        self.s_word = dut.seq_cts_word_i
        self.r_ready = reader(dut.seq_cts_ready_o)
        self.s_cmd_ready = dut.cts_seq_cmd_ready_i
        self.r_cmd_valid = reader(dut.cts_seq_cmd_valid_o)
        self.r_cmd = reader(dut.cts_seq_cmd_o)
        self.rng = env.rng
        self.cmd_ready_p = 0.7
        self.gap_p = 0.2
        self.lat = (4, 30)
        self.spill_lat = (4, 30)
        self.clear()

    def clear(self):
        self.job = None
        self.tmpl = []
        self.entries = []  # commands in order: dict
        self.cur = None  # word offered
        self.leaf_j = 0
        self.cmd_ready = 0
        self.last_cmd = None
        self.commands = 0
        self.spill_reads = 0
        self.leaf_words_sent = 0
        self.hold_words = None  # deliver at most this many leaf words until cleared

    def reset(self):
        self.clear()
        self.s_valid.value = 0
        self.s_word.value = 0
        self.s_cmd_ready.value = 0

    def start(self, job):
        self.job = job
        self.tmpl = words_of(job.spec.template)
        self.entries = []
        self.cur = None
        self.leaf_j = 0
        self.leaf_words_sent = 0
        # The template segment's first word comes a read latency after the start.
        self.tmpl_at = self.env.loop.cycle + 2 + self.rng.randint(*self.lat)

    def kill(self):
        # The sequencer drains: nothing more reaches the tree sequencer.
        self.job = None
        self.cur = None
        self.tmpl = []
        self.entries = []

    def _next_word(self, cycle):
        if self.tmpl:
            return self.tmpl.pop(0) if cycle >= self.tmpl_at else None
        if not self.entries:
            return None
        e = self.entries[0]
        if not e["spill"] and self.hold_words is not None and \
                self.leaf_words_sent >= self.hold_words:
            return None
        if e["words"] is None:
            if cycle < e["ready_at"]:
                return None
            if e["spill"]:
                if not spill_seq_ok(self.env.out.done_cnt, e["seq"]):
                    return None
                data = self.env.out.scratch.get(e["addr"])
                if data is None:
                    self.env.loop.error(f"spill read of {e['addr']:#x}: never written")
                    data = bytes(64)
                e["words"] = words_of(data[:e["len"]])
            else:
                off = e["addr"] - self.job.src_addr
                e["words"] = words_of(self.job.mem[max(off, 0):max(off, 0) + e["len"]])
        if not e["words"]:
            self.entries.pop(0)
            return None
        w = e["words"].pop(0)
        if not e["spill"]:
            self.leaf_words_sent += 1
        if not e["words"]:
            self.entries.pop(0)
        return w

    def drive(self, cycle):
        self.cmd_ready = 1 if self.rng.random() < self.cmd_ready_p else 0
        self.s_cmd_ready.value = self.cmd_ready
        if self.cur is None and self.job is not None and self.rng.random() >= self.gap_p:
            self.cur = self._next_word(cycle)
        if self.cur is not None:
            self.s_word.value = byte_word(*self.cur)
            self.s_valid.value = 1
        else:
            self.s_valid.value = 0

    def sample(self, cycle):
        loop = self.env.loop
        if self.cur is not None:
            if not self.r_ready():
                loop.error("seq_cts_ready_o low: the tree sequencer must take every word")
            else:
                self.cur = None
        valid = self.r_cmd_valid()
        cmd = self.r_cmd() if valid else None
        if self.last_cmd is not None and not self.env.kill_cycle(cycle):
            if not valid or cmd != self.last_cmd:
                loop.error("cts_seq_cmd: valid or payload changed while stalled")
        self.last_cmd = None
        if not valid:
            return
        if not self.cmd_ready:
            if not self.env.kill_cycle(cycle):
                self.last_cmd = cmd
            return
        spill_seq = cmd & 0xFF
        spill = (cmd >> 8) & 1
        length = (cmd >> 9) & 0xFFFFFFFF
        addr = (cmd >> 41) & ADDR_MASK
        self.commands += 1
        job = self.job
        if job is None:
            if not self.env.kill_cycle(cycle):
                loop.error("read command taken with no job")
            return
        s = job.spec
        if length != s.node_len:
            loop.error(f"read length {length}, node_len {s.node_len}")
        if spill:
            self.spill_reads += 1
            off = addr - job.scratch_addr
            if off < 0 or off % 64 or off >= 64 * 16:
                loop.error(f"spill read address {addr:#x} outside the scratch entries")
            self.env.out.check_fill(addr, spill_seq)
            lat = self.rng.randint(*self.spill_lat)
        else:
            want = job.src_addr + self.leaf_j * s.node_len
            if addr != want or self.leaf_j >= len(s.leaves):
                loop.error(f"leaf read {self.leaf_j}: address {addr:#x}, expected {want:#x}")
            self.leaf_j += 1
            lat = self.rng.randint(*self.lat)
        self.entries.append({"spill": spill, "seq": spill_seq, "addr": addr, "len": length,
                             "ready_at": cycle + lat, "words": None})


PASS_W = 29  # hce_cts_pass_t: bb_patch, bb_fb, init (2), last, fb_bytes (8), msg_len (16)
PAD_W = 69


class CoreModel:
    """The controller, padding unit, core and squeeze of both lanes. Each lane takes its own
    pass descriptors and messages; feedback words of the two lanes come over the one squeeze
    port, one lane's words at a time (fb_valid_i has a bit per lane, fb_word_i is shared)."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.s_pass_ready = dut.ctrl_cts_pass_ready_i
        self.r_pass_valid = reader(dut.cts_ctrl_pass_valid_o)
        self.r_pass = reader(dut.cts_ctrl_pass_o)
        self.s_pad_ready = dut.cts_pad_ready_i
        self.r_pad_valid = reader(dut.cts_pad_valid_o)
        self.r_pad = reader(dut.cts_pad_word_o)
        self.s_fb_valid = dut.fb_valid_i
        self.s_fb = dut.fb_word_i
        self.r_fb_ready = reader(dut.fb_ready_o)
        self.rng = env.rng
        self.pass_ready_p = 0.5
        self.pad_ready_p = 0.7
        self.fb_gap_p = 0.2
        self.real_latency = False
        self.lat = (1, 12)
        self.clear()

    def _lane_clear(self):
        return {"cur": None, "msg": bytearray(), "first": True, "fb_pending": False,
                "last_pass": None, "last_pad": None, "pass_ready": 0, "pad_ready": 0}

    def clear(self):
        self.job = None
        self.lanes = [self._lane_clear() for _ in range(2)]
        self.fb_queue = []  # [lane, ready_at, words]
        self.fb_cur = None  # (lane, word)
        self.root = None
        self.root_cycle = None
        self.passes = 0
        self.lane_passes = [0, 0]
        self.messages = []
        self.first_pass_cycle = None
        self.core_busy_cycles = 0
        self.drop_fb_after_kill = False

    def reset(self):
        self.clear()
        self.s_pass_ready.value = 0
        self.s_pad_ready.value = 0
        self.s_fb_valid.value = 0
        self.s_fb.value = 0

    def start(self, job):
        self.job = job
        self.lanes = [self._lane_clear() for _ in range(2)]
        self.fb_queue = []
        self.fb_cur = None
        self.root = None
        self.passes = 0
        self.lane_passes = [0, 0]
        self.messages = []

    def kill(self):
        self.job = None
        for ln in self.lanes:
            ln["cur"] = None
            ln["msg"] = bytearray()
            ln["fb_pending"] = False
        if not self.drop_fb_after_kill:
            self.fb_queue = []
            self.fb_cur = None

    def drive(self, cycle):
        pr = 0
        dr = 0
        for l, ln in enumerate(self.lanes):
            ln["pass_ready"] = 1 if (ln["cur"] is None and
                                     self.rng.random() < self.pass_ready_p) else 0
            ln["pad_ready"] = 1 if (ln["cur"] is not None and
                                    self.rng.random() < self.pad_ready_p) else 0
            pr |= ln["pass_ready"] << l
            dr |= ln["pad_ready"] << l
        self.s_pass_ready.value = pr
        self.s_pad_ready.value = dr
        if self.fb_cur is None and self.fb_queue and cycle >= self.fb_queue[0][1] and \
                self.rng.random() >= self.fb_gap_p:
            lane, _, words = self.fb_queue[0]
            self.fb_cur = (lane, words.pop(0))
            if not words:
                self.fb_queue.pop(0)
        if self.fb_cur is not None:
            self.s_fb.value = self.fb_cur[1]
            self.s_fb_valid.value = 1 << self.fb_cur[0]
        else:
            self.s_fb_valid.value = 0

    def sample(self, cycle):
        loop = self.env.loop
        killed = self.env.kill_cycle(cycle)
        if self.fb_cur is not None and (self.r_fb_ready() >> self.fb_cur[0]) & 1:
            lane = self.fb_cur[0]
            self.fb_cur = None
            if not any(q[0] == lane for q in self.fb_queue):
                self.lanes[lane]["fb_pending"] = False
        pvalid_v = self.r_pass_valid()
        pword_v = self.r_pass()
        dvalid_v = self.r_pad_valid()
        dword_v = self.r_pad()
        for l, ln in enumerate(self.lanes):
            pvalid = (pvalid_v >> l) & 1
            pword = (pword_v >> (PASS_W * l)) & ((1 << PASS_W) - 1) if pvalid else None
            if ln["last_pass"] is not None and not killed:
                if not pvalid or pword != ln["last_pass"]:
                    loop.error(f"lane {l} pass: valid or payload changed while stalled")
            ln["last_pass"] = None
            if pvalid and ln["fb_pending"]:
                loop.error(f"lane {l}: pass offered before its previous feedback was delivered")
            if pvalid and self.job is None and not killed:
                loop.error("pass offered with no job")
            if pvalid and l == 1 and self.job is not None and not self.job.pair:
                loop.error("lane 1 pass offered on a job that is not paired")
            if pvalid and ln["pass_ready"] and self.job is not None:
                self._take_pass(cycle, l, pword)
            elif pvalid and not killed:
                ln["last_pass"] = pword
            dvalid = (dvalid_v >> l) & 1
            dword = (dword_v >> (PAD_W * l)) & ((1 << PAD_W) - 1) if dvalid else None
            if ln["last_pad"] is not None and not killed:
                if not dvalid or dword != ln["last_pad"]:
                    loop.error(f"lane {l} cts_pad: valid or payload changed while stalled")
            ln["last_pad"] = None
            if dvalid and ln["pad_ready"] and ln["cur"] is not None:
                self._take_word(cycle, l, dword)
            elif dvalid:
                if ln["cur"] is None and not killed and self.job is not None:
                    loop.error(f"lane {l}: message word offered outside a pass")
                if not killed:
                    ln["last_pad"] = dword

    def _take_pass(self, cycle, l, v):
        loop = self.env.loop
        ln = self.lanes[l]
        s = self.job.spec
        msg_len = v & 0xFFFF
        fb_bytes = (v >> 16) & 0xFF
        last = (v >> 24) & 1
        init = (v >> 25) & 3
        # each lane's first pass restores the midstate into its half; every later pass starts
        # from the core's midstate store (SHA-2 and Keccak)
        want_init = PASS_INIT_RESTORE if ln["first"] else PASS_INIT_MID
        if init != want_init:
            loop.error(f"pass {self.passes} (lane {l}): init {init}, expected {want_init}")
        if msg_len != len(s.template):
            loop.error(f"pass {self.passes}: msg_len {msg_len}")
        if fb_bytes != s.node_len:
            loop.error(f"pass {self.passes}: fb_bytes {fb_bytes}")
        want_last = self.passes == s.passes() - 1
        if last != want_last:
            loop.error(f"pass {self.passes}: last {last}, expected {int(want_last)}")
        if last and l != 0:
            loop.error("root pass on lane 1")
        if self.first_pass_cycle is None:
            self.first_pass_cycle = cycle
        ln["cur"] = {"last": last, "cycle": cycle}
        ln["first"] = False
        ln["msg"] = bytearray()
        self.passes += 1
        self.lane_passes[l] += 1

    def _take_word(self, cycle, l, v):
        loop = self.env.loop
        ln = self.lanes[l]
        data, nbytes, last = unpack_byte_word(v)
        s = self.job.spec
        if not 1 <= nbytes <= 8:
            loop.error(f"message word with {nbytes} bytes")
            nbytes = max(1, min(nbytes, 8))
        if data >> (8 * nbytes):
            loop.error("message word: bytes above the count are not zero")
        ln["msg"] += (data & ((1 << (8 * nbytes)) - 1)).to_bytes(nbytes, "little")
        if nbytes != 8 and not last:
            loop.error("short message word before the last")
        if len(ln["msg"]) > len(s.template):
            loop.error("message longer than msg_len")
        if not last:
            return
        if len(ln["msg"]) != len(s.template):
            loop.error(f"message of {len(ln['msg'])} bytes, msg_len {len(s.template)}")
        value = s.node(bytes(ln["msg"]))
        self.messages.append(bytes(ln["msg"]))
        if self.real_latency:
            lat = blocks_of(s.alg, len(s.template)) * CYCLES_PER_BLOCK[s.alg] + DIGEST_LAT
        else:
            lat = self.rng.randint(*self.lat)
        self.core_busy_cycles += lat
        if ln["cur"]["last"]:
            self.root = value
            self.root_cycle = cycle + lat
        else:
            words = [out_word(self.job.job_id, d, n, 1 if lst else 0)
                     for d, n, lst in words_of(value)]
            self.fb_queue.append([l, cycle + lat, words])
            self.fb_queue.sort(key=lambda q: q[1])
            ln["fb_pending"] = True
        ln["cur"] = None


class OutModel:
    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.s_ready = dut.cts_out_ready_i
        self.r_valid = reader(dut.cts_out_valid_o)
        self.r_word = reader(dut.cts_out_o)
        self.rng = env.rng
        self.ready_p = 0.7
        self.bresp_lat = (5, 60)
        self.ready = 0
        self.last = None
        self.done_cnt = 0  # spill BRESPs taken, 8 bits
        self.issued = 0  # spill bursts seen, 8 bits
        self.scratch = {}
        self.bresp = []
        self.clear()

    def clear(self):
        self.job = None
        self.burst = None
        self.root = bytearray()
        self.root_done = False
        self.spills = 0
        self.spill_addrs = {}
        self.fill_checks = {}

    def reset(self):
        self.clear()
        self.s_ready.value = 0
        self.bresp = []
        self.last = None
        self.done_cnt = 0
        self.issued = 0

    def start(self, job):
        self.job = job
        self.root = bytearray()
        self.root_done = False
        self.spill_addrs = {}
        self.fill_checks = {}

    def check_fill(self, addr, seq):
        want = self.spill_addrs.get(addr)
        ahead = ((seq - self.issued) & 0xFF) in range(1, 4)
        if want is None or (want != seq and ahead):
            # The burst is still held in the tree sequencer (its number is past the headers
            # seen; an earlier burst of the same depth may have been seen): checked when its
            # header comes.
            self.fill_checks[addr] = seq
        elif want != seq:
            # An entry whose burst is 128 or more bursts back falls out of the read DMA's
            # 8-bit window: its read carries the core's spill count (the bursts the tree
            # sequencer has started; the last one may not have shown its header yet).
            old = ((seq - want) & 0xFF) >= 128
            now = ((seq - self.issued) & 0xFF) in (0, 1)
            if not (old and now):
                self.env.loop.error(f"spill read of {addr:#x}: spill_seq {seq}, "
                                    f"burst number {want}, bursts issued {self.issued}")

    def drive(self, cycle):
        while self.bresp and self.bresp[0][0] <= cycle:
            _, addr, data = self.bresp.pop(0)
            self.scratch[addr] = data
            self.done_cnt = (self.done_cnt + 1) & 0xFF
        self.ready = 1 if self.rng.random() < self.ready_p else 0
        self.s_ready.value = self.ready

    def sample(self, cycle):
        loop = self.env.loop
        valid = self.r_valid()
        v = self.r_word() if valid else None
        if self.last is not None and (not valid or v != self.last):
            loop.error("cts_out: valid or payload changed while stalled")
        self.last = None
        if not valid:
            return
        if not self.ready:
            self.last = v
            return
        w = unpack_out_word(v)
        if w["kind"] != 0:
            loop.error("cts_out: STATUS word")
        if self.burst is not None:
            b = self.burst
            if not w["spill"] or w["spill_hdr"] or w["nbytes"] != 8:
                loop.error(f"spill burst word {len(b['words'])}: bad flags {w}")
            b["words"].append(w["data"])
            end = len(b["words"]) == 8
            if w["burst_end"] != int(end):
                loop.error(f"spill burst word {len(b['words'])}: burst_end {w['burst_end']}")
            if end:
                data = b"".join(x.to_bytes(8, "little") for x in b["words"])
                lat = self.rng.randint(*self.bresp_lat)
                self.bresp.append((cycle + lat, b["addr"], data))
                self.burst = None
            return
        if w["spill"]:
            if not w["spill_hdr"]:
                loop.error("spill data word without a header")
                return
            addr = w["data"] & ADDR_MASK
            core = (w["data"] >> 48) & 0x3
            if w["data"] >> 50:
                loop.error("spill header: bits above the core are not zero")
            if core != CORE_ID:
                loop.error(f"spill header: core {core}")
            if addr % 64:
                loop.error(f"spill header: address {addr:#x} not 64-byte aligned")
            if self.job is not None and w["job_id"] != self.job.job_id:
                loop.error("spill header: job id")
            self.issued = (self.issued + 1) & 0xFF
            self.spill_addrs[addr] = self.issued
            early = self.fill_checks.pop(addr, None)
            if early is not None and early != self.issued:
                loop.error(f"spill read of {addr:#x}: spill_seq {early}, burst {self.issued}")
            self.spills += 1
            self.burst = {"addr": addr, "words": []}
            return
        # The one-leaf root
        if self.job is None:
            loop.error("root word with no job")
            return
        nl = self.job.spec.node_len
        if w["job_id"] != self.job.job_id:
            loop.error("root word: job id")
        n = w["nbytes"]
        if not 1 <= n <= 8 or w["data"] >> (8 * n):
            loop.error(f"root word: {n} bytes or bytes above the count not zero")
            n = max(1, min(n, 8))
        self.root += (w["data"] & ((1 << (8 * n)) - 1)).to_bytes(n, "little")
        end = len(self.root) >= nl
        if w["burst_end"] != int(end):
            loop.error("root word: burst_end")
        if end:
            self.root_done = True


class Ras:
    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.s_inj = dut.stack_inj_i
        self.s_scrub = dut.stack_scrub_i
        self.r_fired = reader(dut.stack_inj_fired_o)
        self.r_evt = reader(dut.stack_evt_o)
        self.r_scrub_valid = reader(dut.stack_scrub_valid_o)
        self.r_scrub_addr = reader(dut.stack_scrub_addr_o)
        self.inj = None
        self.armed = False
        self.disarm = False
        self.fired = []
        self.corr = []
        self.uncorr = []
        self.scrub_reports = []
        self.scrub = 0

    def reset(self):
        self.s_inj.value = 0
        self.s_scrub.value = self.scrub
        self.armed = False
        self.rule = ScrubRuleModel()

    def arm(self, dbl, bit_a, bit_b=0):
        self.inj = pack([(1, 1), (dbl, 1), (bit_a, 8), (bit_b, 8)])

    def drive(self, cycle):
        self.s_scrub.value = self.scrub
        if self.disarm:
            self.s_inj.value = 0
            self.disarm = False
        if self.inj is not None and not self.armed:
            self.s_inj.value = self.inj
            self.armed = True

    def sample(self, cycle):
        if self.armed and self.r_fired():
            self.fired.append(cycle)
            self.armed = False
            self.inj = None
            self.disarm = True
        evt = self.r_evt()
        if evt >> 17:
            self.corr.append((cycle, evt & 0xFFFF))
        if (evt >> 16) & 1:
            self.uncorr.append((cycle, evt & 0xFFFF))
        if self.r_scrub_valid():
            self.scrub_reports.append((cycle, self.r_scrub_addr()))


class TreeEnv:
    def __init__(self, dut, seed=1, watchdog_cycles=3_000_000, ctl_cls=JobCtl,
                 seq_cls=SeqModel):
        self.dut = dut
        self.rng = random.Random(seed)
        self.loop = CycleLoop(dut, dut.clk_i, dut.rst_ni, watchdog_cycles=watchdog_cycles)
        self.ctl = self.loop.add(ctl_cls(self))
        self.seq = self.loop.add(seq_cls(self))
        self.core = self.loop.add(CoreModel(self))
        self.out = self.loop.add(OutModel(self))
        self.ras = self.loop.add(Ras(self))
        self.kill_cycles = set()
        self.last_job = None
        self.pair_p = 0.5
        dut.tree_limit_i.value = 0
        # Ports of a context sharing its core with another one (tied off when alone).
        for name in ("ctrl_cts_release_i", "out_hold_i", "spill_ext_i", "stack_rd_hold_i"):
            if hasattr(dut, name):
                getattr(dut, name).value = 0

    def kill_cycle(self, cycle):
        """A kill was driven in this cycle (handshake holds are not required across it)."""
        return cycle in self.kill_cycles

    def on_kill(self):
        self.kill_cycles.add(self.loop.cycle)
        self.seq.kill()
        self.core.kill()

    async def start(self):
        await self.loop.start()
        await self.loop.reset(cycles=5)

    async def wait_idle(self, max_cycles=20000):
        await self.loop.cycles(2)
        await self.loop.wait_for(lambda: self.ctl.idle, max_cycles, "cts_ctrl_idle_o")

    async def run_job(self, job, tree_limit=0, kill_at_end=None, max_cycles=None):
        """Start the job, wait for its root, check it, end it, wait for idle. Returns the
        cycles from the start to the root."""
        self.dut.tree_limit_i.value = tree_limit
        await self.wait_idle()
        self.last_job = job
        if job.pair is None:
            job.pair = self.rng.random() < self.pair_p
        self.seq.start(job)
        self.core.start(job)
        self.out.start(job)
        n = len(job.spec.leaves)
        errs0 = len(self.ctl.errs)
        dones0 = len(self.ctl.dones)
        self.ctl.start_req = job
        await self.loop.cycles(1)
        t0 = self.loop.cycle
        budget = max_cycles or (20000 + 2000 * n)
        if n == 1:
            await self.loop.wait_for(lambda: len(self.ctl.dones) > dones0, budget, "done")
            got = bytes(self.out.root)
            if not self.out.root_done:
                self.loop.error("done before the root words")
        else:
            await self.loop.wait_for(lambda: self.core.root is not None, budget, "root")
            got = self.core.root
            await self.loop.wait_for(lambda: self.loop.cycle >= self.core.root_cycle, 10000,
                                     "core")
        t1 = self.loop.cycle
        want = job.spec.root()
        if got != want:
            self.loop.error(f"root {got.hex()} expected {want.hex()} ({n} leaves)")
            if n == 2:
                sp = job.spec
                self.loop.log.info("msg  %s", self.core.messages[0].hex())
                self.loop.log.info("want %s", sp.message(sp.leaves[0], sp.leaves[1], 1, 0).hex())
                self.loop.log.info("co %d ho %d io %d nl %d tl %d", sp.child_off, sp.height_off,
                                   sp.index_off, sp.node_len, len(sp.template))
        if self.core.passes != job.spec.passes():
            self.loop.error(f"{self.core.passes} passes, expected {job.spec.passes()}")
        if len(self.ctl.errs) != errs0:
            self.loop.error(f"unexpected error report {self.ctl.errs[errs0:]}")
        if n > 1 and len(self.ctl.dones) != dones0:
            self.loop.error("cts_ctrl_done_o on a tree with more than one leaf")
        if kill_at_end is None:
            kill_at_end = self.rng.random() < 0.5
        if kill_at_end:
            self.ctl.kill_req = True
        await self.wait_idle()
        self.seq.job = None
        self.core.job = None
        return t1 - t0

    async def kill_job(self):
        self.ctl.kill_req = True
        await self.loop.cycles(2)
        await self.wait_idle()
        self.seq.job = None
        self.core.job = None
        self.out.job = None
