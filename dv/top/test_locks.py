"""test_locks: the injection and key-load locks at the top level (RAS page, Locks; key store
page, SIDEBAND_ONLY and KEY_CSR_LOCK; register map, REG_LOCK and REG_LOCK_CNT).

1. After reset: REG_LOCK reads INJ_EN and "allowed" set (the bench drives inj_en_i high),
   INJ_LOCK and KEY_CSR_LOCK clear; REG_LOCK_CNT 0; FEATURE bit 22.
2. inj_en_i low: REG_LOCK shows INJ_EN and "allowed" clear; a double-bit RAM_KEY injection
   written then (INJECT_BITS and INJECT, both OKAY) reads back zero and never fires: the key
   loaded next gives correct HMACs, no key-store event is counted; REG_LOCK_CNT counts the two
   refused writes and ERR_CAUSE_INJ_REFUSED is set.
3. An armed injection is dropped: with inj_en_i high a double-bit RAM_KEY injection is armed
   (REG_INJECT shows the arm, read from the engine copy); inj_en_i low drops it and inj_en_i
   high again does not bring it back (REG_INJECT reads 0); the next key load and its HMAC are
   clean.
4. INJ_LOCK: a write of REG_LOCK bit 0 sets it (bit 9 "allowed" clears with inj_en_i still
   high); a write of 0 does not clear it; injection writes are refused and counted as in 2,
   SCRUB_CTRL still reads back what is written; a key load and its HMAC are clean.
5. SIDEBAND_ONLY: a sideband load with policy bit 1 into a slot; a CSR load into that slot is
   refused (KEY_STATUS keeps the slot, the HMAC uses the sideband key, REG_LOCK_CNT[31:16] and
   ERR_CAUSE_KEY_REFUSED); a CSR zeroize of it runs; a CSR load after the zeroize is still
   refused (the slot stays empty); a sideband load without the bit clears it, and a CSR load
   runs again.
6. KEY_CSR_LOCK: a write of REG_LOCK bit 1 sets it; a CSR load and a CSR zeroize are refused
   and counted, KEY_STATUS unchanged; a sideband load still runs and its HMAC is right.
7. A write of REG_LOCK_CNT clears both counts; the locks stay set until the end of the test.
Expected MACs come from the model (hashlib); the scoreboard checks every job."""

import random

import pyuvm
from cocotb.triggers import ClockCycles

import hce_tlm as tlm
from hce_mac_base_test import KEY_SETTLE, HceMacBaseTest
from hce_timing import aclk_cycles

REG_LOCK = 0x470
REG_LOCK_CNT = 0x474
LOCK_INJ = 1 << 0
LOCK_KEY_CSR = 1 << 1
LOCK_INJ_EN = 1 << 8
LOCK_ALLOWED = 1 << 9
FEAT_LOCKS = 22
ERR_CAUSE_INJ_REFUSED = 5
ERR_CAUSE_KEY_REFUSED = 6
INTR_ERR = 1 << 16
POL_SIDEBAND_ONLY = 1 << 1
INJ_ARM = 1 << 5


