"""test_inline_ereset: an engine-only reset with APPEND packets held in the inline unit
(doc/units/inline.rst, Reset and flush; doc/integration.rst, Resets; AXI4-Stream handshake).

Profile 3 is SHA-256 APPEND, INL_CTRL = 1. Each trial sends 2 to 5 packets of 1 to 200 hashed
bytes (distinct lengths, random null bytes) on s_axis, all taken, with m_axis_tready held low,
then holds eresetn low for 20 aclk (aresetn high throughout) and releases m_axis_tready after
it. Four trials:

- case (b), jobs not taken: the engine is disabled (CTRL[0] = 0, no job launches), so nothing
  is hashed and m_axis offers nothing at the reset;
- case (b), jobs taken: as before, then the engine is enabled and eresetn falls as soon as the
  first job reaches the engine, before any digest is known;
- case (a), jobs taken: the first packet is hashed and its first beat offered on m_axis
  (m_axis_tvalid high) before the others come; eresetn falls once the last packet's job has
  reached the engine;
- case (a), jobs not taken: the first packet offered as in (a), then the engine disabled before
  the others come.

Expected: m_axis_tvalid, once high, stays high through the reset until its transfer; after the
reset INL_CTRL and PRF_CTRL read their reset values while INL_STATUS counts the packets still
in the table (all of them in the first trial, where no job ran; elsewhere a short packet may
already sit whole in the output stage); software enables the engine, the profile and the stream again, and every held
packet leaves in arrival order: with its data beats as they came and the SHA-256 digest of
hashlib as trailing beats (status OK) if its job was not taken at the reset or its STATUS word
had come, else without digest beats with ST_ABORTED on its last data beat; one error-log
record per ABORTED packet.

Which packet's job was taken is read on the engine side (the job FIFO's head handshake and the
output FIFO's STATUS words, the probes of the lane monitor), each job known by its length: a
job in the engine whose STATUS word never left it ended ABORTED; a job whose STATUS word left
the engine at least 50 eclk before eresetn fell, a packet offered on m_axis at the reset (an
APPEND packet leaves once its digest is known) or one that never met an enabled engine before
the reset leaves with its digest; for the others (a job still between the queue
manager and the engine, a STATUS word on its way at the reset) either form is accepted. Each
"jobs taken" trial needs at least one job that ended ABORTED, each "not taken" trial digests
only. The AXI4-Stream checker stays bound on both stream ports."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_inl_packet import ref_digest
from hce_inline_base_test import INL_APPEND, PRF_CTRL_RESET, HceInlineBaseTest, prf_ctrl
from hce_lane_monitor import CMD_KIND_LSB, JOB_DESC_LSB, JOB_ID_LSB, OUT_JOB_ID_LSB, \
    OUT_KIND_LSB
from hce_timing import aclk_cycles

TID = 3
SAFE_ECLK = 50   # a STATUS word this long before eresetn has reached the inline unit


@pyuvm.test()
class test_inline_ereset(HceInlineBaseTest):
    SEED = 4501
    MAX_CYCLES = 600_000

    async def inline_body(self):
        self.rng = random.Random(self.SEED)
        self.entered, self.ended, self.jobs = {}, {}, {}
        self.ecyc, self.efall = 0, None
        cocotb.start_soon(self._engine_probe())
        cocotb.start_soon(self.m_axis_rule())
        await self._program()
        all_pkts, complete = [], True
        for case, taken in (("b", False), ("b", True), ("a", True), ("a", False)):
            pkts = await self._trial(case, taken)
            complete = complete and pkts is not None
            all_pkts += pkts or []
        if complete:
            self.check_stream_records(all_pkts, "engine-only reset")

    async def _program(self):
        await self.set_profile(TID, prf_ctrl(1, INL_APPEND, 0, tlm.ALG_CODE["sha256"]))
        await self.stream_enable(True)

    async def _trial(self, case: str, taken: bool):
        env, sb, csr = self.env, self.env.sb, self.env.csr
        dut, rng = env.dut, self.rng
        what = f"case ({case}), jobs {'taken' if taken else 'not taken'}"
        self.entered.clear()
        self.ended.clear()
        self.jobs.clear()
        self.efall = None
        n = rng.randint(2, 5)
        pkts = [self.new_packet(TID, ln, rng) for ln in rng.sample(range(1, 201), n)]
        for p in pkts:
            p.digest = ref_digest("sha256", 32, p.msg)
        never_met_engine = set()
        self.axis.hold_output(True)
        rest = pkts
        if case == "a":
            await self.axis.send(pkts[0])
            await self.axis.wait_sent()
            if not await self.wait_until(lambda: int(dut.m_axis_tvalid.value), 20_000):
                sb.error(f"{what}: the first packet's output was never offered")
                return None
            rest = pkts[1:]
        if not taken or case == "b":
            await env.driver.enable_engine(False)
            never_met_engine = {p.serial for p in rest}
        for p in rest:
            await self.axis.send(p)
        await self.axis.wait_sent()
        if case == "b" and int(dut.m_axis_tvalid.value):
            sb.error(f"{what}: m_axis offers a beat before any job ran")
        if taken:
            if case == "b":
                await env.driver.enable_engine(True)
                never_met_engine = set()
            target = (lambda: bool(self.entered)) if case == "b" else \
                (lambda: len(rest[-1].msg) in self.entered)
            if not await self.wait_until(target, 20_000):
                sb.error(f"{what}: no job reached the engine")
                return None
        held = int(dut.m_axis_tvalid.value)
        env.watchdog.paused = True
        await env.reset(("e",), cycles=20, mem_port=False)
        if case == "a" and not held:
            sb.error(f"{what}: m_axis_tvalid was low at the reset")
        # Configuration registers at their reset values, the packets kept.
        ctrl = await csr.read(tlm.REG_INL_CTRL)
        prf = await csr.read(tlm.prf_reg(TID, tlm.PRF_CTRL))
        st = await csr.read(tlm.REG_INL_STATUS)
        if ctrl != 0 or prf != PRF_CTRL_RESET:
            sb.error(f"{what}: after the reset INL_CTRL 0x{ctrl:08x}, PRF_CTRL[{TID}] "
                     f"0x{prf:08x}: reset values 0 and 0x{PRF_CTRL_RESET:08x} expected")
        # A packet whose beats have all moved to the output stage has left the table; with
        # no job run none can have.
        held_min = n if (case == "b" and not taken) else 1
        if not held_min <= (st >> 8) & 0xFF <= n or st & 2:
            sb.error(f"{what}: INL_STATUS 0x{st:08x} after the reset: {held_min} to {n} "
                     f"packets in the table expected (buffer contents are kept)")
        kinds = {p.serial: self._kind(p, never_met_engine) for p in pkts}
        if case == "a":
            kinds[pkts[0].serial] = "digest"   # offered on m_axis: its digest was known
        self.logger.info("%s: packets %s, jobs entered %s, STATUS words %s, eresetn at eclk "
                         "%s: %s", what, [len(p.msg) for p in pkts], self.entered, self.ended,
                         self.efall, kinds)
        await env.init_after_reset()
        await self._program()
        self.axis.hold_output(False)
        ok = await self.recv_forms(pkts, kinds, what)
        env.watchdog.paused = False
        await self.wait_table_empty()
        await aclk_cycles(dut.aclk, 100)
        await self.drain_log()
        if not ok:
            return None
        if taken and "aborted" not in kinds.values():
            sb.error(f"{what}: no job in the engine at the reset (case not exercised)")
        if not taken and set(kinds.values()) != {"digest"}:
            sb.error(f"{what}: a job met the engine before the reset (case not exercised)")
        return pkts

    def _kind(self, p, never_met_engine) -> str:
        ln = len(p.msg)
        if ln in self.ended and self.efall is not None and self.ended[ln] < self.efall - SAFE_ECLK:
            return "digest"
        if ln in self.entered and ln not in self.ended:
            return "aborted"
        if p.serial in never_met_engine:
            return "digest"
        return "either"

    async def _engine_probe(self):
        """Jobs entering the engine (by length) and their STATUS words leaving it (eclk)."""
        dut = self.env.dut
        et = dut.u_eng_top
        while True:
            await RisingEdge(dut.eclk)
            self.ecyc += 1
            try:
                if not int(dut.eresetn.value) and self.efall is None:
                    self.efall = self.ecyc
                if int(et.cmd_valid_i.value) and int(et.cmd_ready_o.value):
                    w = int(et.cmd_i.value)
                    if not (w >> CMD_KIND_LSB) & 1:
                        desc = tlm.HceDescriptor.unpack(
                            ((w >> JOB_DESC_LSB) & ((1 << 512) - 1)).to_bytes(64, "little"))
                        self.jobs[(w >> JOB_ID_LSB) & 0xF] = desc.src_len
                        self.entered.setdefault(desc.src_len, self.ecyc)
                if int(et.out_valid_o.value) and int(et.out_ready_i.value):
                    ow = int(et.out_o.value)
                    if (ow >> OUT_KIND_LSB) & 1:
                        ln = self.jobs.pop((ow >> OUT_JOB_ID_LSB) & 0xF, None)
                        if ln is not None:
                            self.ended.setdefault(ln, self.ecyc)
            except ValueError:
                continue
