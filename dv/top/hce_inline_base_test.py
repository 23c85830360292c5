"""Base test of the AXI4-Stream inline path at the top level (configurations with
INLINE_EN = 1): the stream agent, profile programming, the error-log drain and the output
check of every packet against the specification (doc/units/inline.rst)."""

from __future__ import annotations

import random
from typing import Dict, List

import cocotb
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_axis_agent import HceAxisAgent
from hce_base_test import HceBaseTest
from hce_inl_packet import TUSER_POISON, HceInlPacket
from hce_timing import aclk_cycles

INL_APPEND, INL_RECORD = 0, 1
INL_OP_HASH, INL_OP_HMAC, INL_OP_KMAC = 0, 1, 2
INL_CTRL_EN, INL_CTRL_FLUSH = 1 << 0, 1 << 1
PRF_CTRL_RESET = 0x01000000   # PRF_CTRL after reset: every field 0; the WRR weight 0 reads as 1


def prf_ctrl(enable: int, mode: int, op: int, alg: int, queue: int = 0, key: int = 0,
             weight: int = 1) -> int:
    """PRF_CTRL word: [0] enable [1] mode [3:2] op [7:4] alg [10:8] queue [23:16] key slot
    [31:24] WRR weight."""
    return (enable & 1) | (mode & 1) << 1 | (op & 3) << 2 | (alg & 0xF) << 4 | \
        (queue & 7) << 8 | (key & 0xFF) << 16 | (weight & 0xFF) << 24


