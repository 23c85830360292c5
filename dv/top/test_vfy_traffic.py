"""test_vfy_traffic: verified traffic at the top level (datacenter_rot_verify). Queues 0 and 1
have the VERIFY policy (QREG_CTRL[2]), queue 2 sets the descriptor's verify flag (byte 2 bit
7) on every other job, queue 3 runs unverified. Random one-shot hashes (SHA-224/256/384/512,
SHA-512/224, SHA-512/256, SHA3-224/256/384/512, SHAKE128/256 with outputs up to 700 bytes, so
an output runs longer than a compare FIFO holds) with random source and destination offsets,
random memory latency and AXI back-pressure; phase 1 with VERIFY_CTRL DYNAMIC, phase 2 RESERVED
on core 3 (written while the engine is idle, so every phase-2 job carries that stamp).
Checks: every digest against hashlib / pycryptodome and every completion ST_OK (scoreboard);
from the core-job handshakes (disp_cl_job): every verified job starts once as PRIMARY and once
as COPY, the copy on another core and taken at least 2 eclk after its primary, no unverified
job has a role; in phase 2 every copy runs on core 3 and no primary or unverified job does.
Not covered here: sessions, TREE, CHAIN, MACs, errors and silent faults (doc/units/verify.rst,
Implementation status)."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem

QCTRL_VERIFY = 1 << 2
REG_VERIFY_CTRL = 0x4A0
ROLE_NONE, ROLE_PRIMARY, ROLE_COPY = 0, 1, 2
# hce_core_job_t bit positions (hce_pkg; the first field is the most significant): vfy_role
# [365:364], vfy_peer [363:361], retry [360], ctx_resident [359], job_id [358:355], lane [354]
JOB_ROLE_LSB = 364
JOB_ID_LSB = 355
ALGS = ("sha224", "sha256", "sha384", "sha512", "sha512_224", "sha512_256", "sha3_224",
        "sha3_256", "sha3_384", "sha3_512", "shake128", "shake256")


@pyuvm.test()
class test_vfy_traffic(HceBaseTest):
    SEED = 7070
    MAX_CYCLES = 600_000

    async def _job_monitor(self):
        """Core-job handshakes: (eclk cycle, core, role, job id)."""
        dut = self.env.dut
        et = dut.u_eng_top
        cyc = 0
        while True:
            await RisingEdge(dut.eclk)
            cyc += 1
            try:
                v = int(et.disp_cl_job_valid.value) & int(et.cl_disp_job_ready.value)
            except ValueError:
                continue
            if v:
                jw = int(et.disp_cl_job.value)
                self.takes.append((cyc, v.bit_length() - 1, (jw >> JOB_ROLE_LSB) & 3,
                                   (jw >> JOB_ID_LSB) & 0xF))

    def _items(self, rng, n, phase):
        items = []
        for i in range(n):
            it = HceJobItem(f"vfy{phase}_{i}")
            it.queue = rng.randrange(4)
            it.alg = rng.choice(ALGS)
            it.msg = rng.randbytes(rng.choice((0, 1, 55, 64, 100, 200, 513, 1500)))
            if it.alg.startswith("shake"):
                it.out_len = rng.choice((1, 32, 64, 200, 700))
            it.src_offset = rng.randrange(64)
            it.dst_offset = rng.randrange(64)
            it.vfy = it.queue in (0, 1) or (it.queue == 2 and i % 2 == 0)
            if it.queue == 2 and it.vfy:
                it.desc_overrides = {"flags_rsvd": 2}   # byte 2 bit 7: the verify flag
            items.append(it)
        return items

    def _check_phase(self, takes, n_vfy, reserved):
        sb = self.env.sb
        prim = {}
        n_prim = n_copy = 0
        for cyc, core, role, jid in takes:
            if role == ROLE_PRIMARY:
                n_prim += 1
                if jid in prim:
                    sb.error(f"job id {jid}: a second primary before its copy")
                prim[jid] = (cyc, core)
                if reserved and core == 3:
                    sb.error(f"job id {jid}: primary on the reserved core 3")
            elif role == ROLE_COPY:
                n_copy += 1
                if jid not in prim:
                    sb.error(f"job id {jid}: copy without its primary")
                    continue
                pc, pcore = prim.pop(jid)
                if core == pcore:
                    sb.error(f"job id {jid}: copy on its primary's core {core}")
                if cyc - pc < 2:
                    sb.error(f"job id {jid}: copy taken {cyc - pc} eclk after its primary")
                if reserved and core != 3:
                    sb.error(f"job id {jid}: copy on core {core}, not the reserved core 3")
            elif role == ROLE_NONE:
                if reserved and core == 3:
                    sb.error(f"job id {jid}: unverified job on the reserved core 3")
            else:
                sb.error(f"job id {jid}: role {role}")
        if prim:
            sb.error(f"primaries without a copy: job ids {sorted(prim)}")
        if n_prim != n_vfy or n_copy != n_vfy:
            sb.error(f"{n_prim} primaries and {n_copy} copies for {n_vfy} verified jobs")
        return n_prim

    async def body(self):
        env = self.env
        if not env.cfg.verify_built:
            env.sb.error(f"test_vfy_traffic needs the VERIFY build, not {env.cfg.name}")
            return
        rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(5, 60), wr=(5, 40))
        mem.set_backpressure(0.2, 0.2, 0.2, 0.2, 0.2)
        drv = env.driver
        await self.setup_queues(range(4), sq_log2=4, cq_log2=4)
        for q in (0, 1):
            await drv.csr.qwrite(q, tlm.QREG_CTRL, 1 | QCTRL_VERIFY | (1 << 8))
        self.takes = []
        mon = cocotb.start_soon(self._job_monitor())
        total = 0
        for phase, ctrl in ((1, 0), (2, 1 | (3 << 8))):
            await drv.csr.write(REG_VERIFY_CTRL, ctrl)
            items = self._items(rng, 60, phase)
            start = len(self.takes)
            for it in items:
                await drv.submit(it)
            await self.wait_done()
            n_vfy = sum(it.vfy for it in items)
            got = self._check_phase(self.takes[start:], n_vfy, reserved=(phase == 2))
            total += got
            self.logger.info("phase %d (%s): %d jobs, %d verified, %d core-job takes", phase,
                             "RESERVED core 3" if phase == 2 else "DYNAMIC", len(items), n_vfy,
                             len(self.takes) - start)
        mon.cancel()
        if env.sb.checked_digests < 120:
            env.sb.error(f"{env.sb.checked_digests} digests checked, 120 expected")
        if total == 0:
            env.sb.error("no verified job ran")
