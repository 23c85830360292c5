"""test_inline_errors: stream errors of the inline path at the top level (doc/units/inline.rst,
Errors, Packet buffer, Reset and flush; configurations with INLINE_EN = 1).

- Disabled and unknown TIDs (profile disabled; enabled with operation 3; HMAC with a SHA-3
  algorithm; a reserved algorithm code): random packets of 0 to 2 KiB with random null bytes
  and all-null beats, and one packet longer than the packet buffer, back-pressure on both
  streams; every packet leaves byte for byte as it
  came with ST_STREAM_TID on TLAST; one error-log record each (RAM_PKT_BUF, no job, packet
  index in the tag, TID in the address); ERR_CAUSE bit 7; INL_ERR_CNT.
- Packet buffer SECDED: a single-bit injection (RAM id 7) is corrected (data intact) and
  counted in CORR_CNT[7]; a double-bit injection poisons that beat (TUSER[9]), is counted as
  uncorrectable and in INL_POISON_CNT.
- Flush with the output held: INL_CTRL[1] reads 1 until the table is empty (after the output
  is released); what leaves is zero or more whole packets, then at most one prefix of the next
  ended by one null beat with TLAST and ST_ABORTED; the records of the flushed STREAM_TID
  packets keep that status (the first error), one each; later packets pass normally."""

import random

import pyuvm

import hce_tlm as tlm
from hce_inl_packet import ST_STREAM_TID, TUSER_STATUS_LSB
from hce_inline_base_test import (INL_CTRL_EN, INL_CTRL_FLUSH, INL_OP_HMAC, INL_APPEND,
                                  HceInlineBaseTest, prf_ctrl)
from hce_timing import aclk_cycles

ERR_CAUSE_STREAM = 7


