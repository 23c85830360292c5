"""test_axil_ereset: AXI4-Lite transactions open at an engine-only reset (eresetn alone; the
AXI4-Lite manager is not reset and not quiesced). Register map, "Accesses during an
engine-domain reset", and Integration: every transaction open at the reset completes with a
normal handshake; a response already offered stays offered; an access accepted and not yet
answered, a forwarded access whose request was sent before the reset, and every access that
arrives while the registers are in reset (and two aclk cycles after the release) answer SLVERR
with read data 0 and no effect; reset values apply from the release on. The registers enter
reset up to 24 aclk after eresetn falls (the AXI port guard's handshake), so an access open
at the eresetn edge may also complete normally before it: OKAY with the register's value.

Trials, each with eresetn asserted at a different offset (0 to 30 aclk) after the handshake of
the access under test: a forwarded read (DISP_STATUS in the engine window) and a forwarded
write (JOBS_IN, write clears), a burst of eight local ID reads, and a write of INTR_MASK. While
the reset is held, a read of ID and a write of INTR_MASK arrive: SLVERR, data 0. Every access
must complete within 400 aclk; OKAY reads return the register's value (ID) and SLVERR reads 0;
after the release every register reads its reset value (INTR_MASK included: the writes during
the reset had no effect) and accesses answer OKAY again.

Last, the B and R channels held busy (BREADY and RREADY low) across a whole reset: a write of
INTR_MASK and a read of ID are answered before the reset and wait in the B and R registers, a
second write of INTR_MASK and a read of INTR_MASK wait behind them in the port. After the release
(and 30 aclk more) the channels are opened: the first two keep OKAY (ID's value), the two held
behind them answer SLVERR (read data 0) and INTR_MASK keeps its reset value. Then a job runs end
to end."""

import random

import cocotb
import pyuvm
from cocotb.triggers import Event, First, RisingEdge, Timer

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_job_item import HceJobItem
from hce_timing import ACLK_PS, aclk_cycles

ENG_DISP_STATUS = 0x800
ENG_JOBS_IN = 0x818
TIMEOUT = 400


