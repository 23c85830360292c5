"""test_inline_regs: the inline stream registers against the register map (inline stream
registers; configurations with INLINE_EN = 1).

- Every profile word written with random values while the profile is disabled reads back with
  the undefined bits zero (PRF_CTRL [15:11], PRF_OUT_LEN [31:16]), a WRR weight of 0 reading 1
  and a ring slot count of 0 reading 1.
- An enabled profile ignores writes to every word; a PRF_CTRL write that clears the enable bit
  clears it and changes no other field.
- INL_STATUS, INL_FREE and INL_RING_IDX answer SLVERR to a write and keep their value; an
  offset of the inline window outside the map (0x4E0) answers SLVERR; INL_RING_SEL keeps
  [3:0].
- INL_CTRL enable gates s_axis_tready: low for 200 cycles while clear, high once set (idle
  unit).
- INL_PKT_CNT counts packets received and INL_ERR_CNT[15:0] STREAM_TID packets; a write
  clears each; INL_FREE reads the whole buffer and INL_STATUS idle once the packets left."""

import random

import pyuvm

import hce_tlm as tlm
from hce_inline_base_test import HceInlineBaseTest, prf_ctrl


def prf_read_value(off: int, v: int) -> int:
    if off == tlm.PRF_CTRL:
        v &= ~0xF800
        if not v >> 24:
            v |= 1 << 24
    elif off == tlm.PRF_OUT_LEN:
        v &= 0xFFFF
    elif off == tlm.PRF_RING_HI and not v >> 16:
        v |= 1 << 16
    return v


@pyuvm.test()
class test_inline_regs(HceInlineBaseTest):
    SEED = 4101
    MAX_CYCLES = 200_000

    async def inline_body(self):
        env, csr, sb = self.env, self.env.csr, self.env.sb
        rng = random.Random(self.SEED)
        words = (tlm.PRF_CTRL, tlm.PRF_OUT_LEN, tlm.PRF_MAX_LEN, tlm.PRF_AUX_LO, tlm.PRF_AUX_HI,
                 tlm.PRF_LEN1, tlm.PRF_RING_LO, tlm.PRF_RING_HI)
        shadow = {}
        for tid in range(tlm.INL_PROFILES):
            for off in words:
                v = rng.getrandbits(32)
                if off == tlm.PRF_CTRL:
                    v &= ~1
                    if tid % 4 == 0:
                        v &= 0x00FFFFFF      # weight 0
                if off == tlm.PRF_RING_HI and tid % 4 == 1:
                    v &= 0xFFFF              # slot count 0
                await csr.write(tlm.prf_reg(tid, off), v)
                shadow[(tid, off)] = prf_read_value(off, v)
        for (tid, off), want in shadow.items():
            got = await csr.read(tlm.prf_reg(tid, off))
            if got != want:
                sb.error(f"PRF{tid}+0x{off:02x} reads 0x{got:08x}, 0x{want:08x} expected")
        # enabled profile: writes ignored, clearing enable clears only it
        tid = 6
        ctrl = shadow[(tid, tlm.PRF_CTRL)] | 1
        await csr.write(tlm.prf_reg(tid, tlm.PRF_CTRL), ctrl)
        shadow[(tid, tlm.PRF_CTRL)] = prf_read_value(tlm.PRF_CTRL, ctrl)
        for off in words[1:]:
            await csr.write(tlm.prf_reg(tid, off), rng.getrandbits(32))
        await csr.write(tlm.prf_reg(tid, tlm.PRF_CTRL), (ctrl ^ 0x00FF00F0) | 1)
        for off in words:
            got = await csr.read(tlm.prf_reg(tid, off))
            if got != shadow[(tid, off)]:
                sb.error(f"enabled PRF{tid}+0x{off:02x} reads 0x{got:08x} after writes, "
                         f"0x{shadow[(tid, off)]:08x} expected (writes ignored)")
        await csr.write(tlm.prf_reg(tid, tlm.PRF_CTRL), (ctrl ^ 0x00FF00F0) & ~1)
        got = await csr.read(tlm.prf_reg(tid, tlm.PRF_CTRL))
        want = shadow[(tid, tlm.PRF_CTRL)] & ~1
        if got != want:
            sb.error(f"PRF{tid}.CTRL 0x{got:08x} after clearing enable, 0x{want:08x} expected "
                     f"(only the enable bit changes)")
        # read-only and unmapped offsets
        for addr in (tlm.REG_INL_STATUS, tlm.REG_INL_FREE, tlm.REG_INL_RING_IDX):
            before = await csr.read(addr)
            resp = await csr.write(addr, 0x5A5A5A5A, expect_ok=False)
            after = await csr.read(addr)
            if resp != 2 or after != before:
                sb.error(f"write to read-only 0x{addr:03x}: resp {resp}, 0x{before:08x} -> "
                         f"0x{after:08x} (SLVERR, no change expected)")
        resp = await csr.write(0x4E0, 1, expect_ok=False)
        if resp != 2:
            sb.error(f"write to unmapped 0x4E0: resp {resp}, SLVERR expected")
        await csr.write(tlm.REG_INL_RING_SEL, 0xFFFFFFFF)
        got = await csr.read(tlm.REG_INL_RING_SEL)
        if got != 0xF:
            sb.error(f"INL_RING_SEL reads 0x{got:08x} after writing all ones, 0xf expected")
        # enable gates s_axis_tready
        n = await self.tready_high_cycles(200)
        if n:
            sb.error(f"s_axis_tready high in {n} of 200 cycles with INL_CTRL.enable clear")
        await self.stream_enable(True)
        n = await self.tready_high_cycles(200)
        if n < 100:
            sb.error(f"s_axis_tready high in only {n} of 200 cycles of an idle enabled unit")
        # counters (profile 2 stays disabled: STREAM_TID packets)
        self.axis.set_backpressure(0.2, 0.2)
        pkts = [self.new_packet(2, rng.randrange(0, 600), rng) for _ in range(5)]
        for p in pkts:
            p.status = 0x14
        await self.send_all(pkts)
        await self.recv_check(pkts, "counters")
        await self.wait_table_empty()
        cnt = await csr.read(tlm.REG_INL_PKT_CNT)
        err = await csr.read(tlm.REG_INL_ERR_CNT)
        free = await csr.read(tlm.REG_INL_FREE)
        if cnt != 5 or err != 5 or free != self.cfg.inline_buf_bytes:
            sb.error(f"INL_PKT_CNT {cnt}, INL_ERR_CNT 0x{err:08x}, INL_FREE {free}: 5, 5 and "
                     f"{self.cfg.inline_buf_bytes} expected")
        await csr.write(tlm.REG_INL_PKT_CNT, 0)
        await csr.write(tlm.REG_INL_ERR_CNT, 0)
        cnt = await csr.read(tlm.REG_INL_PKT_CNT)
        err = await csr.read(tlm.REG_INL_ERR_CNT)
        if cnt or err:
            sb.error(f"INL_PKT_CNT {cnt}, INL_ERR_CNT {err} after a write: 0 expected")
        await self.drain_log()
        self.check_stream_records(pkts, "counters")
