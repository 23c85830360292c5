"""test_vfy_session_fault: verified session parts and the compare of the two saves
(datacenter_rot_verify; doc/units/verify.rst, Sessions: "the two saved contexts are compared
word by word before the slot's valid bit is set. A mismatch gives ST_FAULT, and the slot is left
as it was before the part").

Queue 0 has the VERIFY policy; the engine is idle before each faulted part, so its primary runs
on core 0 and its copy on core 1 (checked from the core-job takes). A silent state-bank fault
(INJECT[6]) is armed into one run's core before the part; the part's message is longer than
one block, so the run permutes (compresses) and its saved context differs from the other
run's. A FIRST or update part writes no output, so only the save compare can see the fault.
  A: SHA3-256 slot 10: FIRST (clean, ST_OK), update with the fault in the copy: ST_FAULT; the
     slot keeps the FIRST part's context: the LAST part gives SHA3-256(part 1 || part 3).
  B: SHA-256 slot 11 (not valid before): FIRST with the fault in the primary: ST_FAULT, the slot
     stays invalid (REG_CTX_VALID), an update on it ends CTX_INVALID.
  C: SHA-512 slot 12: FIRST (clean), update with the fault in the primary: ST_FAULT, then the
     LAST part gives SHA-512(part 1 || part 3).
Each ST_FAULT: no destination byte written, one error-log record, one count on core 0 (the
primary's). The model's slot is set back to its state before the faulted part (the
specification's rule), so the later parts' predictions are the specification's.
Until the context store's staging buffer and save compare are built (unit page, Not built) a
faulted save is not compared: the part ends ST_OK and the slot holds whichever save came last,
which fails this test (wrong status and, later, a wrong digest)."""

import copy
import random

import pyuvm

import hce_tlm as tlm
from hce_job_item import HceJobItem
from hce_seq_qctl import drain_error_log
from hce_seq_session import wait_completed
from hce_timing import aclk_cycles
from hce_vfy_base_test import INJ_SILENT, ST_FAULT, HceVfyBaseTest
from hce_vfy_monitor import ROLE_COPY, ROLE_PRIMARY

R_A = 16   # SHA-2 bank lane of the round output a (doc/units/verify.rst, Silent-fault injection)


@pyuvm.test()
class test_vfy_session_fault(HceVfyBaseTest):
    SEED = 7777
    MAX_CYCLES = 600_000

    def _part(self, alg, slot, flags, msg, name):
        it = HceJobItem(name)
        it.queue = 0
        it.alg = alg
        it.msg = msg
        it.session_flags = flags
        it.ctx_slot = slot
        return self.mark(it, True, False)

    async def _run(self, it, fault_core=None, lane_bit=None):
        """Submit one part on the idle engine; with fault_core, arm the silent fault first and
        expect ST_FAULT with the model's slot left as before the part."""
        env = self.env
        csr = env.csr
        await aclk_cycles(env.dut.aclk, 300)
        if fault_core is not None:
            await csr.write(tlm.REG_INJECT_BITS, tlm.inject_bits_word(*lane_bit))
            await csr.write(tlm.REG_INJECT, tlm.inject_word(tlm.RAM_STATE_BANK, False, True,
                                                            fault_core) | INJ_SILENT)
            saved = copy.deepcopy(env.model.ctx.slots[it.ctx_slot])
        await env.driver.submit(it)
        if fault_core is not None:
            env.model.ctx.slots[it.ctx_slot] = saved
            tlm.expect_poisoned(it.expect, ST_FAULT, None)
        await wait_completed(env, it)
        self.note_submitted()
        if fault_core is not None:
            v = await csr.read(tlm.REG_INJECT)
            if v & tlm.INJ_ARM:
                env.sb.error(f"{it}: the silent fault never fired")
                await csr.write(tlm.REG_INJECT, 0)
            runs = {t[3]: t[1] for t in self.vmon.runs_of(it.tag)}
            if runs.get(ROLE_PRIMARY) != 0 or runs.get(ROLE_COPY) != 1:
                env.sb.error(f"{it}: primary on core {runs.get(ROLE_PRIMARY)}, copy on core "
                             f"{runs.get(ROLE_COPY)} (0 and 1 expected on the idle engine)")
            self.faults += 1
            got = await self.fault_count(0)
            if got != self.faults:
                env.sb.error(f"{it}: VFY_FAULT_CNT core 0 = {got}, {self.faults} expected")
            await csr.write(tlm.REG_ERR_CAUSE, 0xFF)
            await csr.write(tlm.REG_INTR_RAW, 1 << tlm.INTR_ERR_BIT)
        self.err_first = await drain_error_log(env, self.err_first, str(it))

    async def _valid(self, slot):
        lo = await self.env.csr.read(tlm.REG_CTX_VALID_LO)
        hi = await self.env.csr.read(tlm.REG_CTX_VALID_HI)
        return ((hi << 32 | lo) >> slot) & 1

    async def main(self):
        env = self.env
        sb = env.sb
        rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(5, 20), wr=(5, 20))
        mem.set_backpressure(0, 0, 0, 0, 0)
        env.model.sessions_supported = True
        await env.driver.setup_queue(0, sq_log2=3, cq_log2=3)
        await self.set_policy(0, True)
        self.err_first = 0
        self.faults = await self.fault_count(0)
        F, L = tlm.FLAG_FIRST, tlm.FLAG_LAST
        # A: SHA3-256, the fault in the copy's update
        await self._run(self._part("sha3_256", 10, F, rng.randbytes(200), "A_first"))
        await self._run(self._part("sha3_256", 10, 0, rng.randbytes(300), "A_update"), 1,
                        (rng.randrange(25), rng.randrange(64)))
        if not await self._valid(10):
            sb.error("A: slot 10 not valid after the faulted update (it held the FIRST part)")
        await self._run(self._part("sha3_256", 10, L, rng.randbytes(50), "A_last"))
        # B: SHA-256 FIRST on an invalid slot, the fault in the primary
        env.model.ctx.invalidate(11)
        await env.csr.write(tlm.REG_CTX_INVALIDATE, 11)
        await self._run(self._part("sha256", 11, F, rng.randbytes(150), "B_first"), 0,
                        (R_A, rng.randrange(32)))
        if await self._valid(11):
            sb.error("B: slot 11 valid after a faulted FIRST part on an invalid slot")
        await self._run(self._part("sha256", 11, 0, rng.randbytes(64), "B_update"))
        if self.items[-1].expect.status != tlm.ST_CTX_INVALID:
            sb.error(f"B: the update after the faulted FIRST part predicted "
                     f"{tlm.STATUS_NAME.get(self.items[-1].expect.status)}, CTX_INVALID "
                     f"expected (model)")
        # C: SHA-512, the fault in the primary's update
        await self._run(self._part("sha512", 12, F, rng.randbytes(256), "C_first"))
        await self._run(self._part("sha512", 12, 0, rng.randbytes(300), "C_update"), 0,
                        (R_A, rng.randrange(64)))
        await self._run(self._part("sha512", 12, L, rng.randbytes(10), "C_last"))