@pyuvm.test()
class test_axil_ereset(HceBaseTest):
    SEED = 2808
    MAX_CYCLES = 60_000

    async def _handshake(self, kind: str):
        """Wait for the next AR (kind 'ar') or AW (kind 'aw') handshake on the AXI4-Lite
        port."""
        dut = self.env.dut
        v = getattr(dut, f"s_axil_{kind}valid")
        r = getattr(dut, f"s_axil_{kind}ready")
        while True:
            await RisingEdge(dut.aclk)
            if int(v.value) and int(r.value):
                return self.env.mem_agent.mem.now()

    async def _access(self, kind, addr, value=0):
        """(resp, data) of one access, or None when it does not complete in TIMEOUT cycles."""
        m = self.env.csr.master
        done = Event()
        res = {}

        async def run():
            if kind == "r":
                rsp = await m.read(addr, 4)
                res["v"] = (int(rsp.resp), int.from_bytes(rsp.data, "little"))
            else:
                rsp = await m.write(addr, int(value).to_bytes(4, "little"))
                res["v"] = (int(rsp.resp), None)
            done.set()
        task = cocotb.start_soon(run())
        await First(done.wait(), Timer(TIMEOUT * ACLK_PS, unit="ps"))
        if not done.is_set():
            task.cancel()
            return None
        return res["v"]

    async def _ereset(self, delay, hold):
        dut = self.env.dut
        if delay:
            await aclk_cycles(dut.aclk, delay)
        await Timer(self.rng.randrange(1, ACLK_PS), unit="ps")
        dut.eresetn.value = 0
        self.reset_at = self.env.mem_agent.mem.now()
        await aclk_cycles(dut.aclk, hold)
        # accesses that arrive while the registers are held in reset
        for kind, addr, val in (("r", tlm.REG_ID, 0), ("w", tlm.REG_INTR_MASK, 0xFFFF)):
            got = await self._access(kind, addr, val)
            self._check_during(kind, addr, got)
        await aclk_cycles(dut.aclk, 5)
        await Timer(self.rng.randrange(1, ACLK_PS), unit="ps")
        dut.eresetn.value = 1

    def _hang(self, msg):
        # the AXI4-Lite manager cannot go on past a transaction that never completes: end
        # the test here with every error so far
        for e in self.env.collect_errors():
            self.logger.error(e)
        raise AssertionError(msg)

    def _check_during(self, kind, addr, got):
        sb = self.env.sb
        if got is None:
            self._hang(f"{self.trial}: {kind} 0x{addr:03x} during the reset did not complete "
                       f"in {TIMEOUT} aclk")
        elif got[0] != 2 or (kind == "r" and got[1] != 0):
            sb.error(f"{self.trial}: {kind} 0x{addr:03x} during the reset answered resp "
                     f"{got[0]} data {got[1]}; SLVERR with data 0 expected")

    def _check_open(self, what, kind, got, okay_data=None):
        sb = self.env.sb
        if got is None:
            self._hang(f"{self.trial}: {what} open at eresetn did not complete in {TIMEOUT} "
                       f"aclk")
        resp, data = got
        if resp == 2:
            if kind == "r" and data != 0:
                sb.error(f"{self.trial}: {what} answered SLVERR with data 0x{data:08x}, 0 "
                         f"expected")
            return "SLVERR"
        if resp == 0:
            if kind == "r" and okay_data is not None and data != okay_data:
                sb.error(f"{self.trial}: {what} answered OKAY with 0x{data:08x}, 0x"
                         f"{okay_data:08x} expected")
            return "OKAY"
        sb.error(f"{self.trial}: {what} answered resp {resp}")
        return f"resp{resp}"

    async def _after(self):
        env = self.env
        await aclk_cycles(env.dut.aclk, 60)
        env.model.reset()
        for e in await env.check_idle_after_reset():
            env.sb.error(f"{self.trial}: after the reset: {e}")
        got = await self._access("r", tlm.REG_ID)
        if got != (0, tlm.HCE_ID_VALUE):
            env.sb.error(f"{self.trial}: ID after the reset answered {got}")
        await env.init_after_reset()

    async def _busy_trial(self):
        """B and R registers occupied through the whole engine-only reset."""
        env = self.env
        dut = env.dut
        sb = env.sb
        m = env.csr.master
        self.trial = "busy trial (BREADY and RREADY low across the reset)"
        bch = m.write_if.b_channel
        rch = m.read_if.r_channel
        bch.pause = True
        rch.pause = True
        w1 = cocotb.start_soon(self._access("w", tlm.REG_INTR_MASK, 0x5))
        r1 = cocotb.start_soon(self._access("r", tlm.REG_ID))
        await aclk_cycles(dut.aclk, 20)
        if not int(dut.s_axil_bvalid.value) or not int(dut.s_axil_rvalid.value):
            sb.error(f"{self.trial}: B or R register not occupied before the reset")
        w2 = cocotb.start_soon(self._access("w", tlm.REG_INTR_MASK, 0x3))
        r2 = cocotb.start_soon(self._access("r", tlm.REG_INTR_MASK))
        await aclk_cycles(dut.aclk, 20)
        await Timer(self.rng.randrange(1, ACLK_PS), unit="ps")
        dut.eresetn.value = 0
        await aclk_cycles(dut.aclk, 60)
        await Timer(self.rng.randrange(1, ACLK_PS), unit="ps")
        dut.eresetn.value = 1
        await aclk_cycles(dut.aclk, 60)
        bch.pause = False
        rch.pause = False
        got = [await t for t in (w1, r1, w2, r2)]
        want = [(0, None), (0, tlm.HCE_ID_VALUE), (2, None), (2, 0)]
        names = ("INTR_MASK write answered before the reset", "ID read answered before the reset",
                 "INTR_MASK write held behind B", "INTR_MASK read held behind R")
        for name, g, w in zip(names, got, want):
            if g is None:
                self._hang(f"{self.trial}: {name} did not complete in {TIMEOUT} aclk")
            if g != w:
                sb.error(f"{self.trial}: {name}: resp/data {g}, {w} expected")
        self.logger.info("%s: %s", self.trial, got)
        await self._after()

    async def body(self):
        env = self.env
        self.rng = random.Random(self.SEED)
        env.watchdog.paused = True
        outcomes = []
        offsets = (0, 1, 2, 3, 5, 8, 12, 20, 30)
        for i, off in enumerate(offsets):
            kind = ("fwd_read", "fwd_write", "local_reads", "local_write")[i % 4]
            self.trial = f"trial {i} ({kind}, eresetn {off} aclk after the handshake)"
            hs = cocotb.start_soon(self._handshake("ar" if kind.endswith("reads") or
                                                   kind == "fwd_read" else "aw"))
            if kind == "fwd_read":
                acc = [cocotb.start_soon(self._access("r", ENG_DISP_STATUS))]
            elif kind == "fwd_write":
                acc = [cocotb.start_soon(self._access("w", ENG_JOBS_IN, 0))]
            elif kind == "local_reads":
                acc = [cocotb.start_soon(self._access("r", tlm.REG_ID)) for _ in range(8)]
            else:
                acc = [cocotb.start_soon(self._access("w", tlm.REG_INTR_MASK, 0x5))]
            await hs
            rst = cocotb.start_soon(self._ereset(off, 40))
            res = [await a for a in acc]
            await rst
            kinds = [self._check_open(f"{kind}[{k}]", "r" if "read" in kind else "w", g,
                                      tlm.HCE_ID_VALUE if kind == "local_reads" else None)
                     for k, g in enumerate(res)]
            outcomes.append(f"{kind}@{off}:{'/'.join(kinds)}")
            await self._after()
        self.logger.info("outcomes: %s", ", ".join(outcomes))
        await self._busy_trial()
        env.watchdog.paused = False
        # clean operation afterwards
        await env.driver.setup_queue(0, irq_mode=True)
        it = HceJobItem("after")
        it.queue = 0
        it.alg = "sha256"
        it.msg = self.rng.randbytes(100)
        await env.driver.submit(it)
        await self.wait_done()
