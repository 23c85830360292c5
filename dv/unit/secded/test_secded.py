"""Unit test of the SECDED RAM wrappers hce_ecc_ram_2p and hce_ecc_ram_1p.

Expected code words, corrections and flags come from hsiao_model (the code's definition), not
from the RTL. Checks: the stored code word of every write (read through the RAM model's array),
read data and the 2-cycle read latency, every single-bit position of the code word corrected
and counted through evt_o.corr, every pair of positions for one word and a sample of pairs on
other words detected through evt_o.uncorr, evt_o.addr, and the injection handshake (inj_fired_o
in the write's cycle, once per arm).
"""

import itertools
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from hsiao_model import Hsiao

PORTS = os.environ.get("RAM_PORTS", "2p")
DATA_W = int(os.environ.get("RAM_DATA_W", "64"))
DEPTH = int(os.environ.get("RAM_DEPTH", "32"))
READ_LATENCY = 2
WATCHDOG_STEPS = 400000


class EccRam:
    """Drives one wrapper a cycle at a time and checks every read against the model."""

    def __init__(self, dut, code):
        self.dut = dut
        self.code = code
        self.mem = {}  # address -> stored code word (model)
        self.pending = []  # (due step, address, expected data, corr, uncorr)
        self.step_no = 0
        self.corr_events = 0
        self.uncorr_events = 0
        self.fired = 0

    def _drive_idle(self):
        d = self.dut
        if PORTS == "2p":
            d.wr_en_i.value = 0
            d.rd_en_i.value = 0
        else:
            d.req_i.value = 0
            d.we_i.value = 0
        d.inj_i.value = 0
        d.inj_skip_i.value = 0

    async def step(self, wr=None, rd=None, inj=None):
        """One cycle: wr=(addr, data), rd=addr, inj=(arm, dbl, bit_a, bit_b). Returns fired."""
        d = self.dut
        await FallingEdge(d.clk_i)
        self.step_no += 1
        assert self.step_no < WATCHDOG_STEPS, "watchdog: step limit reached"
        self._drive_idle()
        arm, dbl, bit_a, bit_b = inj if inj else (0, 0, 0, 0)
        d.inj_i.value = (arm << 17) | (dbl << 16) | (bit_a << 8) | bit_b
        if PORTS == "2p":
            if wr is not None:
                d.wr_en_i.value = 1
                d.wr_addr_i.value = wr[0]
                d.wr_data_i.value = wr[1]
            if rd is not None:
                d.rd_en_i.value = 1
                d.rd_addr_i.value = rd
        else:
            assert wr is None or rd is None, "single port: one access per cycle"
            if wr is not None:
                d.req_i.value = 1
                d.we_i.value = 1
                d.addr_i.value = wr[0]
                d.wdata_i.value = wr[1]
            if rd is not None:
                d.req_i.value = 1
                d.we_i.value = 0
                d.addr_i.value = rd
        await ReadOnly()
        fired = int(d.inj_fired_o.value)
        self._check_outputs()
        if rd is not None:
            stored = self.mem[rd]
            data, corr, uncorr = self.code.decode(stored)
            self.pending.append((self.step_no + READ_LATENCY, rd, data, corr, uncorr))
        if wr is not None:
            word = self.code.encode(wr[1])
            if fired:
                word ^= 1 << bit_a
                if dbl:
                    word ^= 1 << bit_b
            self.mem[wr[0]] = word
        self.fired += fired
        return fired

    def _check_outputs(self):
        d = self.dut
        if PORTS == "2p":
            valid = int(d.rd_valid_o.value)
            rdata = d.rd_data_o.value
        else:
            valid = int(d.rvalid_o.value)
            rdata = d.rdata_o.value
        evt = int(d.evt_o.value)
        corr = (evt >> 17) & 1
        uncorr = (evt >> 16) & 1
        evt_addr = evt & 0xFFFF
        if not valid:
            assert corr == 0 and uncorr == 0, "event flag without read data"
            assert not self.pending or self.pending[0][0] > self.step_no, (
                f"read data missing {READ_LATENCY} cycles after the read")
            return
        assert self.pending, "read data without a read"
        due, addr, data, exp_corr, exp_uncorr = self.pending.pop(0)
        assert due == self.step_no, f"read latency {self.step_no - due + READ_LATENCY}"
        assert corr == int(exp_corr), f"addr {addr}: corr {corr}, expected {int(exp_corr)}"
        assert uncorr == int(exp_uncorr), (
            f"addr {addr}: uncorr {uncorr}, expected {int(exp_uncorr)}")
        assert evt_addr == addr, f"evt_o.addr {evt_addr}, expected {addr}"
        if not exp_uncorr:
            assert int(rdata) == data, f"addr {addr}: read {int(rdata):#x}, expected {data:#x}"
        self.corr_events += corr
        self.uncorr_events += uncorr

    def check_stored(self, addr):
        """The RAM array holds the model's code word (encoder and injection check)."""
        stored = int(self.dut.u_ram.mem_q[addr].value)
        exp = self.mem[addr]
        assert stored == exp, f"addr {addr}: stored {stored:#x}, expected {exp:#x}"

    async def drain(self):
        for _ in range(READ_LATENCY + 1):
            await self.step()
        assert not self.pending, "reads left without data"


