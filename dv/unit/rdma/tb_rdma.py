"""Read-DMA testbench environment (no test in this file).

Components, all stepped by one cycle loop (inputs driven at the falling edge; after ReadOnly()
the settled values show what the next rising edge samples, so valid && ready there is a
transfer):
  Memory        random bytes of a test window, read-only.
  AxiReadSub    AXI4 read subordinate: accepts AR with random ARREADY, answers each burst after a
                random latency, out of order across IDs (in order per ID), interleaving beats of
                different IDs, with RVALID gaps and SLVERR/DECERR on chosen beats.
  CmdDriver     pushes read commands in a given order with random valid gaps; a command is
                (stream, addr, len) or (stream, addr, len, spill, spill_seq).
  Scoreboard    per stream: expected output beats computed from the specification (bytes packed
                from byte 0, nbytes, last, poison from the first failing raw beat onwards, with
                bus_err telling a bus error from an uncorrectable buffer error).
Expected values come from the memory model and the command list, never from the design.
"""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

AXI_DATA_W = int(os.environ.get("HCE_AXI_DATA_W", "128"))
RD_OUTSTANDING = int(os.environ.get("HCE_RD_OUTSTANDING", "16"))
RD_BUF_BYTES = int(os.environ.get("HCE_RD_BUF_BYTES", "4096"))
NUM_CORES = int(os.environ.get("HCE_NUM_CORES", "4"))
NUM_STREAMS = 2 * NUM_CORES
BB = AXI_DATA_W // 8
META_W = 8
ID_CLASS_DATA = 0
RESP_OKAY, RESP_SLVERR, RESP_DECERR = 0, 2, 3
CMD_DEPTH = 4  # per-stream command FIFO of the design (documented in the unit spec)
CLK_PS = 2000


def small_config():
    return AXI_DATA_W == 64


class Memory:
    """Random bytes in [base, base + size)."""

    def __init__(self, rng, base=0x0000_4000_0000, size=1 << 18):
        self.base = base
        self.size = size
        self.data = bytes(rng.getrandbits(8) for _ in range(size))

    def read(self, addr, n):
        off = addr - self.base
        assert 0 <= off and off + n <= self.size, f"address {addr:#x} outside the test window"
        return self.data[off:off + n]


class Burst:
    def __init__(self, axi_id, addr, length, t_ready, err_beats):
        self.id = axi_id
        self.addr = addr
        self.len = length
        self.t_ready = t_ready
        self.beat = 0
        self.err_beats = err_beats  # beat index -> resp


