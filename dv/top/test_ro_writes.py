"""test_ro_writes: writes of the read-only registers through the AXI4-Lite port, on an idle
engine, against the register map (doc/registers.rst, Access types and responses: "RO: Read
only. A write answers SLVERR and changes nothing"; the option pages doc/units/verify.rst and
doc/units/inline.rst for the option registers).

Every register typed RO in this build is read, written with a random value and read again:
the write must answer SLVERR and the second read must equal the first.

- CSR block: ID, VERSION, CFG0..CFG3, FEATURE, STATUS, INTR_STATUS; SQ_HEAD, CQ_TAIL and STATUS
  of every queue; ERRLOG_STATUS and ERRLOG_DATA0..2; with VERIFY the reserved words 0x4A8 to
  0x4BC; with INLINE_EN INL_STATUS, INL_FREE and INL_RING_IDX.
- Engine registers (forwarded): DISP_STATUS, LANE_BUSY, LANE_SHA256, LANE_ASSIGNED, WIN_VALID,
  WIN_RUNNING; with MASKED_KECCAK ENT_STATUS (read after every core is seeded, so its bits
  stand still); with VERIFY VFY_FAULT_LAST, and the reserved engine words 0x874 to 0x87C
  (write only: their reads answer SLVERR as unmapped offsets do).

The registers documented "writes ignored, OKAY" answer OKAY and keep their value: KEY_STATUS
and KEY_PENDING (in a build with the key store, FEATURE bit 8), CTX_VALID_LO and CTX_VALID_HI;
and ENT_STATUS in a build without MASKED_KECCAK (reads 0, ignores writes)."""

import random

import pyuvm

import hce_tlm as tlm
from hce_mac_base_test import HceMacBaseTest

SLVERR = 2
EREG = {"DISP_STATUS": 0x00, "LANE_BUSY": 0x04, "LANE_SHA256": 0x08, "LANE_ASSIGNED": 0x0C,
        "WIN_VALID": 0x10, "WIN_RUNNING": 0x14}
EREG_ENT_STATUS, EREG_VFY_FAULT_LAST = 0x40, 0x70
ENG_VFY_RESERVED = (0x74, 0x78, 0x7C)
VERIFY_RESERVED = range(0x4A8, 0x4C0, 4)


@pyuvm.test()
class test_ro_writes(HceMacBaseTest):
    SEED = 7351
    MAX_CYCLES = 200_000

    def ro_registers(self):
        """(name, offset) of every RO register of the register map in this build."""
        cfg = self.cfg
        regs = [("ID", tlm.REG_ID), ("VERSION", tlm.REG_VERSION), ("CFG0", tlm.REG_CFG0),
                ("CFG1", tlm.REG_CFG1), ("CFG2", tlm.REG_CFG2), ("CFG3", tlm.REG_CFG3),
                ("FEATURE", tlm.REG_FEATURE), ("STATUS", tlm.REG_STATUS),
                ("INTR_STATUS", tlm.REG_INTR_STATUS)]
        for q in range(cfg.num_queues):
            regs += [(f"Q{q}.SQ_HEAD", tlm.qreg(q, tlm.QREG_SQ_HEAD)),
                     (f"Q{q}.CQ_TAIL", tlm.qreg(q, tlm.QREG_CQ_TAIL)),
                     (f"Q{q}.STATUS", tlm.qreg(q, tlm.QREG_STATUS))]
        regs += [("ERRLOG_STATUS", tlm.REG_ERRLOG_STATUS), ("ERRLOG_DATA0", tlm.REG_ERRLOG_DATA0),
                 ("ERRLOG_DATA1", tlm.REG_ERRLOG_DATA1), ("ERRLOG_DATA2", tlm.REG_ERRLOG_DATA2)]
        if cfg.verify_built:
            regs += [(f"VERIFY reserved 0x{a:03X}", a) for a in VERIFY_RESERVED]
        if cfg.inline_en:
            regs += [("INL_STATUS", tlm.REG_INL_STATUS), ("INL_FREE", tlm.REG_INL_FREE),
                     ("INL_RING_IDX", tlm.REG_INL_RING_IDX)]
        regs += [(name, tlm.REG_ENG_BASE + off) for name, off in EREG.items()]
        if cfg.masked_keccak:
            regs.append(("ENT_STATUS", tlm.REG_ENG_BASE + EREG_ENT_STATUS))
        if cfg.verify_built:
            regs.append(("VFY_FAULT_LAST", tlm.REG_ENG_BASE + EREG_VFY_FAULT_LAST))
        return regs

    def ignored_registers(self, feat):
        """(name, offset) of the registers whose writes are ignored with OKAY."""
        regs = []
        if (feat >> tlm.FEAT_KEY_STORE) & 1:
            regs += [("KEY_STATUS", tlm.REG_KEY_STATUS), ("KEY_PENDING", tlm.REG_KEY_PENDING)]
        regs += [("CTX_VALID_LO", tlm.REG_CTX_VALID_LO), ("CTX_VALID_HI", tlm.REG_CTX_VALID_HI)]
        if not self.cfg.masked_keccak:
            regs.append(("ENT_STATUS", tlm.REG_ENG_BASE + EREG_ENT_STATUS))
        return regs

    async def main(self):
        env = self.env
        csr, sb = env.csr, env.sb
        rng = random.Random(self.SEED)
        feat = await csr.read(tlm.REG_FEATURE)
        if self.cfg.masked_keccak:
            await self.wait_cores_seeded()
        ro = self.ro_registers()
        ignored = self.ignored_registers(feat)
        for rnd in range(2):
            for (name, addr), want_resp in [(r, SLVERR) for r in ro] + [(r, 0) for r in ignored]:
                before = await csr.read(addr)
                if name == "ENT_STATUS" and not self.cfg.masked_keccak and before:
                    sb.error(f"ENT_STATUS reads 0x{before:08x} without MASKED_KECCAK, 0 expected")
                value = rng.getrandbits(32)
                resp = await csr.write(addr, value, expect_ok=False)
                after = await csr.read(addr)
                if resp != want_resp or after != before:
                    sb.error(f"round {rnd}: write of 0x{value:08x} to {name} (0x{addr:03x}) "
                             f"answered {resp}, {want_resp} expected; read 0x{before:08x} "
                             f"before and 0x{after:08x} after it")
            if self.cfg.verify_built:
                for off in ENG_VFY_RESERVED:
                    value = rng.getrandbits(32)
                    resp = await csr.write(tlm.REG_ENG_BASE + off, value, expect_ok=False)
                    if resp != SLVERR:
                        sb.error(f"round {rnd}: write of 0x{value:08x} to the reserved engine "
                                 f"word 0x{tlm.REG_ENG_BASE + off:03x} answered {resp}, "
                                 f"{SLVERR} (SLVERR) expected")
        self.logger.info("%d read-only and %d writes-ignored registers written twice each",
                         len(ro), len(ignored))