async def inject_and_read(ram, addr, data, bits):
    """Writes data with the given code bits inverted, then reads it back."""
    bit_a = bits[0]
    bit_b = bits[1] if len(bits) > 1 else 0
    fired = await ram.step(wr=(addr, data), inj=(1, int(len(bits) > 1), bit_a, bit_b))
    assert fired == 1, "inj_fired_o not high in the write's cycle"
    await ram.step(rd=addr)
    ram.check_stored(addr)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_secded(dut):
    rng = random.Random(0xECC0 + DATA_W * 2 + (PORTS == "1p"))
    code = Hsiao(DATA_W)
    n = code.n
    dut._log.info(f"{PORTS} DATA_W {DATA_W}: code width {n}, {code.r} check bits")
    assert n == {64: 72, 128: 137, 39: 46}.get(DATA_W, n), "unexpected code size"
    ram = EccRam(dut, code)
    ram._drive_idle()
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2000, unit="ps").start())
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    # Fill every word, check the stored code words, read back with no events.
    for addr in range(DEPTH):
        fired = await ram.step(wr=(addr, rng.getrandbits(DATA_W)))
        assert fired == 0, "injection fired while not armed"
    await ram.step()
    for addr in range(DEPTH):
        ram.check_stored(addr)
        await ram.step(rd=addr)
    await ram.drain()
    assert ram.corr_events == 0 and ram.uncorr_events == 0, "events on clean words"

    # Random traffic, 2p: reads and writes in the same cycle to different addresses.
    for _ in range(2000):
        wr = rd = None
        if rng.random() < 0.5:
            wr = (rng.randrange(DEPTH), rng.getrandbits(DATA_W))
        if rng.random() < 0.5 and (PORTS == "2p" or wr is None):
            rd = rng.randrange(DEPTH)
            if wr is not None and wr[0] == rd:
                rd = (rd + 1) % DEPTH
        await ram.step(wr=wr, rd=rd)
    await ram.drain()
    assert ram.corr_events == 0 and ram.uncorr_events == 0, "events on clean words"

    # Injection handshake: arm without a write does not fire; arm held over two writes
    # fires on the first only; bit_b is ignored without dbl.
    for _ in range(3):
        assert await ram.step(inj=(1, 1, 5, 6)) == 0, "fired without a write"
    await ram.step()
    assert await ram.step(wr=(1, 0x1234), inj=(1, 0, 3, 9)) == 1, "did not fire"
    assert await ram.step(wr=(2, 0x5678), inj=(1, 0, 3, 9)) == 0, "fired twice on one arm"
    await ram.step(rd=1)
    await ram.step(rd=2)
    ram.check_stored(1)
    ram.check_stored(2)
    await ram.drain()
    assert ram.corr_events == 1 and ram.uncorr_events == 0, "arm handshake events"

    # Every single-bit position of the code word: corrected and counted.
    corr_before = ram.corr_events
    for bit in range(n):
        await inject_and_read(ram, bit % DEPTH, rng.getrandbits(DATA_W), [bit])
    await ram.drain()
    assert ram.corr_events - corr_before == n, (
        f"{ram.corr_events - corr_before} corrections for {n} single-bit errors")
    assert ram.uncorr_events == 0, "single-bit error reported uncorrectable"

    # Every pair of positions for one word, then a sample of pairs on other words: detected.
    word = rng.getrandbits(DATA_W)
    pairs = list(itertools.combinations(range(n), 2))
    for i, (a, b) in enumerate(pairs):
        await inject_and_read(ram, i % DEPTH, word, [a, b])
    sample = 0
    for _ in range(24):
        word = rng.getrandbits(DATA_W)
        for a, b in rng.sample(pairs, 32):
            await inject_and_read(ram, rng.randrange(DEPTH), word, [a, b])
            sample += 1
    await ram.drain()
    assert ram.uncorr_events == len(pairs) + sample, (
        f"{ram.uncorr_events} detections for {len(pairs) + sample} double-bit errors")
    assert ram.corr_events - corr_before == n, "double-bit error reported correctable"
    dut._log.info(f"{n} single-bit errors corrected, {len(pairs)} + {sample} double-bit "
                  f"errors detected, {ram.fired} injections fired")