class AxiReadSub:
    """AXI4 read subordinate with reordering across IDs, latency, gaps and errors."""

    def __init__(self, dut, mem, rng, ar_ready_p=0.8, lat=(4, 60), gap_p=0.2, err_p=0.0,
                 interleave=True):
        self.dut = dut
        self.mem = mem
        self.rng = rng
        self.ar_ready_p = ar_ready_p
        self.lat = lat
        self.gap_p = gap_p
        self.err_p = err_p
        self.interleave = interleave
        self.per_id = {}          # id -> deque of Burst
        self.outstanding = 0
        self.max_outstanding = 0
        self.bus_err_beats = {}   # beat address -> resp of a failing beat
        self.ar_ready = 0
        self.r_cur = None         # burst whose beat is offered
        self.r_valid = 0
        self.r_beats = 0
        self.first_ar = None
        self.last_r = None
        self.r_beat_addr_hs = None  # beat address of the R transfer of the last edge
        self.issued_bursts = 0

    def _new_burst(self, now, axi_id, addr, length, size):
        assert (axi_id >> 4) == ID_CLASS_DATA, f"ARID {axi_id:#x} not of the data class"
        assert size == BB.bit_length() - 1, f"ARSIZE {size}"
        assert length <= 15, f"ARLEN {length}"
        assert addr % BB == 0, f"ARADDR {addr:#x} not beat-aligned"
        assert (addr % 4096) + (length + 1) * BB <= 4096, f"burst at {addr:#x} crosses 4 KiB"
        slot = axi_id & 0xF
        assert not self.per_id.get(axi_id), f"ARID {axi_id} reused while outstanding"
        assert slot < RD_BUF_BYTES // (16 * BB), f"slot {slot} beyond the buffer"
        err = {}
        if self.err_p and self.rng.random() < self.err_p:
            resp = self.rng.choice([RESP_SLVERR, RESP_DECERR])
            if self.rng.random() < 0.25:
                for b in range(length + 1):
                    err[b] = resp
            else:
                err[self.rng.randrange(length + 1)] = resp
        for b, resp in err.items():
            self.bus_err_beats[addr + b * BB] = resp
        lat = self.rng.randint(*self.lat) if isinstance(self.lat, tuple) else self.lat
        self.per_id.setdefault(axi_id, deque()).append(Burst(axi_id, addr, length, now + lat, err))
        self.outstanding += 1
        self.issued_bursts += 1
        self.max_outstanding = max(self.max_outstanding, self.outstanding)
        assert self.outstanding <= RD_OUTSTANDING, "more than RD_OUTSTANDING bursts outstanding"
        if self.first_ar is None:
            self.first_ar = now

    def edge(self, now, s):
        """Applies the transfers of the rising edge just passed (s = values sampled before it)."""
        self.r_beat_addr_hs = None
        if s["ar_valid"] and s["ar_ready"]:
            self._new_burst(now, s["ar_id"], s["ar_addr"], s["ar_len"], s["ar_size"])
        if s["r_valid"] and s["r_ready"]:
            b = self.r_cur
            self.r_beat_addr_hs = b.addr + b.beat * BB
            self.r_beats += 1
            self.last_r = now
            b.beat += 1
            if b.beat > b.len:
                self.per_id[b.id].popleft()
                self.outstanding -= 1
                self.r_cur = None
            elif not self.interleave:
                pass
            else:
                self.r_cur = None  # pick again: beats of different IDs interleave
            self.r_valid = 0

    def drive(self, now):
        dut = self.dut
        self.ar_ready = 1 if self.rng.random() < self.ar_ready_p else 0
        dut.ar_ready_i.value = self.ar_ready
        if self.r_valid:
            return  # held until taken
        if self.r_cur is None:
            ready = [q[0] for q in self.per_id.values() if q and q[0].t_ready <= now]
            if ready and self.rng.random() >= self.gap_p:
                if self.interleave:
                    self.r_cur = self.rng.choice(ready)
                else:
                    self.r_cur = min(ready, key=lambda b: b.t_ready)
        if self.r_cur is None or (self.gap_p and self.rng.random() < self.gap_p / 2):
            dut.r_valid_i.value = 0
            return
        b = self.r_cur
        addr = b.addr + b.beat * BB
        resp = b.err_beats.get(b.beat, RESP_OKAY)
        data = self.mem.read(addr, BB)
        if resp != RESP_OKAY:
            data = bytes(self.rng.getrandbits(8) for _ in range(BB))
        dut.r_valid_i.value = 1
        dut.r_id_i.value = b.id
        dut.r_resp_i.value = resp
        dut.r_last_i.value = 1 if b.beat == b.len else 0
        dut.r_data_i.value = int.from_bytes(data, "little")
        self.r_valid = 1


class CmdDriver:
    def __init__(self, dut, rng, cmds, gap_p=0.3):
        self.dut = dut
        self.rng = rng
        self.cmds = deque(cmds)
        self.gap_p = gap_p
        self.valid = 0
        self.accepted = []

    def edge(self, s):
        if self.valid and s["cmd_ready"]:
            self.accepted.append(self.cmds.popleft())
            self.valid = 0

    def drive(self):
        if self.valid:
            return
        if self.cmds and self.rng.random() >= self.gap_p:
            stream, addr, length = self.cmds[0][:3]
            spill, seq = self.cmds[0][3:5] if len(self.cmds[0]) > 3 else (0, 0)
            self.dut.cmd_stream_i.value = stream
            self.dut.cmd_addr_i.value = addr
            self.dut.cmd_len_i.value = length
            self.dut.cmd_spill_i.value = spill
            self.dut.cmd_spill_seq_i.value = seq
            self.valid = 1
        self.dut.cmd_valid_i.value = self.valid


