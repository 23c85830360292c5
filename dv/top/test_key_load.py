"""test_key_load: the key-load path at the top level, from the register map and the sideband
port (the key store's use by HMAC and KMAC jobs is the MAC tests' subject).

1. After reset KEY_STATUS and KEY_PENDING read 0 (FEATURE bit 8 names the key store; the test
   fails if it does not).
2. CSR loads: KEY_DATA words and a KEY_CTRL commit per slot; KEY_STATUS shows each slot valid
   once loaded; KEY_DATA, KEY_CTRL and KEY_ZEROIZE read 0 with OKAY; a commit and a zeroize of
   slot NUM_KEYS answer SLVERR and change nothing.
3. Sideband loads and zeroizes: each offer is taken; KEY_STATUS follows; an offer naming slot
   NUM_KEYS or 0xFF is taken and changes nothing.
4. Both sources at once: the sideband port offers back to back while software commits loads
   and zeroizes over the CSRs; both complete (round robin, neither starves) and the final
   KEY_STATUS is the one their orders give; KEY_PENDING reads 0 once both are idle.
5. SECDED of the key store: a single-bit flip (INJECT with RAM_KEY) lands in the next load's
   first word; the scrubber finds it (CORR_CNT[RAM_KEY] corrected + 1, no error-log record) and
   repairs it (later passes count nothing). A double-bit flip in a loaded slot is found by the
   scrubber: CORR_CNT uncorrectable + 1 per pass and no record while the slot holds the key
   (the find is held for a job's read); zeroizing the slot ends the word unread and gives one
   no-job error-log record with RAM id 3 and the word address; no count afterwards.
6. TREE_LIMIT (engine register 0x828, added with the key store's engine registers): reset 0,
   a byte per core read back, bytes of absent cores 0, byte-strobe writes."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_key_agent import KEY_POLICY_HMAC256, KEY_POLICY_KMAC256, HceKeyPort
from hce_timing import aclk_cycles

REG_KEY_DATA = 0x500
REG_KEY_CTRL = 0x540
REG_KEY_ZEROIZE = 0x544
REG_KEY_STATUS = 0x548
REG_KEY_PENDING = 0x54C
EREG_TREE_LIMIT = 0x828
FEAT_KEY_STORE = 8
INJ_DOUBLE = 1 << 4
INJ_ARM = 1 << 5
OKAY, SLVERR = 0, 2


@pyuvm.test()
class test_key_load(HceBaseTest):
    SEED = 5101
    MAX_CYCLES = 400_000

    async def raw_wr(self, addr, value):
        rsp = await self.env.csr.master.write(addr, int(value).to_bytes(4, "little"))
        return int(rsp.resp)

    async def raw_rd(self, addr):
        rsp = await self.env.csr.master.read(addr, 4)
        return int.from_bytes(rsp.data, "little"), int(rsp.resp)

    def check(self, cond, msg):
        if not cond:
            self.env.sb.error(f"test_key_load: {msg}")

    async def csr_load(self, slot, key, length, policy):
        for w in range(16):
            await self.env.csr.write(REG_KEY_DATA + 4 * w, (key >> (32 * w)) & 0xFFFF_FFFF)
        await self.env.csr.write(REG_KEY_CTRL, slot | length << 8 | policy << 16 | 1 << 31)

    async def status(self, want, what, tries=50):
        """Polls KEY_STATUS until it reads want (the operation crosses to the engine)."""
        v = None
        for _ in range(tries):
            v = await self.env.csr.read(REG_KEY_STATUS)
            if v == want:
                return
            await ClockCycles(self.env.dut.aclk, 10)
        self.check(False, f"{what}: KEY_STATUS 0x{v:04x}, 0x{want:04x} expected")

    async def body(self):
        env = self.env
        csr = env.csr
        rng = random.Random(self.SEED)
        nk = self.cfg.num_keys
        port = HceKeyPort(env.dut)
        feat = await csr.read(tlm.REG_FEATURE)
        if not feat >> FEAT_KEY_STORE & 1:
            self.check(False, f"FEATURE 0x{feat:08x} names no key store: the test cannot run")
            return
        # 1. reset state
        for reg in (REG_KEY_STATUS, REG_KEY_PENDING):
            v, resp = await self.raw_rd(reg)
            self.check((v, resp) == (0, OKAY), f"0x{reg:03x} after reset: 0x{v:x} resp {resp}")
        # 2. CSR loads
        valid = 0
        for s in range(nk):
            await self.csr_load(s, rng.getrandbits(512), rng.randint(0, 64),
                                KEY_POLICY_HMAC256 | KEY_POLICY_KMAC256)
            valid |= 1 << s
            await self.status(valid, f"CSR load of slot {s}")
        for reg in (REG_KEY_DATA, REG_KEY_DATA + 60, REG_KEY_CTRL, REG_KEY_ZEROIZE):
            v, resp = await self.raw_rd(reg)
            self.check((v, resp) == (0, OKAY), f"0x{reg:03x} read 0x{v:08x} resp {resp}")
        resp = await self.raw_wr(REG_KEY_CTRL, nk | 32 << 8 | 1 << 31)
        self.check(resp == SLVERR, f"commit of slot NUM_KEYS answered {resp}")
        resp = await self.raw_wr(REG_KEY_ZEROIZE, nk | 1 << 31)
        self.check(resp == SLVERR, f"zeroize of slot NUM_KEYS answered {resp}")
        await self.status(valid, "after the refused slot")
        # CSR zeroize
        await csr.write(REG_KEY_ZEROIZE, (nk - 1) | 1 << 31)
        valid &= ~(1 << (nk - 1))
        await self.status(valid, "CSR zeroize")
        # 3. sideband
        await port.offer(nk - 1, rng.getrandbits(512), 64, KEY_POLICY_HMAC256)
        valid |= 1 << (nk - 1)
        await self.status(valid, "sideband load")
        await port.offer(0, zeroize=True)
        valid &= ~1
        await self.status(valid, "sideband zeroize")
        for bad in (nk, 0xFF):
            await port.offer(bad, rng.getrandbits(512), 16, KEY_POLICY_HMAC256)
        await ClockCycles(env.dut.aclk, 100)
        await self.status(valid, "sideband offers of missing slots")
        # 4. both sources at once
        sb_ops = [(rng.randrange(nk), rng.random() < 0.3) for _ in range(24)]
        csr_ops = [(rng.randrange(nk), rng.random() < 0.3) for _ in range(12)]

        async def sideband():
            for s, z in sb_ops:
                await port.offer(s, rng.getrandbits(512), rng.randint(1, 64),
                                 KEY_POLICY_HMAC256, zeroize=z)

        async def software():
            for s, z in csr_ops:
                if z:
                    await csr.write(REG_KEY_ZEROIZE, s | 1 << 31)
                else:
                    await self.csr_load(s, rng.getrandbits(512), rng.randint(1, 64),
                                        KEY_POLICY_KMAC256)

        ts = cocotb.start_soon(sideband())
        tc = cocotb.start_soon(software())
        await ts
        await tc
        # The final state depends on the interleaving only where both sources name one slot
        # last; every other slot follows its last operation.
        last_sb = {s: z for s, z in sb_ops}
        last_csr = {s: z for s, z in csr_ops}
        await ClockCycles(env.dut.aclk, 200)
        got = await csr.read(REG_KEY_STATUS)
        for s in range(nk):
            bit = got >> s & 1
            cand = set()
            for last in (last_sb, last_csr):
                if s in last:
                    cand.add(0 if last[s] else 1)
            if not cand:
                cand = {valid >> s & 1}
            self.check(bit in cand, f"slot {s}: KEY_STATUS bit {bit}, expected one of {cand}")
        self.check(await csr.read(REG_KEY_PENDING) == 0, "KEY_PENDING not 0 when idle")
        self.record_perf(f"key loads: {port.taken} sideband offers taken, "
                         f"{len(csr_ops)} CSR operations, both sources at once INFO")
        # 5. SECDED and scrub
        await self.ecc_rows(rng, port)
        # 6. TREE_LIMIT
        await self.tree_limit(rng)

    async def tree_limit(self, rng):
        csr = self.env.csr
        nc = self.cfg.num_cores
        mask = (1 << (8 * nc)) - 1
        v, resp = await self.raw_rd(EREG_TREE_LIMIT)
        self.check((v, resp) == (0, OKAY), f"TREE_LIMIT after reset 0x{v:08x} resp {resp}")
        for value in (0xFFFF_FFFF, rng.getrandbits(32), 0):
            await csr.write(EREG_TREE_LIMIT, value)
            got = await csr.read(EREG_TREE_LIMIT)
            self.check(got == value & mask, f"TREE_LIMIT wrote 0x{value:08x}, read 0x{got:08x}")
        await csr.write(EREG_TREE_LIMIT, 0x0403_0201)
        await csr.master.write(EREG_TREE_LIMIT, bytes([0x55]))  # byte 0 only (wstrb 0001)
        got = await csr.read(EREG_TREE_LIMIT)
        self.check(got == 0x0403_0255 & mask, f"TREE_LIMIT byte write: 0x{got:08x}")
        await csr.write(EREG_TREE_LIMIT, 0)

    async def corr_cnt(self):
        v = await self.env.csr.read(tlm.REG_CORR_CNT_BASE + 4 * tlm.RAM_KEY)
        return v & 0xFFFF, v >> 16

    async def inject(self, dbl, bit_a, bit_b=0):
        csr = self.env.csr
        await csr.write(tlm.REG_INJECT_BITS, bit_a | bit_b << 8)
        await csr.write(tlm.REG_INJECT, tlm.RAM_KEY | (INJ_DOUBLE if dbl else 0) | INJ_ARM)

    async def wait_fired(self, what):
        for _ in range(100):
            v = await self.env.csr.read(tlm.REG_INJECT)
            if not v & INJ_ARM:
                return True
            await ClockCycles(self.env.dut.aclk, 10)
        self.check(False, f"{what}: injection never fired")
        return False

    async def ecc_rows(self, rng, port):
        env = self.env
        csr = env.csr
        nk = self.cfg.num_keys
        depth = nk * 8
        interval = 4
        # eclk cycles per pass at this interval, in aclk (eclk is the slower clock) with margin
        pass_aclk = 2 * interval * depth + 100
        c0, u0 = await self.corr_cnt()
        self.check((c0, u0) == (0, 0), f"CORR_CNT[RAM_KEY] {c0}/{u0} before any flip")
        # single-bit: slot 0 reloaded with the flip in word 0
        await self.inject(False, rng.randrange(72))
        await port.offer(0, rng.getrandbits(512), 64, KEY_POLICY_HMAC256)
        await self.wait_fired("single-bit")
        await csr.write(tlm.REG_SCRUB_CTRL, 1 | interval << 16)
        await aclk_cycles(env.dut.aclk, 3 * pass_aclk)
        c, u = await self.corr_cnt()
        self.check((c, u) == (1, 0), f"single-bit: CORR_CNT[RAM_KEY] {c}/{u}, 1/0 expected")
        st = await csr.read(tlm.REG_ERRLOG_STATUS)
        self.check(st & 0xFF == 0, f"single-bit: {st & 0xFF} error-log records")
        # double-bit: the last slot reloaded with two flips in word 0
        s = nk - 1
        await self.inject(True, 3, 40)
        await port.offer(s, rng.getrandbits(512), 64, KEY_POLICY_HMAC256)
        await self.wait_fired("double-bit")
        await aclk_cycles(env.dut.aclk, 2 * pass_aclk)
        # The scrubber counts the word on every pass and holds its find: no record while a
        # job may still read the slot.
        _, u0 = await self.corr_cnt()
        self.check(u0 >= 1, "double-bit: no uncorrectable event counted")
        st = await csr.read(tlm.REG_ERRLOG_STATUS)
        self.check(st & 0xFF == 0, f"double-bit: {st & 0xFF} records before the zeroize, the "
                   f"scrubber's find is held")
        # The zeroize ends the word's content unread: one no-job record (at its write of the
        # word, or at the next scrub read of the dead word).
        await csr.write(REG_KEY_ZEROIZE, s | 1 << 31)
        await aclk_cycles(env.dut.aclk, pass_aclk)
        _, u1 = await self.corr_cnt()
        st = await csr.read(tlm.REG_ERRLOG_STATUS)
        n = st & 0xFF
        self.check(n == 1, f"double-bit: {n} records after the zeroize, one expected")
        for _ in range(n):
            d0 = await csr.read(tlm.REG_ERRLOG_DATA0)
            d1 = await csr.read(tlm.REG_ERRLOG_DATA1)
            d2 = await csr.read(tlm.REG_ERRLOG_DATA2)
            await csr.write(tlm.REG_ERRLOG_POP, 1)
            rec = tlm.HceTlm.errlog_fields(d0, d1, d2)
            self.check(rec["ram"] == tlm.RAM_KEY and rec["no_job"] == 1 and
                       rec["addr"] == s * 8, f"double-bit: record {rec}")
        # zeroized: no more reports
        await aclk_cycles(env.dut.aclk, 2 * pass_aclk)
        _, u2 = await self.corr_cnt()
        self.check(u2 == u1, f"reports after the zeroize: {u1} -> {u2}")
        await csr.write(tlm.REG_SCRUB_CTRL, tlm.SCRUB_CTRL_RESET)
        await csr.write(tlm.REG_CORR_CNT_BASE + 4 * tlm.RAM_KEY, 0)
        await csr.write(tlm.REG_ERR_CAUSE, 0xFFFF_FFFF)
        await csr.write(tlm.REG_INTR_RAW, 0xFFFF_FFFF)
        self.record_perf("matrix key store (RAM 3): single-bit flip found by the scrubber "
                         "once and repaired; double-bit held by the scrubber, one no-job record "
                         "when the zeroize ends it INFO")
