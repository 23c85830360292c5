"""Base of the pairing, parity-retry and reliability tests: the base test with the core-lane
occupancy monitor on (its errors fail the test, its pairing rate goes to the perf file as
INFO), and the register steps these tests share: RAS counters, injection with its fired
check, error-log drain against the expected records, error-interrupt checks, waits for a job
to run on a core and for every queue to go idle."""

from __future__ import annotations

import os

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_lane_monitor import HceLaneMonitor
from hce_timing import aclk_cycles


class HceLaneBaseTest(HceBaseTest):
    FIRE_LIMIT = 20_000   # aclk cycles for an armed injection to fire

    @property
    def long(self) -> bool:
        """make LONG=1: the long variant of a test."""
        return os.environ.get("HCE_LONG", "0") not in ("", "0")

    def build_phase(self):
        super().build_phase()
        if self.long:
            self.MAX_CYCLES = 4 * self.MAX_CYCLES
        self.lanemon = HceLaneMonitor("lane_monitor", self)
        self.ras = tlm.HceRasModel()

    async def body(self):
        env = self.env
        self.lanemon.attach(env.dut, env.cfg)
        env.extra_checkers.append(self.lanemon)
        self.lanemon.start()
        await self.main()
        self.record_perf(f"{self.lanemon.summary()} INFO")

    async def main(self):
        raise NotImplementedError

    # -- waits --------------------------------------------------------------------------------
    def done(self, item) -> bool:
        """The item's record has been popped and checked."""
        return item.expect is not None and \
            self.env.model.queues[item.queue].outstanding.get(item.sq_idx) is not item.expect

    async def wait_until(self, cond, limit, step=16) -> bool:
        waited = 0
        while not cond():
            if waited >= limit:
                return False
            await aclk_cycles(self.env.dut.aclk, step)
            waited += step
        return True

    async def wait_running(self, item, limit=30_000):
        """(core, lane) once the monitor sees the item's job taken by a core; None on time-out
        (reported)."""
        loc = None

        def running():
            nonlocal loc
            loc = self.lanemon.where(item.tag) if item.expect is not None else None
            return loc is not None
        if not await self.wait_until(running, limit, step=8):
            self.env.sb.error(f"{item}: never seen running on a core within {limit} cycles")
            return None
        return loc

    # -- RAS registers ------------------------------------------------------------------------
    async def read_counter(self, ram: int):
        w = await self.env.csr.read(tlm.REG_CORR_CNT_BASE + 4 * ram)
        return tlm.HceRasModel.counter_fields(w)

    async def clear_counters(self):
        for r in range(tlm.NUM_RAM_IDS):
            await self.env.csr.write(tlm.REG_CORR_CNT_BASE + 4 * r, 0)
            self.ras.clear_counter(r)

    async def check_counters(self, what: str):
        """Every RAS counter against the expected counts."""
        for r in range(tlm.NUM_RAM_IDS):
            got = await self.read_counter(r)
            want = (self.ras.corr[r], self.ras.uncorr[r])
            if got != want:
                self.env.sb.error(f"{what}: CORR_CNT[{r}] ({tlm.RAM_NAME[r]}) corrected/"
                                  f"uncorrectable {got}, {want} expected")

    async def inject(self, ram: int, bit_a: int, bit_b: int, dbl: bool = False, core: int = 0):
        await self.env.csr.write(tlm.REG_INJECT_BITS, tlm.inject_bits_word(bit_a, bit_b))
        await self.env.csr.write(tlm.REG_INJECT, tlm.inject_word(ram, dbl, True, core))

    async def wait_fired(self, what: str, limit: int = None) -> bool:
        """INJECT.arm clears once the target RAM reports the flip written."""
        limit = limit or self.FIRE_LIMIT
        step = 32
        for _ in range(limit // step):
            v = await self.env.csr.read(tlm.REG_INJECT)
            if not v & tlm.INJ_ARM:
                return True
            await aclk_cycles(self.env.dut.aclk, step)
        self.env.sb.error(f"{what}: the armed injection never fired within {limit} aclk cycles "
                          f"(INJECT 0x{v:08x})")
        await self.env.csr.write(tlm.REG_INJECT, 0)
        return False

    async def settle_writes(self, limit: int = 20_000):
        """Software pops a record as soon as it is in memory; its error-log record and the
        counters follow the record's BRESP. Wait until every write response has been sent,
        then 50 cycles."""
        mem = self.env.mem_agent.mem
        for _ in range(limit // 16):
            if not mem.pending_b:
                break
            await aclk_cycles(self.env.dut.aclk, 16)
        await aclk_cycles(self.env.dut.aclk, 50)

    async def drain_log(self, what: str, first: int) -> int:
        """Pop every error-log record and match each against the non-OK completions popped
        since index first of the scoreboard's list (status, queue, SQ index, tag, RAM id,
        detail); each of them needs exactly one record. Returns the new index."""
        env = self.env
        sb = env.sb
        await self.settle_writes()
        errs = list(sb.error_completions[first:])
        st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
        n = st & 0xFF
        overflow = (st >> 8) & 1
        if overflow:
            sb.error(f"{what}: error log overflow (ERRLOG_STATUS 0x{st:08x})")
        if n != len(errs):
            sb.error(f"{what}: error log holds {n} records for {len(errs)} error completions "
                     f"({[tlm.STATUS_NAME.get(c.status) for _, c in errs]})")
        for _ in range(n):
            d0 = await env.csr.read(tlm.REG_ERRLOG_DATA0)
            d1 = await env.csr.read(tlm.REG_ERRLOG_DATA1)
            d2 = await env.csr.read(tlm.REG_ERRLOG_DATA2)
            await env.csr.write(tlm.REG_ERRLOG_POP, 1)
            rec = tlm.HceTlm.errlog_fields(d0, d1, d2)
            match = None
            for k, (exp, cpl) in enumerate(errs):
                if exp.queue == rec["queue"] and exp.sq_idx == rec["sq_idx"] and \
                        cpl.status == rec["status"]:
                    match = k
                    break
            if match is None:
                sb.error(f"{what}: error-log record {rec} matches no error completion")
                continue
            exp, cpl = errs.pop(match)
            for e in env.model.errlog_mismatch(exp, cpl, rec):
                sb.error(f"{what}: error-log record of {exp.describe()}: {e}")
        for exp, cpl in errs:
            sb.error(f"{what}: no error-log record for {exp.describe()} [{cpl}]")
        if overflow:
            # Any write of ERRLOG_POP removes the head record; the overflow flag is cleared
            # once the log is empty, so this write removes no record.
            st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
            if st & 0xFF:
                sb.error(f"{what}: error log not empty after the drain (0x{st:08x})")
            await env.csr.write(tlm.REG_ERRLOG_POP, 1 << 8)
        return len(sb.error_completions)

    async def check_err_irq(self, what: str, expect_set: bool):
        """INTR_RAW bit 16 as expected; with the bit unmasked INTR_STATUS and irq_err_o follow
        it, with it masked both are 0 (the mask is restored); then the bit is cleared (RW1C)
        and irq_err_o falls."""
        env = self.env
        sb = env.sb
        bit = 1 << tlm.INTR_ERR_BIT
        await aclk_cycles(env.dut.aclk, 8)
        raw = await env.csr.read(tlm.REG_INTR_RAW)
        st = await env.csr.read(tlm.REG_INTR_STATUS)
        pin = int(env.dut.irq_err_o.value)
        if bool(raw & bit) != expect_set or bool(st & bit) != expect_set or \
                bool(pin) != expect_set:
            sb.error(f"{what}: error interrupt {'not ' if expect_set else ''}raised (INTR_RAW "
                     f"0x{raw:08x}, INTR_STATUS 0x{st:08x}, irq_err_o {pin}); "
                     f"{'set' if expect_set else 'clear'} expected")
        if not expect_set:
            return
        mask = await env.csr.read(tlm.REG_INTR_MASK)
        await env.csr.write(tlm.REG_INTR_MASK, mask & ~bit)
        await aclk_cycles(env.dut.aclk, 4)
        st = await env.csr.read(tlm.REG_INTR_STATUS)
        raw = await env.csr.read(tlm.REG_INTR_RAW)
        if st & bit or int(env.dut.irq_err_o.value) or not raw & bit:
            sb.error(f"{what}: with bit 16 masked INTR_STATUS 0x{st:08x}, irq_err_o "
                     f"{env.dut.irq_err_o.value}, INTR_RAW 0x{raw:08x} (status and output 0, raw "
                     f"kept expected)")
        await env.csr.write(tlm.REG_INTR_MASK, mask)
        await env.csr.write(tlm.REG_INTR_RAW, bit)
        await aclk_cycles(env.dut.aclk, 4)
        raw = await env.csr.read(tlm.REG_INTR_RAW)
        if raw & bit or int(env.dut.irq_err_o.value):
            sb.error(f"{what}: error interrupt still set after its RW1C clear (INTR_RAW "
                     f"0x{raw:08x}, irq_err_o {env.dut.irq_err_o.value})")

    async def wait_halted(self, q: int, what: str, limit: int = 2000) -> bool:
        for _ in range(limit // 10):
            st = await self.env.csr.qread(q, tlm.QREG_STATUS)
            if st & 1:
                return True
            await aclk_cycles(self.env.dut.aclk, 10)
        self.env.sb.error(f"{what}: q{q} has the HALT policy and an error completion, but "
                          f"QREG_STATUS.halted never set")
        return False

    async def check_held_then_restart(self, q: int, items, what: str, hold: int = 3000):
        """items were submitted to the halted queue q: none completes while it stays halted;
        after the restart all of them complete."""
        env = self.env
        env.watchdog.paused = True
        await aclk_cycles(env.dut.aclk, hold)
        env.watchdog.paused = False
        moved = [it for it in items if self.done(it)]
        if moved:
            env.sb.error(f"{what}: {len(moved)} jobs of the halted q{q} completed before the "
                         f"restart (sq_idx {[it.sq_idx for it in moved]})")
        await env.driver.restart_queue(q)
        if not await self.wait_until(lambda: all(self.done(it) for it in items), 60_000):
            env.sb.error(f"{what}: jobs of q{q} did not complete after the restart")
        st = await env.csr.qread(q, tlm.QREG_STATUS)
        if st & 1:
            env.sb.error(f"{what}: q{q} still halted after the restart (0x{st:08x})")
