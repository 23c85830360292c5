"""hce_scrub_ctl (DEPTH 16, DATA_W 64, INIT 1) beside an hce_ecc_ram_2p, with the owner's slot
logic of the harness. A model of the RAM (data and error state per word, from every write the
RAM takes and the injection that fired on it) checks every user and scrub read (data, corr,
uncorr), every write-back (only a word that holds a single-bit error, with its correct data,
so never a stale one), fixed_o and uncorr_o. Tests: the initialization sweep, scrub read rate
per interval, repair of injected single-bit errors and reporting of double-bit errors in an
idle RAM, cancellation of a stale write-back by a user write at every distance, random user
traffic with injections and a full scrub pass at the end, scrub reads never taking a cycle a
user read wants."""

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

    def set(self, **kw):
        self.drive.update(kw)

    async def step(self):
        """One cycle: apply drive values at the falling edge, check at ReadOnly."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        for name, value in self.drive.items():
            getattr(dut, name).value = value
        await ReadOnly()
        self.check()
        await RisingEdge(dut.clk_i)
        self.cycle += 1

    def check(self):
        dut = self.dut
        c = self.cycle
        # Results of reads issued two cycles ago.
        evt = int(dut.sc_evt_o.value)
        evt_corr, evt_uncorr, evt_addr = (evt >> 17) & 1, (evt >> 16) & 1, evt & 0xFFFF
        rd_valid = int(dut.sc_rd_valid_o.value)
        due = [r for r in self.reads if r[0] == c]
        self.reads = [r for r in self.reads if r[0] != c]
        assert len(due) <= 1
        if due:
            _, addr, data, err, scrub = due[0]
            assert rd_valid == (0 if scrub else 1), f"cycle {c}: user rd_valid {rd_valid}"
            assert evt_addr == addr, f"cycle {c}: evt addr {evt_addr} != {addr}"
            assert evt_corr == int(err == 1), f"cycle {c}: corr {evt_corr} for error {err}"
            assert evt_uncorr == int(err == 2), f"cycle {c}: uncorr {evt_uncorr} for error {err}"
            if not scrub and err != 2:
                got = int(dut.sc_rd_data_o.value)
                assert got == data, f"cycle {c}: read {addr} data {got:#x} != {data:#x}"
            if scrub and err == 2:
                self.uncorr_due.append((c + 1, addr))
        else:
            assert rd_valid == 0 and evt_corr == 0 and evt_uncorr == 0, f"cycle {c}: stray read"
        # Result pulses.
        fixed = int(dut.sc_fixed_o.value)
        exp_fixed = int(bool(self.fixed_due) and self.fixed_due[0] == c)
        if exp_fixed:
            self.fixed_due.pop(0)
        assert fixed == exp_fixed, f"cycle {c}: fixed_o {fixed}, expected {exp_fixed}"
        self.fixed_count += fixed
        uncorr = int(dut.sc_uncorr_o.value)
        exp_u = [u for u in self.uncorr_due if u[0] == c]
        self.uncorr_due = [u for u in self.uncorr_due if u[0] != c]
        assert uncorr == len(exp_u), f"cycle {c}: uncorr_o {uncorr}, expected {len(exp_u)}"
        if uncorr:
            ua = int(dut.sc_uncorr_addr_o.value)
            assert ua == exp_u[0][1], f"cycle {c}: uncorr_addr {ua} != {exp_u[0][1]}"
            self.uncorr_seen.append(ua)
        # Reads issued in this cycle see the words before this cycle's write.
        if int(dut.sc_ram_rd_en_o.value):
            addr = int(dut.sc_ram_rd_addr_o.value)
            scrub = int(dut.sc_scrub_rd_o.value)
            assert self.mem[addr] is not None, f"cycle {c}: read of unwritten word {addr}"
            if scrub:
                self.scrub_reads += 1
                self.scrub_addrs.append(addr)
                assert int(dut.sc_init_done_o.value), "scrub read during the initialization"
            else:
                assert int(dut.sc_rd_en_i.value), "user read slot taken by the scrub"
            data, err = self.mem[addr]
            self.reads.append((c + 2, addr, data, err, scrub))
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
        else:
            assert not int(dut.sc_inj_fired_o.value)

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

    def finish(self):
        assert self.fixed_count == self.wb_count, "fixed_o count != write-backs"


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
    reported with their address every pass and left in place."""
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
    for a in doubles:
        assert env.uncorr_seen.count(a) >= 2, f"uncorr of {a} reported {env.uncorr_seen}"
    # User reads after the repair: clean data, no event (checked by the model).
    for a in range(DEPTH):
        env.set(sc_rd_en_i=1, sc_rd_addr_i=a)
        await env.step()
    await env.idle(4)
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


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_scrub_random(dut):
    """Random user reads and writes with injections while the scrub runs at random intervals;
    then a full pass in the idle RAM repairs every single-bit error."""
    env = ScrubEnv(dut)
    rng = random.Random(0x5C21)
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
    env.finish()
