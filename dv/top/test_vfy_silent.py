"""test_vfy_silent: the reliability-matrix rows of the recompute option (datacenter_rot_verify,
doc/units/verify.rst, Silent-fault injection). A silent state-bank fault (REG_INJECT[6] with the
state-bank target: a Keccak lane's round-0 output and its parity flipped together, so the lane
parity cannot see it) is armed into one core of an idle engine before a one-block SHA3-256 job:
  primary row: the verified job (queue 0, VERIFY policy) runs its primary on core 0, its copy on
    core 1; the fault armed into core 0;
  copy row:    the same with the fault armed into core 1 (the copy);
  control row: an unverified job (queue 1) on core 0 with the fault armed into core 0.
Expected (from the specification and the reference model): each verified row ends ST_FAULT
(detail 0: the first DATA word differs) with no output byte written (the destination keeps its
guard fill), one error-log record (ST_FAULT, RAM_NONE, the job's queue, SQ index and tag) and
no other; the control row ends ST_OK with the wrong digest that hce_hash_model.keccak_f_fault
computes from the same flip (and not the right one), with no error-log record: the detection
comes from the recomputation. The fault fires (INJECT.arm clears) in every row. The cores are
checked from the core-job handshakes. After the rows, random verified and unverified traffic on
queues 0 to 3 completes correctly. Per row also: VFY_FAULT_CNT of every core (engine register
0x60 + 4c: the primary's core counts each ST_FAULT once), VFY_FAULT_LAST (the last pair of
lanes), ERR_CAUSE_FAULT (REG_ERR_CAUSE bit 4) and the error interrupt (INTR_RAW bit 16) with
each ST_FAULT record and neither with the control row; causes and interrupt are cleared after
each row."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_hash_model as model
import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem
from hce_timing import aclk_cycles

ST_FAULT = 0x12
ERR_CAUSE_JOB, ERR_CAUSE_FAULT = 1 << 0, 1 << 4
INTR_ERR = 1 << 16
EREG_VFY_FAULT_CNT = 0x60
EREG_VFY_FAULT_LAST = 0x70
INJ_SILENT = 1 << 6
QCTRL_VERIFY = 1 << 2
ROLE_PRIMARY, ROLE_COPY = 1, 2
JOB_ROLE_LSB = 364   # hce_core_job_t vfy_role [365:364]
JOB_ID_LSB = 355     # hce_core_job_t job_id [358:355]
ALG = "sha3_256"


@pyuvm.test()
class test_vfy_silent(HceBaseTest):
    SEED = 9191
    MAX_CYCLES = 400_000

    async def _job_monitor(self):
        dut = self.env.dut
        et = dut.u_eng_top
        while True:
            await RisingEdge(dut.eclk)
            try:
                v = int(et.disp_cl_job_valid.value) & int(et.cl_disp_job_ready.value)
            except ValueError:
                continue
            if v:
                jw = int(et.disp_cl_job.value)
                self.takes.append((v.bit_length() - 1, (jw >> JOB_ROLE_LSB) & 3))

    async def _errlog(self):
        """Pops every error-log record; returns their fields."""
        csr = self.env.csr
        recs = []
        n = (await csr.read(tlm.REG_ERRLOG_STATUS)) & 0xFF
        for _ in range(n):
            d0 = await csr.read(tlm.REG_ERRLOG_DATA0)
            d1 = await csr.read(tlm.REG_ERRLOG_DATA1)
            d2 = await csr.read(tlm.REG_ERRLOG_DATA2)
            await csr.write(tlm.REG_ERRLOG_POP, 1)
            recs.append(tlm.HceTlm.errlog_fields(d0, d1, d2))
        return recs

    async def _row(self, name, queue, core, lane, bit, verified):
        env = self.env
        sb = env.sb
        drv = env.driver
        csr = env.csr
        await aclk_cycles(env.dut.aclk, 300)   # idle engine
        self.takes = []
        await csr.write(tlm.REG_INJECT_BITS, tlm.inject_bits_word(lane, bit))
        await csr.write(tlm.REG_INJECT, tlm.inject_word(tlm.RAM_STATE_BANK, False, True, core) |
                        INJ_SILENT)
        it = HceJobItem(name)
        it.queue = queue
        it.alg = ALG
        it.msg = self.rng.randbytes(64)
        await drv.submit(it)
        exp = it.expect
        ma = env.mem_agent
        before = ma.read(exp.dst_addr, exp.dst_len)
        flip = 1 << bit
        block = model.keccak_blocks(ALG, it.msg)
        if len(block) != 1:
            sb.error(f"{name}: the message is not one block")
        good = model.keccak_squeeze(model.keccak_f(model.keccak_absorb_block([0] * 25, block[0])),
                                    model.rate_bytes(ALG), model.digest_bytes(ALG))
        bad = model.keccak_squeeze(model.keccak_f_fault(
            model.keccak_absorb_block([0] * 25, block[0]), 0, lane, flip),
            model.rate_bytes(ALG), model.digest_bytes(ALG))
        if bad == good:
            sb.error(f"{name}: the flip does not change the digest (model)")
        if verified:
            tlm.expect_poisoned(exp, ST_FAULT, 0)
        else:
            exp.out_data = bad
            exp.silent_fault = True   # the scoreboard: the model's wrong digest, not hashlib's
        await self.wait_done()
        await aclk_cycles(env.dut.aclk, 200)
        if verified and ma.read(exp.dst_addr, exp.dst_len) != before:
            sb.error(f"{name}: output bytes written at the destination of an ST_FAULT job")
        v = await csr.read(tlm.REG_INJECT)
        if v & tlm.INJ_ARM:
            sb.error(f"{name}: the silent fault never fired (INJECT 0x{v:08x})")
            await csr.write(tlm.REG_INJECT, 0)
        prim = [c for c, r in self.takes if r == ROLE_PRIMARY]
        cpy = [c for c, r in self.takes if r == ROLE_COPY]
        plain = [c for c, r in self.takes if r == 0]
        if verified and (prim != [0] or cpy != [1]):
            sb.error(f"{name}: primary on cores {prim}, copy on {cpy} (0 and 1 expected)")
        if not verified and (plain != [0] or prim or cpy):
            sb.error(f"{name}: unverified job on cores {plain} (0 expected), roles {self.takes}")
        recs = await self._errlog()
        if verified:
            want = {"status": ST_FAULT, "ram": tlm.RAM_NONE, "queue": queue, "no_job": 0,
                    "tag": exp.record_tag, "sq_idx": exp.sq_idx, "addr": 0}
            if recs != [want]:
                sb.error(f"{name}: error log {recs}, expected one record {want}")
        elif recs:
            sb.error(f"{name}: error log {recs}, none expected")
        if verified:
            self.faults[0] += 1   # the primary runs on core 0 in both verified rows
        for c in range(env.cfg.num_cores):
            got = await csr.read(tlm.REG_ENG_BASE + EREG_VFY_FAULT_CNT + 4 * c)
            if got != self.faults[c]:
                sb.error(f"{name}: VFY_FAULT_CNT core {c} = {got}, {self.faults[c]} expected")
        last = await csr.read(tlm.REG_ENG_BASE + EREG_VFY_FAULT_LAST)
        want_last = (1 << 31) | (1 << 4) if self.faults[0] else 0  # primary 0/0, copy 1/0
        if last != want_last:
            sb.error(f"{name}: VFY_FAULT_LAST 0x{last:08x}, 0x{want_last:08x} expected")
        cause = await csr.read(tlm.REG_ERR_CAUSE)
        raw = await csr.read(tlm.REG_INTR_RAW)
        want_cause = (ERR_CAUSE_JOB | ERR_CAUSE_FAULT) if verified else 0
        if cause != want_cause or bool(raw & INTR_ERR) != verified:
            sb.error(f"{name}: ERR_CAUSE 0x{cause:02x} INTR_RAW 0x{raw:08x}, cause "
                     f"0x{want_cause:02x} and the error interrupt {'set' if verified else 'clear'}"
                     f" expected")
        await csr.write(tlm.REG_ERR_CAUSE, 0xFF)
        await csr.write(tlm.REG_INTR_RAW, INTR_ERR)
        self.matrix.append(f"{name}: fault on core {core} lane {lane} bit {bit}: status "
                           f"{'ST_FAULT' if verified else 'ST_OK, wrong digest as the model'}, "
                           f"records {len(recs)}")

    async def body(self):
        env = self.env
        if not env.cfg.verify_built:
            env.sb.error(f"test_vfy_silent needs the VERIFY build, not {env.cfg.name}")
            return
        self.rng = rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(5, 20), wr=(5, 20))
        mem.set_backpressure(0.05, 0.05, 0.05, 0.05, 0.05)
        drv = env.driver
        await self.setup_queues(range(4), sq_log2=3, cq_log2=3)
        for q in (0, 2):
            await drv.csr.qwrite(q, tlm.QREG_CTRL, 1 | QCTRL_VERIFY | (1 << 8))
        self.matrix = []
        self.takes = []
        self.faults = [0] * env.cfg.num_cores
        mon = cocotb.start_soon(self._job_monitor())
        await self._row("silent_primary", 0, 0, 3, 17, True)
        await self._row("silent_copy", 0, 1, 12, 40, True)
        await self._row("silent_control", 1, 0, 7, 5, False)
        mon.cancel()
        # Every queue afterwards: verified (0, 2) and unverified (1, 3) traffic, all correct.
        for i in range(40):
            it = HceJobItem(f"after_{i}")
            it.queue = i % 4
            it.alg = rng.choice(("sha256", "sha512", "sha3_256", "shake128"))
            it.msg = rng.randbytes(rng.randrange(300))
            if it.alg == "shake128":
                it.out_len = rng.choice((16, 100, 300))
            await drv.submit(it)
        await self.wait_done()
        for line in self.matrix:
            self.logger.info("reliability row %s", line)
            self.record_perf(f"INFO {line}")