class HceInlineBaseTest(HceBaseTest):
    MAX_CYCLES = 400_000

    async def body(self):
        env = self.env
        if not getattr(self.cfg, "inline_en", False):
            env.sb.error(f"{type(self).__name__} needs a configuration with INLINE_EN = 1, "
                         f"not {self.cfg.name}")
            return
        self.bb = self.cfg.beat_bytes
        self.axis = HceAxisAgent(env.dut, random.Random(self.SEED ^ 0x5A5A), self.bb)
        self.serial = 0          # packets sent since reset (the error-log packet index)
        self.records: List[tuple] = []
        self.m_axis_beats = 0    # m_axis transfers seen by m_axis_rule
        await self.inline_body()

    async def inline_body(self):
        raise NotImplementedError

    # -- registers ------------------------------------------------------------------------------
    async def set_profile(self, tid: int, ctrl: int, out_len: int = 0, max_len: int = 0xFFFFFFFF,
                          ring_base: int = 0, slot_size: int = 0, slot_count: int = 0):
        csr = self.env.csr
        await csr.write(tlm.prf_reg(tid, tlm.PRF_CTRL), ctrl & ~1)  # fields while disabled
        await csr.write(tlm.prf_reg(tid, tlm.PRF_OUT_LEN), out_len)
        await csr.write(tlm.prf_reg(tid, tlm.PRF_MAX_LEN), max_len)
        await csr.write(tlm.prf_reg(tid, tlm.PRF_LEN1), (slot_size & 0xFFFF) << 16)
        await csr.write(tlm.prf_reg(tid, tlm.PRF_RING_LO), ring_base & 0xFFFFFFFF)
        await csr.write(tlm.prf_reg(tid, tlm.PRF_RING_HI),
                        (ring_base >> 32) & 0xFFFF | (slot_count & 0xFFFF) << 16)
        if ctrl & 1:
            await csr.write(tlm.prf_reg(tid, tlm.PRF_CTRL), ctrl)

    async def stream_enable(self, on: bool = True):
        await self.env.csr.write(tlm.REG_INL_CTRL, INL_CTRL_EN if on else 0)

    # -- error log --------------------------------------------------------------------------------
    async def drain_log(self) -> List[tuple]:
        """Pop every error-log record: (status, ram, queue, no_job, tag, sq_idx, addr)."""
        csr = self.env.csr
        got = []
        while True:
            st = await csr.read(tlm.REG_ERRLOG_STATUS)
            if st & 0x100:
                self.env.sb.error(f"error log overflowed (ERRLOG_STATUS 0x{st:08x})")
                await csr.write(tlm.REG_ERRLOG_POP, 1 << 8)
            if not st & 0xFF:
                break
            d0 = await csr.read(tlm.REG_ERRLOG_DATA0)
            d1 = await csr.read(tlm.REG_ERRLOG_DATA1)
            d2 = await csr.read(tlm.REG_ERRLOG_DATA2)
            await csr.write(tlm.REG_ERRLOG_POP, 1)
            got.append((d0 & 0xFF, (d0 >> 8) & 0xF, (d0 >> 12) & 7, (d0 >> 15) & 1, d1,
                        d2 & 0xFFFF, d2 >> 16))
        self.records += got
        return got

    def check_stream_records(self, pkts: List[HceInlPacket], what: str):
        """One record per packet that left with a non-OK status: that status, RAM id
        RAM_PKT_BUF, no job, the packet index in the tag and the TID in the address field
        (queue 0 for STREAM_TID, else the profile's bound queue, here 0)."""
        want = sorted((p.status, p.serial & 0xFFFF, p.tid) for p in pkts
                      if p.status != tlm.ST_OK)
        got = sorted((r[0], r[4], r[6]) for r in self.records
                     if r[1] == tlm.RAM_PKT_BUF and r[3])
        if want != got:
            self.env.sb.error(f"{what}: error-log records (status, index, tid) {got[:8]}..., "
                              f"{want[:8]}... expected ({len(got)} vs {len(want)})")

    # -- packets -------------------------------------------------------------------------------
    def new_packet(self, tid: int, nbytes: int, rng: random.Random, **kw) -> HceInlPacket:
        p = HceInlPacket.random(self.serial, tid, nbytes, self.bb, rng, **kw)
        self.serial += 1
        return p

    async def send_all(self, pkts: List[HceInlPacket]):
        for p in pkts:
            await self.axis.send(p)

    async def recv_packet(self, limit: int):
        """The next output packet as (TID, beats), or None when none has ended within limit
        aclk (checked every 64 aclk)."""
        task = cocotb.start_soon(self.axis.recv_beats())
        waited = 0
        while not task.done() and waited < limit:
            await aclk_cycles(self.env.dut.aclk, 64)
            waited += 64
        if not task.done():
            task.cancel()
            return None
        return task.result()

    async def recv_check(self, pkts: List[HceInlPacket], what: str, limit: int = 200_000):
        """Receive one output packet per sent packet, in arrival order, and compare every beat
        with the specification's output (TDATA of a poisoned beat excepted)."""
        sb = self.env.sb
        for p in pkts:
            got = await self.recv_packet(limit)
            if got is None:
                sb.error(f"{what}: packet {p.serial} (tid {p.tid}) never left the output "
                         f"stream ({limit} aclk)")
                return
            tid, beats = got
            want = p.expected_beats()
            if tid != p.tid:
                sb.error(f"{what}: packet {p.serial}: TID {tid}, {p.tid} expected")
            if len(beats) != len(want):
                sb.error(f"{what}: packet {p.serial} (tid {p.tid}, {len(p.msg)} bytes): "
                         f"{len(beats)} beats out, {len(want)} expected")
                continue
            for i, (g, w) in enumerate(zip(beats, want)):
                poison = bool(g[3] & TUSER_POISON)
                if poison != (i in p.poison_beats):
                    sb.error(f"{what}: packet {p.serial} beat {i}: TUSER poison {poison}")
                gd = g[0] if not poison else w[0]
                if (gd, g[1], g[2], g[3] & ~TUSER_POISON) != w:
                    sb.error(f"{what}: packet {p.serial} (tid {p.tid}) beat {i}: data/keep/"
                             f"last/tuser {gd.hex()} {g[1]:#x} {g[2]} {g[3]:#x}, "
                             f"{w[0].hex()} {w[1]:#x} {w[2]} {w[3]:#x} expected")
                    break
            else:
                sb.checked_digests += int(p.digest is not None)

    async def recv_forms(self, pkts: List[HceInlPacket], kinds: Dict[int, str], what: str,
                         limit: int = 20_000) -> bool:
        """Receive one output packet per sent packet, in arrival order, each in the form that
        kinds[serial] allows: "digest" (its data beats and its digest beats, status OK),
        "aborted" (its data beats, ST_ABORTED on the last) or "either". p.digest is the
        expected digest; p.status and p.digest are left as the packet came out. False at the
        first packet that is missing or in no allowed form."""
        sb = self.env.sb
        for p in pkts:
            out = await self.recv_packet(limit)
            if out is None:
                sb.error(f"{what}: packet {p.serial} ({len(p.msg)} bytes) never left the "
                         f"output stream")
                return False
            tid, beats = out
            got = [(d, k, last, u & ~TUSER_POISON) for d, k, last, u in beats]
            forms = {"digest": (tlm.ST_OK, p.digest), "aborted": (tlm.ST_ABORTED, None)}
            allowed = list(forms) if kinds[p.serial] == "either" else [kinds[p.serial]]
            match = None
            for f in allowed:
                p.status, p.digest = forms[f]
                if tid == p.tid and got == p.expected_beats():
                    match = f
                    break
            if match is None:
                sb.error(f"{what}: packet {p.serial} ({len(p.msg)} bytes, {kinds[p.serial]}): "
                         f"TID {tid}, {len(beats)} beats, last TUSER 0x{beats[-1][3]:x}: not "
                         f"{' or '.join(allowed)}")
                return False
            p.status, p.digest = forms[match]
            sb.checked_digests += int(match == "digest")
        return True

    async def wait_table_empty(self, limit: int = 20_000) -> bool:
        for _ in range(limit // 32):
            st = await self.env.csr.read(tlm.REG_INL_STATUS)
            if st & 2:
                return True
            await aclk_cycles(self.env.dut.aclk, 32)
        self.env.sb.error(f"INL_STATUS never idle ({limit} aclk)")
        return False

    async def read_ram_counter(self, ram: int):
        w = await self.env.csr.read(tlm.REG_CORR_CNT_BASE + 4 * ram)
        return w & 0xFFFF, w >> 16

    async def wait_until(self, cond, limit: int) -> bool:
        """Wait until cond() holds, sampled at each aclk edge, for at most limit cycles."""
        dut = self.env.dut
        for _ in range(limit):
            if cond():
                return True
            await RisingEdge(dut.aclk)
        return cond()

    async def m_axis_rule(self):
        """AXI4-Stream: m_axis TVALID, once high, stays high until the transfer (started once
        by a test, runs to its end). Counts the transfers in m_axis_beats."""
        dut, sb = self.env.dut, self.env.sb
        prev_v, prev_r = 0, 0
        cyc = 0
        while True:
            await RisingEdge(dut.aclk)
            cyc += 1
            try:
                v, r = int(dut.m_axis_tvalid.value), int(dut.m_axis_tready.value)
            except ValueError:
                continue
            if prev_v and not prev_r and not v:
                sb.error(f"m_axis_tvalid fell without a transfer (aclk {cyc}, eresetn "
                         f"{int(dut.eresetn.value)})")
            self.m_axis_beats += v & r
            prev_v, prev_r = v, r

    async def tready_high_cycles(self, n: int) -> int:
        c = 0
        for _ in range(n):
            await RisingEdge(self.env.dut.aclk)
            c += int(self.env.dut.s_axis_tready.value)
        return c