@pyuvm.test()
class test_inline_errors(HceInlineBaseTest):
    SEED = 4201
    MAX_CYCLES = 600_000

    async def inline_body(self):
        env, csr, sb = self.env, self.env.csr, self.env.sb
        rng = random.Random(self.SEED)
        sha3 = tlm.ALG_CODE["sha3_256"]
        await self.set_profile(5, prf_ctrl(1, INL_APPEND, 3, tlm.ALG_CODE["sha256"]))
        await self.set_profile(6, prf_ctrl(1, INL_APPEND, INL_OP_HMAC, sha3))
        await self.set_profile(7, prf_ctrl(1, INL_APPEND, 0, 6))
        await self.stream_enable(True)
        await csr.write(tlm.REG_ERR_CAUSE, 0xFFFFFFFF)
        # -- disabled and unknown TIDs under back-pressure
        self.axis.set_backpressure(0.3, 0.3)
        tids = (0, 3, 5, 6, 7, 15)
        all_pkts = []
        for group in range(5):
            pkts = [self.new_packet(rng.choice(tids), rng.choice(
                (0, 1, 15, 16, 17, rng.randrange(2048))), rng) for _ in range(8)]
            if group == 2:
                # longer than the packet buffer: an unhashed packet flows through
                pkts[3] = self.new_packet(0, self.cfg.inline_buf_bytes + 4096, rng,
                                          null_prob=0.05, null_beat_prob=0.0)
                for j, p in enumerate(pkts):
                    p.serial = pkts[0].serial + j
                self.serial = pkts[0].serial + len(pkts)
            for p in pkts:
                p.status = ST_STREAM_TID
            await self.send_all(pkts)
            await self.recv_check(pkts, f"stream errors group {group}")
            await self.drain_log()
            all_pkts += pkts
        self.check_stream_records(all_pkts, "stream errors")
        cause = await csr.read(tlm.REG_ERR_CAUSE)
        if not (cause >> ERR_CAUSE_STREAM) & 1:
            sb.error(f"ERR_CAUSE 0x{cause:08x}: bit {ERR_CAUSE_STREAM} (stream error) clear "
                     f"after STREAM_TID records")
        err = await csr.read(tlm.REG_INL_ERR_CNT)
        if err & 0xFFFF != len(all_pkts) or err >> 16:
            sb.error(f"INL_ERR_CNT 0x{err:08x}: {len(all_pkts)} STREAM_TID and 0 too-long "
                     f"expected")
        self.records = []
        # -- packet-buffer ECC: single corrected, double poisoned
        self.axis.set_backpressure(0.0, 0.0)
        for dbl in (0, 1):
            await self.wait_table_empty()
            await csr.write(tlm.REG_INJECT_BITS, 5 | (77 << 8))
            await csr.write(tlm.REG_INJECT, tlm.RAM_PKT_BUF | (dbl << 4) | tlm.INJ_ARM)
            p = self.new_packet(3, 200, rng, null_prob=0.0, null_beat_prob=0.0)
            p.status = ST_STREAM_TID
            if dbl:
                p.poison_beats = {0}
            await self.send_all([p])
            await self.recv_check([p], f"buffer {'double' if dbl else 'single'}-bit")
            inj = await csr.read(tlm.REG_INJECT)
            if inj & tlm.INJ_ARM:
                sb.error(f"REG_INJECT 0x{inj:08x}: the packet-buffer injection never fired")
            await aclk_cycles(env.dut.aclk, 20)
            corr, unc = await self.read_ram_counter(tlm.RAM_PKT_BUF)
            if (corr, unc) != (1 - dbl, dbl):
                sb.error(f"CORR_CNT[{tlm.RAM_PKT_BUF}] corrected {corr} uncorrectable {unc} "
                         f"after a {'double' if dbl else 'single'}-bit injection")
            await csr.write(tlm.REG_CORR_CNT_BASE + 4 * tlm.RAM_PKT_BUF, 0)
        poison = await csr.read(tlm.REG_INL_POISON_CNT)
        if poison != 1:
            sb.error(f"INL_POISON_CNT {poison} after one poisoned packet, 1 expected")
        await self.drain_log()
        self.records = []
        # -- flush with the output held: the egress may have read some beats of the oldest
        # packets; those leave once the output is released, whole packets first, the packet
        # they stop in ended by a null beat with TLAST and ABORTED. The records of flushed
        # STREAM_TID packets keep that status (a packet's record carries its first error).
        await self.wait_table_empty()
        self.axis.hold_output(True)
        flushed = [self.new_packet(3, rng.randrange(1000, 2000), rng) for _ in range(4)]
        for p in flushed:
            p.status = ST_STREAM_TID
        await self.send_all(flushed)
        await self.axis.wait_sent()
        await aclk_cycles(env.dut.aclk, 50)
        await csr.write(tlm.REG_INL_CTRL, INL_CTRL_EN | INL_CTRL_FLUSH)
        ctrl = await csr.read(tlm.REG_INL_CTRL)
        if not ctrl & INL_CTRL_FLUSH:
            sb.error(f"INL_CTRL 0x{ctrl:08x} right after the flush write: [1] (busy) clear")
        self.axis.hold_output(False)
        for _ in range(200):
            ctrl = await csr.read(tlm.REG_INL_CTRL)
            if not ctrl & INL_CTRL_FLUSH:
                break
        else:
            sb.error("INL_CTRL[1] (flush) never fell once the output was released")
        await aclk_cycles(env.dut.aclk, 100)
        k = 0
        while self.axis.received():
            tid, beats = await self.axis.recv_beats()
            if k >= len(flushed):
                sb.error(f"flush: more packets out than were flushed")
                break
            want = flushed[k].expected_beats()
            if tid == flushed[k].tid and beats == want:
                k += 1                           # left whole before the flush
                continue
            body, end = beats[:-1], beats[-1]
            ok = tid == flushed[k].tid and len(body) < len(want) and all(
                g == w for g, w in zip(body, want)) and end[1] == 0 and \
                end[3] == tlm.ST_ABORTED << TUSER_STATUS_LSB
            if not ok:
                sb.error(f"flush: packet {flushed[k].serial} left as {len(body)} beats then keep "
                         f"{end[1]:#x} tuser {end[3]:#x}: a prefix ended by a null beat with "
                         f"ABORTED expected")
            k += 1
            if self.axis.received():
                sb.error("flush: a packet left after the one ended by the null beat")
            break
        if not await self.wait_table_empty():
            return
        await self.drain_log()
        self.check_stream_records(flushed, "flush")
        after = [self.new_packet(15, rng.randrange(0, 300), rng) for _ in range(3)]
        for p in after:
            p.status = ST_STREAM_TID
        await self.send_all(after)
        await self.recv_check(after, "after the flush")
        await self.drain_log()
        self.records = []
