"""hce_scrub_ctl (DEPTH 16, DATA_W 64, INIT 1) beside an hce_ecc_ram_2p, with the owner's slot
logic of the harness. A model of the RAM (data and error state per word, from every write the
RAM takes and the injection that fired on it) checks every user and scrub read (data, corr,
uncorr), every write-back (only a word that holds a single-bit error, with its correct data,
so never a stale one), fixed_o and uncorr_o. The uncorrectable-word reports follow the rule of the
specification (common cells page, scrub controller): a live uncorrectable find is dropped when a
user read the word after the scrub read, reported at once when the word was written while the
scrub read was in flight, held when no find is held, else left for a later pass; the held find
is dropped by a user read of the word and reported by a user write of it or a scrub read that
finds it without live content; reports leave in order, one per cycle. Each word content (one
write) is also checked to give at most one record: never a report and a user read of it both.
Tests: the initialization sweep, scrub read rate per interval, repair of injected single-bit
errors and one report of double-bit errors in an idle RAM, cancellation of a stale write-back by
a user write at every distance, the report rule case by case, random user traffic with
injections, random live bits and a full scrub pass at the end, scrub reads never taking a cycle
a user read wants."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb_common import Watchdog, start

DEPTH = 16
DATA_W = 64
CODE_W = 72
MASK = (1 << DATA_W) - 1


def inj_word(arm, dbl=0, bit_a=0, bit_b=0):
    return (arm << 17) | (dbl << 16) | (bit_a << 8) | bit_b


class ScrubEnv:
    """Drives the harness at the falling edge and checks every cycle after ReadOnly."""

    def __init__(self, dut):
        self.dut = dut
        self.mem = [None] * DEPTH  # (data, err): err 0 clean, 1 single, 2 double
        self.reads = []  # (due cycle, addr, data, err, scrub)
        self.cycle = 0
        self.inj = 0  # error kind of the armed injection
        self.wb_count = 0
        self.fixed_count = 0
        self.fixed_due = []
        self.uncorr_due = []
        self.uncorr_seen = []
        self.scrub_reads = 0
        self.scrub_addrs = []
        self.wb_addrs = []
        self.init_writes = 0
        self.drive = {}
        # Report rule: word contents (one per write), the held find, the report queue.
        self.inst = [None] * DEPTH  # per address: the content written last (a dict)
        self.contents = []
        self.held = None  # (addr, content)
        self.rep_q = []  # (addr, content), in order
        self.flights = []  # scrub reads in flight: dicts
        self.mem_at_read = {}  # due cycle -> error kind the user read sees
        self.held_dropped = 0
        # Live content per word, as an owner keeps it: a user write makes the word live, a user
        # read of an uncorrectable word ends its content (the job ends; the slot is freed).
        self.live = [True] * DEPTH
        self.next_scrub = 0
        self.kill_on_read = True  # False: content stays live after a job's read (read buffer)
        self.user_flights = []  # (due, addr, stale flag list)
        self.js = None  # job-seen word
        self.js_hits = 0

    def set(self, **kw):
        self.drive.update(kw)

    async def step(self):
        """One cycle: apply drive values at the falling edge, check at ReadOnly."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        for name, value in self.drive.items():
            getattr(dut, name).value = value
        dut.sc_live_i.value = int(self.live[self.next_scrub])
        await ReadOnly()
        self.check()
        await RisingEdge(dut.clk_i)
        self.cycle += 1

    def check(self):
        dut = self.dut
        c = self.cycle
        rd_now = int(dut.sc_rd_en_i.value)
        rd_addr = int(dut.sc_rd_addr_i.value)
        wr_now = int(dut.sc_wr_en_i.value)
        wr_addr = int(dut.sc_wr_addr_i.value)
        # Results of reads issued two cycles ago.
        evt = int(dut.sc_evt_o.value)
        evt_corr, evt_uncorr, evt_addr = (evt >> 17) & 1, (evt >> 16) & 1, evt & 0xFFFF
        rd_valid = int(dut.sc_rd_valid_o.value)
        due = [r for r in self.reads if r[0] == c]
        self.reads = [r for r in self.reads if r[0] != c]
        assert len(due) <= 1
        new_reps = []
        held_next = self.held
        due_u = [f for f in self.user_flights if f[0] == c]
        self.user_flights = [f for f in self.user_flights if f[0] != c]
        ur_bad = None
        if due_u:
            _, ua, ust = due_u[0]
            if (self.mem_at_read.pop(c, 0) == 2) and not ust[0] and not (wr_now and wr_addr == ua):
                ur_bad = ua
        hf_rd = self.held is not None and (
            (rd_now and rd_addr == self.held[0]) or ur_bad == self.held[0])
        held_q = int(dut.u_scrub_ctl.hf_vld_q.value)
        assert held_q == int(self.held is not None), f"cycle {c}: held find {held_q}"
        gnt_now = int(dut.sc_scrub_rd_o.value)
        gnt_addr = int(dut.sc_ram_rd_addr_o.value)
        hf_wr = self.held is not None and wr_now and wr_addr == self.held[0]
        hf_dead = (
            self.held is not None
            and gnt_now
            and gnt_addr == self.held[0]
            and not int(dut.sc_live_i.value)
        )
        hf_rep = self.held is not None and not hf_rd and (hf_wr or hf_dead)
        if due:
            _, addr, data, err, scrub, fl = due[0]
            assert rd_valid == (0 if scrub else 1), f"cycle {c}: user rd_valid {rd_valid}"
            assert evt_addr == addr, f"cycle {c}: evt addr {evt_addr} != {addr}"
            assert evt_corr == int(err == 1), f"cycle {c}: corr {evt_corr} for error {err}"
            assert evt_uncorr == int(err == 2), f"cycle {c}: uncorr {evt_uncorr} for error {err}"
            if not scrub and err != 2:
                got = int(dut.sc_rd_data_o.value)
                assert got == data, f"cycle {c}: read {addr} data {got:#x} != {data:#x}"
            if scrub:
                self.flights.remove(fl)
                if err == 2 and fl["live"] and not fl["held"] and self.js == addr:
                    self.js_hits += 1
                elif err == 2 and fl["live"] and not fl["held"]:
                    fl["content"]["found"] += 1
                    user = fl["user"] or (rd_now and rd_addr == addr and not fl["stale"])
                    stale = fl["stale"] or (wr_now and wr_addr == addr)
                    hf_free = self.held is None or hf_rd or hf_rep
                    if user:
                        pass
                    elif stale:
                        new_reps.append((addr, fl["content"], "stale"))
                    elif hf_free:
                        held_next = (addr, fl["content"])
                    else:
                        fl["content"]["left"] += 1
        else:
            assert rd_valid == 0 and evt_corr == 0 and evt_uncorr == 0, f"cycle {c}: stray read"
        # The held find's events (a scrub read without live content of it is seen below).
        if hf_rd:
            self.held_dropped += 1
            if held_next is self.held:
                held_next = None
        if hf_rep:
            new_reps.insert(0, (self.held[0], self.held[1], "written" if hf_wr else "dead"))
            if held_next is self.held:
                held_next = None
        # Job-seen word.
        if self.js is not None and ((wr_now and wr_addr == self.js) or (
                gnt_now and gnt_addr == self.js and not int(dut.sc_live_i.value))):
            self.js = None
        if ur_bad is not None:
            self.js = ur_bad
        for f in self.user_flights:
            if wr_now and wr_addr == f[1]:
                f[2][0] = True
        # Scrub reads in flight see user reads (before any write of the word) and writes.
        for fl in self.flights:
            if rd_now and rd_addr == fl["addr"] and not fl["stale"]:
                fl["user"] = True
            if wr_now and wr_addr == fl["addr"]:
                fl["stale"] = True
        # User reads of bad content (each is a job's record).
        if rd_now and self.inst[rd_addr] is not None and self.inst[rd_addr]["err"] == 2:
            self.inst[rd_addr]["user_reads"] += 1
            if self.kill_on_read:
                self.live[rd_addr] = False
        # Result pulses.
        fixed = int(dut.sc_fixed_o.value)
        exp_fixed = int(bool(self.fixed_due) and self.fixed_due[0] == c)
        if exp_fixed:
            self.fixed_due.pop(0)
        assert fixed == exp_fixed, f"cycle {c}: fixed_o {fixed}, expected {exp_fixed}"
        self.fixed_count += fixed
        uncorr = int(dut.sc_uncorr_o.value)
        exp = self.rep_q.pop(0) if self.rep_q else None
        assert uncorr == int(exp is not None), f"cycle {c}: uncorr_o {uncorr}, expected {exp}"
        if uncorr:
            ua = int(dut.sc_uncorr_addr_o.value)
            assert ua == exp[0], f"cycle {c}: uncorr_addr {ua} != {exp[0]}"
            exp[1]["reported"] += 1
            self.uncorr_seen.append(ua)
        # Reads issued in this cycle see the words before this cycle's write.
        if int(dut.sc_ram_rd_en_o.value):
            addr = int(dut.sc_ram_rd_addr_o.value)
            scrub = int(dut.sc_scrub_rd_o.value)
            assert self.mem[addr] is not None, f"cycle {c}: read of unwritten word {addr}"
            fl = None
            if scrub:
                self.scrub_reads += 1
                self.scrub_addrs.append(addr)
                assert addr == self.next_scrub, f"cycle {c}: scrub read of {addr}"
                self.next_scrub = (addr + 1) % DEPTH
                assert int(dut.sc_init_done_o.value), "scrub read during the initialization"
                live = int(dut.sc_live_i.value)
                is_held = self.held is not None and self.held[0] == addr
                fl = {
                    "addr": addr,
                    "live": live,
                    "held": is_held,
                    "user": False,
                    "stale": bool(wr_now and wr_addr == addr),
                    "content": self.inst[addr],
                }
                self.flights.append(fl)
            else:
                assert int(dut.sc_rd_en_i.value), "user read slot taken by the scrub"
                self.user_flights.append((c + 2, addr, [False]))
                self.mem_at_read[c + 2] = self.mem[addr][1]
            data, err = self.mem[addr]
            self.reads.append((c + 2, addr, data, err, scrub, fl))
        self.rep_q.extend(new_reps)
        assert len(self.rep_q) <= 2, f"cycle {c}: {len(self.rep_q)} reports due"
        self.held = held_next
        # The write of this cycle.
        if int(dut.sc_ram_wr_en_o.value):
            addr = int(dut.sc_ram_wr_addr_o.value)
            data = int(dut.sc_ram_wr_data_o.value)
            fired = int(dut.sc_inj_fired_o.value)
            user = int(dut.sc_wr_en_i.value)
            err = self.inj if fired else 0
            if not user:
                if not int(dut.sc_init_done_o.value):
                    if self.init_writes == 0 and addr <= 2:
                        # start() returns one or two cycles after the reset release.
                        for a in range(addr):
                            self.mem[a] = (0, 0)
                        self.init_writes = addr
                    assert addr == self.init_writes and data == 0, "initialization order"
                    self.init_writes += 1
                else:
                    assert self.mem[addr] is not None and self.mem[addr][1] == 1, (
                        f"cycle {c}: write-back of word {addr} that holds {self.mem[addr]}"
                    )
                    assert data == self.mem[addr][0], f"cycle {c}: stale write-back of {addr}"
                    self.wb_count += 1
                    self.wb_addrs.append(addr)
                    self.fixed_due.append(c + 1)
            self.mem[addr] = (data, err)
            if user or not int(dut.sc_init_done_o.value):
                cont = {"addr": addr, "err": err, "found": 0, "reported": 0, "user_reads": 0,
                        "left": 0}
                self.inst[addr] = cont
                self.contents.append(cont)
                self.live[addr] = True
        else:
            assert not int(dut.sc_inj_fired_o.value)

    def one_record(self):
        """Every word content gives at most one record: no report beside a user read of it, at
        most one report; a content found by the scrubber and never read by a user is reported
        once it is overwritten, unless a find of it was left while another was held."""
        for cont in self.contents:
            assert cont["reported"] <= 1, f"content {cont}: reported twice"
            assert not (cont["reported"] and cont["user_reads"]), f"content {cont}: two records"

    async def idle(self, n):
        self.set(sc_rd_en_i=0, sc_wr_en_i=0)
        for _ in range(n):
            await self.step()

    async def write(self, addr, data, inj=None):
        """One user write; inj = (dbl, bit_a, bit_b) arms an injection on it."""
        if inj is not None:
            dbl, a, b = inj
            self.inj = 2 if dbl and a != b else 1
            self.set(sc_inj_i=inj_word(1, dbl, a, b))
        self.set(sc_wr_en_i=1, sc_wr_addr_i=addr, sc_wr_data_i=data)
        await self.step()
        self.set(sc_wr_en_i=0, sc_inj_i=0)

    async def init(self):
        await start(self.dut)
        wd = Watchdog(DEPTH + 10, "initialization sweep")
        while not int(self.dut.sc_init_done_o.value):
            wd.tick()
            await self.step()
        assert self.init_writes == DEPTH, f"{self.init_writes} initialization writes"
        assert all(m == (0, 0) for m in self.mem)

    def finish(self, one_record=True):
        assert self.fixed_count == self.wb_count, "fixed_o count != write-backs"
        assert not self.rep_q, f"reports still due: {self.rep_q}"
        if one_record:
            self.one_record()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_scrub_rate(dut):
    """Initialization in DEPTH cycles, then one scrub read every interval cycles, in order."""
    env = ScrubEnv(dut)
    await env.init()
    await env.idle(5)
    assert env.scrub_reads == 0, "scrub read while disabled"
    for interval, exp in ((0, 1), (1, 1), (2, 2), (5, 5)):
        env.set(sc_enable_i=1, sc_interval_i=interval)
        await env.step()
        start_reads = env.scrub_reads
        await env.idle(120)
        n = env.scrub_reads - start_reads
        assert abs(n - 120 // exp) <= 1, f"interval {interval}: {n} scrub reads in 120 cycles"
        env.set(sc_enable_i=0)
        await env.idle(6)
    addrs = env.scrub_addrs
    assert all(b == (a + 1) % DEPTH for a, b in zip(addrs, addrs[1:])), "walk out of order"
    # User reads every cycle leave no slot to the scrub.
    env.set(sc_enable_i=1, sc_interval_i=1)
    before = env.scrub_reads
    for i in range(60):
        env.set(sc_rd_en_i=1, sc_rd_addr_i=i % DEPTH)
        await env.step()
    assert env.scrub_reads - before <= 1, "scrub read took a user read slot"
    await env.idle(4)
    env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_scrub_repair(dut):
    """Single-bit errors in an idle RAM are repaired and counted once; double-bit errors are
    left in place and not reported while live and unread (one held, the other left)."""
    env = ScrubEnv(dut)
    rng = random.Random(0x5C2B)
    await env.init()
    singles = {2: 0, 7: 71, 8: 64, 15: 30}
    doubles = {4: (3, 40), 11: (0, 71)}
    values = {}
    for a in range(DEPTH):
        values[a] = rng.getrandbits(DATA_W)
        if a in singles:
            await env.write(a, values[a], (0, singles[a], 0))
            await env.idle(1)
        elif a in doubles:
            await env.write(a, values[a], (1, *doubles[a]))
            await env.idle(1)
        else:
            await env.write(a, values[a])
    assert sum(m[1] == 1 for m in env.mem) == len(singles)
    env.set(sc_enable_i=1, sc_interval_i=3)
    await env.idle(3 * DEPTH * 2 + 10)
    env.set(sc_enable_i=0)
    await env.idle(6)
    assert sorted(env.wb_addrs) == sorted(singles), f"write-backs {env.wb_addrs}"
    assert all(env.mem[a][1] == 0 for a in singles), "single-bit error left"
    assert all(env.mem[a][1] == 2 for a in doubles), "double-bit error changed"
    # The first double-bit word is held over both passes, the second is left (one find held):
    # no report while both stay live and unread.
    assert env.uncorr_seen == [], f"reports {env.uncorr_seen}"
    assert env.held is not None and env.held[0] == 4, f"held {env.held}"
    assert env.inst[11]["left"] >= 2, "second double-bit word not found on both passes"
    # User reads after the repair: clean data, no event (checked by the model); the reads of the
    # double-bit words are the jobs' records, so the held find is dropped and nothing reported.
    for a in range(DEPTH):
        env.set(sc_rd_en_i=1, sc_rd_addr_i=a)
        await env.step()
    await env.idle(4)
    assert env.held is None and env.held_dropped == 1 and env.uncorr_seen == []
    env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_scrub_stale_cancel(dut):
    """A user write to a word between its scrub read and the write-back cancels the write-back,
    at every distance from the read (in flight, at the result, with the write-back pending)."""
    env = ScrubEnv(dut)
    await env.init()
    target = 5
    for dist in range(0, 7):
        await env.write(target, 0x1111 * (dist + 1), (0, 9, 0))
        await env.idle(1)
        env.wb_addrs.clear()
        env.set(sc_enable_i=1, sc_interval_i=1)
        wd = Watchdog(4 * DEPTH, "scrub read of the target")
        while True:
            wd.tick()
            await env.step()
            if env.scrub_addrs and env.scrub_addrs[-1] == target:
                break
        env.set(sc_enable_i=0)
        # Keep the write port busy with other words, then write the target.
        for i in range(dist):
            env.set(sc_wr_en_i=1, sc_wr_addr_i=(target + 1 + i) % DEPTH, sc_wr_data_i=i)
            await env.step()
        new = 0xABC0 + dist
        await env.write(target, new)
        await env.idle(8)
        assert target not in env.wb_addrs, f"distance {dist}: stale write-back"
        assert env.mem[target] == (new, 0)
        env.scrub_addrs.clear()
    env.finish()


async def scrub_until(env, addr, interval=1):
    """Scrub until the read of addr has its result, then stop the scrubber."""
    env.set(sc_enable_i=1, sc_interval_i=interval)
    wd = Watchdog(4 * DEPTH * (interval + 1), f"scrub read of {addr}")
    while True:
        wd.tick()
        await env.step()
        if env.scrub_addrs and env.scrub_addrs[-1] == addr:
            break
    env.set(sc_enable_i=0)
    await env.idle(3)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_scrub_report_rule(dut):
    """The report rule case by case: a held find reported by a write of its word; one dropped by
    a user read; one reported at the scrub read that finds its word dead; a find left while
    another is held and held on the next pass; a find of a word read by a user while the scrub
    read is in flight dropped; one of a word written while the scrub read is in flight reported
    at once, beside the held find's report in the same cycle."""
    env = ScrubEnv(dut)
    await env.init()
    for a in range(DEPTH):
        await env.write(a, 0x100 + a)
    # Held, then written: one report.
    await env.write(3, 0xA3, (1, 5, 17))
    await env.idle(1)
    await scrub_until(env, 3)
    assert env.held is not None and env.held[0] == 3 and env.uncorr_seen == []
    await env.write(3, 0xB3)
    await env.idle(3)
    assert env.uncorr_seen == [3] and env.held is None
    # Held, then read by a user: dropped, never reported (the job's record is the one).
    await env.write(6, 0xA6, (1, 0, 70))
    await env.idle(1)
    await scrub_until(env, 6)
    assert env.held[0] == 6
    env.set(sc_rd_en_i=1, sc_rd_addr_i=6)
    await env.step()
    await env.idle(3)
    assert env.held is None and env.held_dropped == 1 and env.uncorr_seen == [3]
    await scrub_until(env, 6)
    assert env.uncorr_seen == [3], "dead word reported after the job's read"
    # Held, then its content ends without a write: reported at the next scrub read of it.
    await env.write(9, 0xA9, (1, 2, 3))
    await env.idle(1)
    await scrub_until(env, 9)
    assert env.held[0] == 9
    env.live[9] = False
    await scrub_until(env, 9)
    assert env.uncorr_seen == [3, 9] and env.held is None
    # Two at once: 12 held, 14 left, then 12 written (reported) and 14 held on the next pass.
    await env.write(12, 0xAC, (1, 8, 9))
    await env.idle(1)
    await env.write(14, 0xAE, (1, 40, 41))
    await env.idle(1)
    await scrub_until(env, 14)
    assert env.held[0] == 12 and env.inst[14]["left"] == 1 and env.uncorr_seen == [3, 9]
    await env.write(12, 0xBC)
    await env.idle(2)
    await scrub_until(env, 14)
    assert env.held[0] == 14 and env.uncorr_seen == [3, 9, 12]
    await env.write(14, 0xBE)
    await env.idle(3)
    assert env.uncorr_seen == [3, 9, 12, 14]
    # A user read while the scrub read of a bad word is in flight: dropped.
    for dist in (1, 2):
        addr = 2 + dist
        await env.write(addr, 0xD0, (1, 11, 12))
        await env.idle(1)
        await scrub_until(env, (addr - 1) % DEPTH)
        env.set(sc_enable_i=1, sc_interval_i=1)
        await env.step()  # grant of addr
        assert env.scrub_addrs[-1] == addr
        env.set(sc_enable_i=0)
        if dist == 2:
            await env.idle(1)
        env.set(sc_rd_en_i=1, sc_rd_addr_i=addr)
        await env.step()
        await env.idle(4)
        assert env.held is None and env.uncorr_seen == [3, 9, 12, 14], f"distance {dist}"
        await env.write(addr, 0xD1)
    # A write while the scrub read is in flight, beside the held find's write report: both
    # reported, in order, on consecutive cycles.
    await env.write(7, 0xE7, (1, 20, 21))
    await env.idle(1)
    await env.write(8, 0xE8, (1, 22, 23))
    await env.idle(1)
    await scrub_until(env, 7)
    assert env.held[0] == 7
    env.set(sc_enable_i=1, sc_interval_i=1)
    while env.next_scrub != 8:
        await env.step()
    await env.step()  # grant of 8
    env.set(sc_enable_i=0)
    assert env.scrub_addrs[-1] == 8
    await env.write(8, 0xF8)  # in flight: stale
    await env.write(7, 0xF7)  # held word written in the result cycle of 8
    await env.idle(4)
    assert env.uncorr_seen[-2:] == [7, 8], env.uncorr_seen
    assert env.held is None
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_scrub_random(dut):
    """Random user reads and writes with injections while the scrub runs at random intervals;
    then a full pass in the idle RAM repairs every single-bit error. A user read of a
    double-bit word ends its content (as the context store, key store and node stack do)."""
    await scrub_random(dut, 0x5C21, kill_on_read=True)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_scrub_random_keep(dut):
    """The same with contents that stay live after a job's read (as the read buffer and the
    descriptor buffer keep a word live once written): the job-seen word keeps the scrubber from
    reporting a word a job read; every report is the model's. The one-record property is not
    checked here: the job-seen register holds the last such word only (common cells page)."""
    await scrub_random(dut, 0x5C22, kill_on_read=False)


async def scrub_random(dut, seed, kill_on_read):
    env = ScrubEnv(dut)
    env.kill_on_read = kill_on_read
    rng = random.Random(seed)
    await env.init()
    armed = False
    for i in range(6000):
        if i % 500 == 0:
            env.set(sc_enable_i=int(rng.random() < 0.85), sc_interval_i=rng.choice([0, 1, 2, 3, 7]))
        rd = rng.random() < 0.4
        wr = rng.random() < 0.35
        env.set(
            sc_rd_en_i=int(rd),
            sc_rd_addr_i=rng.randrange(DEPTH),
            sc_wr_en_i=int(wr),
            sc_wr_addr_i=rng.randrange(DEPTH),
            sc_wr_data_i=rng.getrandbits(DATA_W),
        )
        if wr and not armed and rng.random() < 0.2:
            dbl = int(rng.random() < 0.25)
            a, b = rng.randrange(CODE_W), rng.randrange(CODE_W)
            env.inj = 2 if dbl and a != b else 1
            env.set(sc_inj_i=inj_word(1, dbl, a, b))
            armed = True
        await env.step()
        if armed:
            # The user write of this cycle took it; arm stays low for at least one cycle.
            env.set(sc_inj_i=0)
            armed = False
    env.set(sc_inj_i=0)
    await env.idle(4)
    assert env.wb_count > 20, f"only {env.wb_count} write-backs"
    env.set(sc_enable_i=1, sc_interval_i=1)
    await env.idle(3 * DEPTH)
    env.set(sc_enable_i=0)
    await env.idle(6)
    assert not any(m[1] == 1 for m in env.mem), "single-bit error left after a full pass"
    found = sum(cont["found"] > 0 for cont in env.contents)
    dut._log.info(
        "double-bit contents found by the scrub %d, reported %d, held finds dropped by a read %d, "
        "finds of the job-seen word %d", found, len(env.uncorr_seen), env.held_dropped,
        env.js_hits)
    assert found >= 5 and env.uncorr_seen, "too few double-bit finds in the random run"
    if not kill_on_read:
        assert env.js_hits > 0, "no scrub find of a job-seen word"
    env.finish(one_record=kill_on_read)