@pyuvm.test()
class test_locks(HceMacBaseTest):
    SEED = 4701
    MAX_CYCLES = 600_000

    def check(self, cond, msg):
        if not cond:
            self.env.sb.error(f"test_locks: {msg}")

    def hmac(self, rng, slot, q=0):
        return self.mac_item(q, tlm.OP_HMAC, "sha256", slot, rng.randbytes(rng.randrange(1, 200)),
                             name=f"hmac_slot{slot}")

    async def expect_reg(self, addr, want, what):
        got = await self.env.csr.read(addr)
        self.check(got == want, f"{what}: 0x{addr:03x} reads 0x{got:08x}, 0x{want:08x} expected")
        return got

    async def expect_cause(self, bit, what):
        """The cause bit is set; clear it and the error interrupt bit again."""
        csr = self.env.csr
        cause = await csr.read(tlm.REG_ERR_CAUSE)
        self.check((cause >> bit) & 1, f"{what}: ERR_CAUSE 0x{cause:02x}, bit {bit} clear")
        await csr.write(tlm.REG_ERR_CAUSE, 1 << bit)
        await csr.write(tlm.REG_INTR_RAW, INTR_ERR)

    async def set_inj_en(self, value):
        self.env.dut.inj_en_i.value = value
        await aclk_cycles(self.env.dut.aclk, 20)

    async def refused_injection(self, rng, what):
        """A double-bit RAM_KEY injection written while locked: OKAY, reads zero, no arm."""
        csr = self.env.csr
        await csr.write(tlm.REG_INJECT_BITS, tlm.inject_bits_word(rng.randrange(64),
                                                                  rng.randrange(64, 72)))
        await csr.write(tlm.REG_INJECT, tlm.inject_word(tlm.RAM_KEY, True, True, 0))
        await self.expect_reg(tlm.REG_INJECT, 0, f"{what}: INJECT")
        await self.expect_reg(tlm.REG_INJECT_BITS, 0, f"{what}: INJECT_BITS")

    async def clean_key(self, rng, slot, what, via="csr"):
        """A 64-byte key load into the slot (the key store's next write, where an armed
        injection would land) and HMACs with it: the model holds no flip, so a KEY_ECC or a
        wrong MAC fails the scoreboard; no key-store event is counted."""
        await self.load_key(slot, rng.randbytes(64), tlm.POL_ALL, via=via)
        await self.run_items([self.hmac(rng, slot), self.hmac(rng, slot)])
        await self.check_counters(what)

    async def main(self):
        env = self.env
        csr = env.csr
        await self.require_mac()
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=False)
        await self.clear_counters()
        s0, s1 = 0, 1
        inj_refused = 0
        key_refused = 0
        # 1. reset state
        feat = await csr.read(tlm.REG_FEATURE)
        self.check((feat >> FEAT_LOCKS) & 1, f"FEATURE 0x{feat:08x}: bit {FEAT_LOCKS} clear")
        await self.expect_reg(REG_LOCK, LOCK_INJ_EN | LOCK_ALLOWED, "after reset")
        await self.expect_reg(REG_LOCK_CNT, 0, "after reset")
        # 2. inj_en_i low
        await self.set_inj_en(0)
        await self.expect_reg(REG_LOCK, 0, "inj_en_i low")
        await self.refused_injection(rng, "inj_en_i low")
        inj_refused += 2
        await self.expect_reg(REG_LOCK_CNT, inj_refused, "after two refused writes")
        await self.expect_cause(ERR_CAUSE_INJ_REFUSED, "inj_en_i low")
        await self.clean_key(rng, s0, "key load while inj_en_i is low")
        # 3. an armed injection dropped by inj_en_i
        await self.set_inj_en(1)
        await self.expect_reg(REG_LOCK, LOCK_INJ_EN | LOCK_ALLOWED, "inj_en_i high again")
        await self.zeroize_key(s1)
        await self.inject(tlm.RAM_KEY, rng.randrange(64), rng.randrange(64, 72), dbl=True)
        got = await csr.read(tlm.REG_INJECT)
        self.check(got & INJ_ARM and (got & 0xF) == tlm.RAM_KEY,
                   f"armed RAM_KEY injection: INJECT reads 0x{got:08x}")
        await self.set_inj_en(0)
        await self.expect_reg(tlm.REG_INJECT, 0, "armed injection, inj_en_i low")
        await self.set_inj_en(1)
        await self.expect_reg(tlm.REG_INJECT, 0, "dropped injection, inj_en_i high again")
        await self.expect_reg(tlm.REG_INJECT_BITS, 0, "dropped injection, inj_en_i high again")
        await self.clean_key(rng, s1, "key load after a dropped injection")
        await self.expect_reg(REG_LOCK_CNT, inj_refused, "no refusal in 3")
        # 4. INJ_LOCK
        await csr.write(REG_LOCK, LOCK_INJ)
        await self.expect_reg(REG_LOCK, LOCK_INJ | LOCK_INJ_EN, "INJ_LOCK set")
        await csr.write(REG_LOCK, 0)
        await self.expect_reg(REG_LOCK, LOCK_INJ | LOCK_INJ_EN, "INJ_LOCK after a write of 0")
        await self.refused_injection(rng, "INJ_LOCK")
        inj_refused += 2
        await self.expect_cause(ERR_CAUSE_INJ_REFUSED, "INJ_LOCK")
        scrub = await csr.read(tlm.REG_SCRUB_CTRL)
        await csr.write(tlm.REG_SCRUB_CTRL, 0x0040_0000)
        await self.expect_reg(tlm.REG_SCRUB_CTRL, 0x0040_0000, "SCRUB_CTRL under INJ_LOCK")
        await csr.write(tlm.REG_SCRUB_CTRL, scrub)
        await self.clean_key(rng, s0, "key load under INJ_LOCK")
        await self.expect_reg(REG_LOCK_CNT, inj_refused, "after INJ_LOCK")
        # 5. SIDEBAND_ONLY
        await self.zeroize_key(s1)
        sb_key = rng.randbytes(48)
        await self.load_key(s1, sb_key, tlm.POL_HMAC_SHA256 | POL_SIDEBAND_ONLY, via="sideband")
        await self.keycsr.load(s1, rng.randbytes(64), tlm.POL_ALL)   # refused: not modelled
        key_refused += 1
        await aclk_cycles(env.dut.aclk, KEY_SETTLE)
        await self.wait_key_regs("CSR load into a SIDEBAND_ONLY slot")
        await self.run_items([self.hmac(rng, s1)])     # the model holds the sideband key
        await self.expect_reg(REG_LOCK_CNT, key_refused << 16 | inj_refused,
                              "CSR load into a SIDEBAND_ONLY slot")
        await self.expect_cause(ERR_CAUSE_KEY_REFUSED, "CSR load into a SIDEBAND_ONLY slot")
        await self.zeroize_key(s1)                       # a CSR zeroize runs
        await self.keycsr.load(s1, rng.randbytes(32), tlm.POL_ALL)   # still refused
        key_refused += 1
        await aclk_cycles(env.dut.aclk, KEY_SETTLE)
        await self.wait_key_regs("CSR load after the zeroize of a SIDEBAND_ONLY slot")
        await self.expect_reg(REG_LOCK_CNT, key_refused << 16 | inj_refused,
                              "CSR load after the zeroize of a SIDEBAND_ONLY slot")
        await self.load_key(s1, rng.randbytes(20), tlm.POL_HMAC_SHA256, via="sideband")
        await self.load_key(s1, rng.randbytes(64), tlm.POL_ALL, via="csr")
        await self.run_items([self.hmac(rng, s1)])
        await self.expect_reg(REG_LOCK_CNT, key_refused << 16 | inj_refused,
                              "CSR load after a sideband load without SIDEBAND_ONLY")
        await self.expect_cause(ERR_CAUSE_KEY_REFUSED, "second SIDEBAND_ONLY refusal")
        # 6. KEY_CSR_LOCK
        await csr.write(REG_LOCK, LOCK_KEY_CSR)
        await self.expect_reg(REG_LOCK, LOCK_INJ | LOCK_KEY_CSR | LOCK_INJ_EN, "KEY_CSR_LOCK set")
        await self.keycsr.load(s0, rng.randbytes(64), tlm.POL_ALL)   # refused
        await self.keycsr.zeroize(s1)                                 # refused
        key_refused += 2
        await aclk_cycles(env.dut.aclk, KEY_SETTLE)
        await self.wait_key_regs("CSR load and zeroize under KEY_CSR_LOCK")
        await self.check_read_back_zero("KEY_DATA under KEY_CSR_LOCK")
        await self.expect_reg(REG_LOCK_CNT, key_refused << 16 | inj_refused, "KEY_CSR_LOCK")
        await self.expect_cause(ERR_CAUSE_KEY_REFUSED, "KEY_CSR_LOCK")
        await self.run_items([self.hmac(rng, s0), self.hmac(rng, s1)])   # keys unchanged
        await self.load_key(s0, rng.randbytes(33), tlm.POL_ALL, via="sideband")
        await self.run_items([self.hmac(rng, s0)])
        # 7. counter clear; the locks stay
        await csr.write(REG_LOCK_CNT, 0)
        await self.expect_reg(REG_LOCK_CNT, 0, "after the clear")
        await self.expect_reg(REG_LOCK, LOCK_INJ | LOCK_KEY_CSR | LOCK_INJ_EN, "at the end")
        await self.check_key_regs("at the end")
        await self.check_counters("at the end")
        await ClockCycles(env.dut.aclk, 10)
