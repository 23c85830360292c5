"""test_vfy_poison: SLVERR and DECERR on the shared source read of verified jobs
(datacenter_rot_verify). Queue 0 has the VERIFY policy; its error jobs (one 64-byte error range
in the middle of a 256..2500-byte source, as test_bus_errors places it) sit between good
verified jobs. Expected (doc/units/verify.rst, One read stream): the poisoned beat reaches both
runs, each run ends DATA_BUS (its STATUS word at its cluster's output port, seen here for the
core the job's PRIMARY and COPY takes name), the completion is DATA_BUS with the model's
detail, the good jobs beside them end ST_OK with the reference digest, and every source block
is read once."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_seq_bulk import make_item
from hce_vfy_reads import HceVfyReads

QCTRL_VERIFY = 1 << 2
ROLE_PRIMARY, ROLE_COPY = 1, 2
# hce_core_job_t: vfy_role [365:364], job_id [358:355] (as test_vfy_traffic reads them)
JOB_ROLE_LSB = 364
JOB_ID_LSB = 355
# hce_out_word_t (100 bits, the first field most significant): kind [99], job_id [98:95],
# status [23:16]
OUT_W = 100
ALGS = ("sha256", "sha512", "sha3_256", "shake256")


@pyuvm.test()
class test_vfy_poison(HceBaseTest):
    SEED = 7272
    MAX_CYCLES = 400_000

    async def _monitor(self):
        """Core-job takes (role by job id and core) and STATUS words at the cluster ports."""
        dut = self.env.dut
        et = dut.u_eng_top
        ncores = self.env.cfg.num_cores
        while True:
            await RisingEdge(dut.eclk)
            try:
                v = int(et.disp_cl_job_valid.value) & int(et.cl_disp_job_ready.value)
                ov = int(et.cl_arb_out_valid.value) & int(et.arb_cl_out_ready.value)
            except ValueError:
                continue
            if v:
                jw = int(et.disp_cl_job.value)
                role = (jw >> JOB_ROLE_LSB) & 3
                jid = (jw >> JOB_ID_LSB) & 0xF
                if role in (ROLE_PRIMARY, ROLE_COPY):
                    self.run_core[jid][role] = v.bit_length() - 1
                    self.run_sts[jid].pop(role, None)
            if ov:
                words = int(et.cl_arb_out.value)
                for c in range(ncores):
                    if not (ov >> c) & 1:
                        continue
                    w = (words >> (OUT_W * c)) & ((1 << OUT_W) - 1)
                    if not (w >> 99) & 1:
                        continue
                    jid = (w >> 95) & 0xF
                    for role, core in self.run_core[jid].items():
                        if core == c:
                            self.run_sts[jid][role] = (w >> 16) & 0xFF
                    self.ends.append((jid, dict(self.run_core[jid]), dict(self.run_sts[jid])))

    async def body(self):
        env = self.env
        if not env.cfg.verify_built:
            env.sb.error(f"test_vfy_poison needs the VERIFY build, not {env.cfg.name}")
            return
        rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(10, 40), wr=(5, 30))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        drv = env.driver
        await self.setup_queues(range(1), sq_log2=4, cq_log2=4)
        await drv.csr.qwrite(0, tlm.QREG_CTRL, 1 | QCTRL_VERIFY | (1 << 8))
        self.run_core = [dict() for _ in range(16)]
        self.run_sts = [dict() for _ in range(16)]
        self.ends = []
        mon = cocotb.start_soon(self._monitor())
        reads = HceVfyReads(env, rewrite=False, seed=0)
        items = []
        for i in range(12):
            it = make_item(rng, 0, rng.choice(ALGS), rng.randint(256, 2500))
            if i % 2 == 1:
                it.err_kind = "src"
                it.err_resp = 2 if i % 4 == 1 else 3
            items.append(it)
            await drv.submit(it)
            reads.watch(it)
        await self.wait_done()
        mon.cancel()
        reads.check(env.sb, items)
        # Each poisoned job: both runs ended DATA_BUS at their own cluster port.
        bad = [it for it in items if it.err_kind]
        seen = 0
        for jid, cores, sts in self.ends:
            if len(sts) < 2:
                continue
            vals = set(sts.values())
            if tlm.ST_DATA_BUS in vals:
                seen += 1
                if vals != {tlm.ST_DATA_BUS}:
                    env.sb.error(f"job id {jid}: runs on cores {cores} ended {sts}, both "
                                 "DATA_BUS expected")
                if cores.get(ROLE_PRIMARY) == cores.get(ROLE_COPY):
                    env.sb.error(f"job id {jid}: both runs on core {cores}")
        if seen != len(bad):
            env.sb.error(f"{seen} verified jobs with both runs DATA_BUS, {len(bad)} expected")
        self.logger.info("%d jobs, %d with a bus error on the shared read; both runs DATA_BUS "
                         "in %d", len(items), len(bad), seen)