class Scoreboard:
    """Per-stream expected output, computed from the command list and the memory model."""

    def __init__(self, mem, axi):
        self.mem = mem
        self.axi = axi
        self.cmds = [deque() for _ in range(NUM_STREAMS)]
        self.beat_idx = [0] * NUM_STREAMS
        self.ecc_dbl_beats = set()
        self.beats = 0
        self.poisoned = 0
        self.cmds_done = 0

    def add(self, stream, addr, length):
        self.cmds[stream].append((addr, length))

    def pending(self):
        return sum(len(q) for q in self.cmds)

    def check(self, stream, meta, data):
        assert self.cmds[stream], f"stream {stream}: output beat without a command"
        addr, length = self.cmds[stream][0]
        i = self.beat_idx[stream]
        nbeats = (length + BB - 1) // BB
        nb = min(BB, length - i * BB)
        last = i == nbeats - 1
        first_raw = addr // BB
        last_raw = (addr + i * BB + nb - 1) // BB
        poison = False
        bus_err = False
        for raw in range(first_raw, last_raw + 1):
            ecc = (raw * BB) in self.ecc_dbl_beats
            bus = (raw * BB) in self.axi.bus_err_beats
            if ecc or bus:
                poison = True
                bus_err = not ecc
                break
        got_nb = meta >> 3
        got_last = (meta >> 2) & 1
        got_poison = (meta >> 1) & 1
        got_bus = meta & 1
        tag = f"stream {stream} cmd ({addr:#x}, {length}) beat {i}"
        assert got_nb == nb, f"{tag}: nbytes {got_nb}, expected {nb}"
        assert got_last == int(last), f"{tag}: last {got_last}, expected {int(last)}"
        assert got_poison == int(poison), f"{tag}: poison {got_poison}, expected {int(poison)}"
        if poison:
            assert got_bus == int(bus_err), f"{tag}: bus_err {got_bus}, expected {int(bus_err)}"
            self.poisoned += 1
        else:
            assert got_bus == 0, f"{tag}: bus_err set without poison"
            exp = self.mem.read(addr + i * BB, nb)
            got = data.to_bytes(BB, "little")[:nb]
            assert got == exp, f"{tag}: data {got.hex()} expected {exp.hex()}"
        self.beats += 1
        if last:
            self.cmds[stream].popleft()
            self.beat_idx[stream] = 0
            self.cmds_done += 1
        else:
            self.beat_idx[stream] = i + 1


