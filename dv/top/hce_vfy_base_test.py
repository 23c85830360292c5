"""Base of the recompute option's top-level tests (datacenter_rot_verify, doc/units/verify.rst):
the base test with the verified-job monitor on (hce_vfy_monitor; its errors fail the test),
the register steps these tests share (VERIFY_CTRL, the queue's VERIFY policy, the descriptor's
verify flag, key loads), and the destination-write count: every byte the engine writes into a
job's destination is counted, so that a copy's words written beside the primary's (the same
bytes twice) are caught; an ST_OK job's destination gets exactly its output bytes once."""

from __future__ import annotations

import random
from typing import Dict, List

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem
from hce_key_csr import HceKeyCsr
from hce_timing import aclk_cycles
from hce_vfy_monitor import HceVfyMonitor

QCTRL_VERIFY = 1 << 2
REG_VERIFY_CTRL = 0x4A0
REG_VERIFY_TIMEOUT = 0x4A4
EREG_VFY_FAULT_CNT = 0x60
EREG_VFY_FAULT_LAST = 0x70
ST_FAULT = 0x12
INJ_SILENT = 1 << 6
DESC_FLAG_VERIFY = 2     # flags_rsvd bit 1: descriptor byte 2 bit 7
ERR_CAUSE_FAULT = 1 << 4
KEY_POLL_LIMIT = 6000


class HceVfyBaseTest(HceBaseTest):

    async def body(self):
        env = self.env
        if not env.cfg.verify_built:
            env.sb.error(f"{type(self).__name__} needs the VERIFY build, not {env.cfg.name}")
            return
        self.vmon = HceVfyMonitor(env.dut, env.cfg)
        env.extra_checkers.append(self.vmon)
        self.vmon.start()
        self.vfy_tags: Dict[int, bool] = {}
        self.items: List[HceJobItem] = []
        self.dst_written: Dict[int, int] = {}
        env.mem_agent.mem.write_callbacks.append(self._count_writes)
        # drain_error_log reads the log only after the BRESP of every record written, which
        # needs the memory's B tracking from before the first write
        env.mem_agent.mem.start_b_tracking()
        self.keycsr = HceKeyCsr(env.csr, random.Random(self.SEED + 5))
        await self.main()
        self.check_written()
        self.vmon.check_end(self.vfy_tags)
        self.record_perf(f"INFO {self.vmon.summary()}")

    async def main(self):
        raise NotImplementedError

    # -- registers ------------------------------------------------------------------------------
    async def set_mode(self, reserved: bool, core: int = 0):
        await self.env.csr.write(REG_VERIFY_CTRL, (1 if reserved else 0) | ((core & 3) << 8))

    async def set_policy(self, q: int, verify: bool, halt: bool = False, weight: int = 1):
        qm = self.env.model.queues[q]
        qm.halt_policy = halt
        await self.env.csr.qwrite(q, tlm.QREG_CTRL, 1 | (2 if halt else 0) |
                                  (QCTRL_VERIFY if verify else 0) | ((weight & 0xFF) << 8))

    async def load_key(self, slot: int, key: bytes, policy: int = tlm.POL_ALL):
        """Key over the CSRs into a slot without holders; waits until KEY_STATUS shows it."""
        env = self.env
        await self.keycsr.load(slot, key, policy)
        env.model.keys.load(slot, key, policy)
        start = env.mem_agent.mem.now()
        while (await self.keycsr.status()) != env.model.keys.status_bits():
            if env.mem_agent.mem.now() - start > KEY_POLL_LIMIT:
                env.sb.error(f"key slot {slot}: KEY_STATUS never showed the load")
                return
            await aclk_cycles(env.dut.aclk, 16)

    async def fault_count(self, core: int) -> int:
        return await self.env.csr.read(tlm.REG_ENG_BASE + EREG_VFY_FAULT_CNT + 4 * core)

    # -- items ----------------------------------------------------------------------------------
    def mark(self, it: HceJobItem, by_policy: bool, flag: bool) -> HceJobItem:
        """The item's expected stamp: verified by its queue's policy or by the descriptor's
        verify flag (which is set here)."""
        if flag:
            it.desc_overrides = dict(it.desc_overrides)
            it.desc_overrides["flags_rsvd"] = DESC_FLAG_VERIFY
        it.vfy = by_policy or flag
        self.items.append(it)
        return it

    def note_submitted(self):
        for it in self.items:
            if it.expect is not None and it.tag not in self.vfy_tags:
                self.vfy_tags[it.tag] = it.vfy

    # -- destination writes ---------------------------------------------------------------------
    def _count_writes(self, awid, writes, resp, cycle):
        if resp:
            return
        for it in self.items:
            exp = it.expect
            if exp is None or not exp.dst_len:
                continue
            lo, hi = exp.dst_addr, exp.dst_addr + exp.dst_len
            for a, d in writes:
                if lo <= a < hi:
                    self.dst_written[it.tag] = self.dst_written.get(it.tag, 0) + \
                        min(len(d), hi - a)

    def check_written(self):
        """An ST_OK job's destination received exactly its output bytes once (a copy's words
        written as well would double them); an ST_FAULT job only what its record counts."""
        sb = self.env.sb
        for it in self.items:
            exp = it.expect
            if exp is None or exp.dst_len == 0:
                continue
            got = self.dst_written.get(it.tag, 0)
            if exp.status == tlm.ST_OK and exp.out_bytes is not None and \
                    got != exp.out_bytes:
                sb.error(f"{it}: {got} destination bytes written for {exp.out_bytes} output "
                         f"bytes (verified {it.vfy})")
            if exp.status == ST_FAULT and got != (exp.out_bytes or 0) and \
                    exp.out_bytes is not None:
                sb.error(f"{it}: ST_FAULT job wrote {got} destination bytes, "
                         f"{exp.out_bytes} expected")