class RdmaEnv:
    """Clock, reset and the cycle loop of the read-DMA testbench."""

    def __init__(self, dut, seed, **axi_kw):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem = Memory(self.rng)
        self.axi = AxiReadSub(dut, self.mem, self.rng, **axi_kw)
        self.sb = Scoreboard(self.mem, self.axi)
        self.drv = None
        self.out_ready_p = [1.0] * NUM_STREAMS
        self.out_ready = 0
        self.cycle = 0
        self.inj = None            # (dbl, bit_a, bit_b) while armed
        self.inj_fired = 0
        self.inj_fired_sgl = 0
        self.corr_events = 0
        self.uncorr_events = 0
        self.prev_r_addr = None
        self.r_hs_cycles = 0
        self.stream_beats = [0] * NUM_STREAMS
        self.last_out = None

    async def start(self):
        dut = self.dut
        for name in ("cmd_valid_i", "cmd_stream_i", "cmd_addr_i", "cmd_len_i", "cmd_spill_i",
                     "cmd_spill_seq_i", "spill_done_cnt_i", "ar_ready_i",
                     "r_valid_i", "r_id_i", "r_resp_i", "r_last_i", "r_data_i", "out_ready_i",
                     "inj_arm_i", "inj_dbl_i", "inj_bit_a_i", "inj_bit_b_i"):
            getattr(dut, name).value = 0
        # Reset is low before the first clock edge, so that no checker samples the random
        # initial state outside reset.
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        await Timer(CLK_PS, unit="ps")
        cocotb.start_soon(Clock(dut.clk_i, CLK_PS, unit="ps").start())
        for _ in range(5):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def random_layout(self, n, streams, lens, gap=(0, 300)):
        """n commands on the given streams with the given length sampler, disjoint beats."""
        cmds = []
        addr = self.mem.base + self.rng.randrange(BB)
        for _ in range(n):
            length = lens(self.rng)
            addr += self.rng.randint(*gap)
            if addr + length + BB >= self.mem.base + self.mem.size:
                addr = self.mem.base + self.rng.randrange(BB)
            cmds.append((self.rng.choice(streams), addr, length))
            # next command starts in a later beat, so a raw beat belongs to one command
            addr = ((addr + length + BB - 1) // BB) * BB + self.rng.randrange(BB)
        return cmds

    def sample(self):
        dut = self.dut
        s = {
            "cmd_ready": int(dut.cmd_ready_o.value),
            "ar_valid": int(dut.ar_valid_o.value),
            "ar_ready": self.axi.ar_ready,
            "r_valid": self.axi.r_valid,
            "r_ready": int(dut.r_ready_o.value),
            "out_valid": int(dut.out_valid_o.value),
            "inj_fired": int(dut.inj_fired_o.value),
            "corr": int(dut.evt_corr_o.value),
            "uncorr": int(dut.evt_uncorr_o.value),
        }
        if s["ar_valid"]:
            s["ar_id"] = int(dut.ar_id_o.value)
            s["ar_addr"] = int(dut.ar_addr_o.value)
            s["ar_len"] = int(dut.ar_len_o.value)
            s["ar_size"] = int(dut.ar_size_o.value)
        hs = s["out_valid"] & self.out_ready
        s["out_hs"] = hs
        if hs:
            s["out_meta"] = int(dut.out_meta_o.value)
            s["out_data"] = int(dut.out_data_o.value)
        return s

    def edge(self, s):
        """Transfers of the rising edge just passed."""
        self.axi.edge(self.cycle, s)
        if self.drv:
            before = len(self.drv.accepted)
            self.drv.edge(s)
            if len(self.drv.accepted) != before:
                self.sb.add(*self.drv.accepted[-1][:3])
        if s["out_hs"]:
            mask = (1 << AXI_DATA_W) - 1
            for st in range(NUM_STREAMS):
                if (s["out_hs"] >> st) & 1:
                    meta = (s["out_meta"] >> (st * META_W)) & 0xFF
                    data = (s["out_data"] >> (st * AXI_DATA_W)) & mask
                    self.sb.check(st, meta, data)
                    self.stream_beats[st] += 1
            self.last_out = self.cycle
        if s["r_valid"] and s["r_ready"]:
            self.r_hs_cycles += 1
        # The R path is registered: the beat written into the buffer in the cycle inj_fired is
        # high is the R transfer of the previous edge.
        if s["inj_fired"]:
            dbl = self.inj[0]
            assert self.prev_r_addr is not None, "injection fired without an R beat"
            if dbl:
                self.sb.ecc_dbl_beats.add(self.prev_r_addr)
            else:
                self.inj_fired_sgl += 1
            self.inj_fired += 1
            self.inj = None
            self.dut.inj_arm_i.value = 0
        self.corr_events += s["corr"]
        self.uncorr_events += s["uncorr"]
        self.prev_r_addr = self.axi.r_beat_addr_hs

    def arm(self, dbl, bit_a, bit_b=0):
        self.inj = (dbl, bit_a, bit_b)
        self.dut.inj_dbl_i.value = dbl
        self.dut.inj_bit_a_i.value = bit_a
        self.dut.inj_bit_b_i.value = bit_b
        self.dut.inj_arm_i.value = 1

    def drive(self):
        self.axi.drive(self.cycle)
        if self.drv:
            self.drv.drive()
        ready = 0
        for st in range(NUM_STREAMS):
            if self.rng.random() < self.out_ready_p[st]:
                ready |= 1 << st
        self.out_ready = ready
        self.dut.out_ready_i.value = ready

    async def step(self, on_cycle=None):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        if self.cycle > 1:
            self.edge(self._s)
        if on_cycle:
            on_cycle(self)
        self.drive()
        await ReadOnly()
        self._s = self.sample()

    async def run(self, cmds, max_cycles, on_cycle=None):
        """Runs until every command's output is checked; fails after max_cycles."""
        self.drv = CmdDriver(self.dut, self.rng, cmds)
        total = len(cmds)
        while self.sb.cmds_done < total or self.drv.cmds:
            await self.step(on_cycle)
            assert self.cycle < max_cycles, (
                f"watchdog: {self.sb.cmds_done}/{total} commands done after {self.cycle} cycles")
        # a few idle cycles: no stray output, nothing left outstanding
        for _ in range(20):
            await self.step()
        assert self.axi.outstanding == 0, "bursts still outstanding at the end"
        assert self.sb.pending() == 0, "commands without output at the end"
