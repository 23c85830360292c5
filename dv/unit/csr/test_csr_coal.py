"""hce_csr CQ interrupt coalescing and per-queue counters: with IRQ_COAL threshold N >= 2 the
queue's INTR_RAW bit is set by the N-th interrupt-requesting completion, or T cycles after the
first one (T > 0) if fewer arrive, and not again for the same completions; a write of IRQ_COAL
drops the pending count; threshold 0 or 1 passes every completion; the other queues are not
affected. CPL_CNT and ERR_CNT count the completion writer's record and error pulses per queue
and clear on a write."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from csr_tb import NQ, OKAY, CsrTb, qreg


class IrqWatch:
    """Cycle counter and the cycle in which each irq_cq_o bit rose last."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.rose = {}
        self.prev = 0
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            v = int(self.dut.irq_cq_o.value)
            for q in range(NQ):
                if v >> q & 1 and not self.prev >> q & 1:
                    self.rose[q] = self.cycle
            self.prev = v


async def cq_pulse(dut, q, watch):
    await FallingEdge(dut.clk_i)
    dut.cq_irq_i.value = 1 << q
    at = watch.cycle
    await FallingEdge(dut.clk_i)
    dut.cq_irq_i.value = 0
    return at


async def wait_cycles(dut, n):
    for _ in range(n):
        await FallingEdge(dut.clk_i)


async def line(dut, q):
    await ReadOnly()
    return int(dut.irq_cq_o.value) >> q & 1


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_csr_coal(dut):
    rng = random.Random(0xC5_000C)
    tb = CsrTb(dut)
    await tb.start()
    watch = IrqWatch(dut)
    q = NQ - 1
    assert await tb.wr(0x044, (1 << NQ) - 1) == OKAY
    # no coalescing: the reference delay from a pulse to the line
    at = await cq_pulse(dut, q, watch)
    await wait_cycles(dut, 4)
    base = watch.rose[q] - at
    assert await tb.wr(0x040, 1 << q) == OKAY
    # count threshold 3, no timer
    assert await tb.wr(qreg(q, 0x30), 3) == OKAY
    for _ in range(2):
        await cq_pulse(dut, q, watch)
        await wait_cycles(dut, 5)
        assert not await line(dut, q), "interrupt before the threshold"
    at = await cq_pulse(dut, q, watch)
    await wait_cycles(dut, 4)
    assert watch.rose.get(q) is not None and watch.rose[q] - at == base, \
        "interrupt not at the third completion"
    assert await tb.wr(0x040, 1 << q) == OKAY
    # a write of IRQ_COAL drops the pending count
    await cq_pulse(dut, q, watch)
    await cq_pulse(dut, q, watch)
    assert await tb.wr(qreg(q, 0x30), 3) == OKAY
    await cq_pulse(dut, q, watch)
    await wait_cycles(dut, 5)
    assert not await line(dut, q), "pending count kept across an IRQ_COAL write"
    # timer: threshold 4, T cycles after the first pending completion
    for t in (1, 7, 40):
        assert await tb.wr(qreg(q, 0x30), 4 | t << 16) == OKAY
        await wait_cycles(dut, 2)
        at = await cq_pulse(dut, q, watch)
        if t > 3:
            await cq_pulse(dut, q, watch)
        await wait_cycles(dut, t + 4)
        assert watch.rose[q] - at == base + t, \
            f"timer {t}: interrupt {watch.rose[q] - at} cycles after the pulse, " \
            f"expected {base + t}"
        assert await tb.wr(0x040, 1 << q) == OKAY
        await wait_cycles(dut, t + 4)
        assert not await line(dut, q), "second interrupt for the same completions"
    # count reached first: the timer stops
    assert await tb.wr(qreg(q, 0x30), 2 | 30 << 16) == OKAY
    await cq_pulse(dut, q, watch)
    at = await cq_pulse(dut, q, watch)
    await wait_cycles(dut, 4)
    assert watch.rose[q] - at == base, "count threshold with a timer"
    assert await tb.wr(0x040, 1 << q) == OKAY
    await wait_cycles(dut, 40)
    assert not await line(dut, q), "timer raised after the count threshold"
    # other queues still raise at every completion
    if NQ > 1:
        at = await cq_pulse(dut, 0, watch)
        await wait_cycles(dut, 4)
        assert watch.rose[0] - at == base, "queue 0 affected by queue q's coalescing"
    # counters
    cpl = [0] * NQ
    err = [0] * NQ
    for _ in range(200):
        await FallingEdge(dut.clk_i)
        d = rng.random() < 0.5
        e = rng.random() < 0.3
        qd = rng.randrange(NQ)
        qe = rng.randrange(NQ)
        dut.cpl_done_valid_i.value = int(d)
        dut.cpl_done_queue_i.value = qd
        dut.cpl_err_valid_i.value = int(e)
        dut.cpl_err_queue_i.value = qe
        cpl[qd] += d
        err[qe] += e
    await FallingEdge(dut.clk_i)
    dut.cpl_done_valid_i.value = 0
    dut.cpl_err_valid_i.value = 0
    for qq in range(NQ):
        value, _ = await tb.rd(qreg(qq, 0x34))
        assert value == cpl[qq], f"CPL_CNT[{qq}] {value}, expected {cpl[qq]}"
        value, _ = await tb.rd(qreg(qq, 0x38))
        assert value == err[qq], f"ERR_CNT[{qq}] {value}, expected {err[qq]}"
        assert await tb.wr(qreg(qq, 0x34), 0) == OKAY
        assert await tb.wr(qreg(qq, 0x38), 0) == OKAY
        assert (await tb.rd(qreg(qq, 0x34)))[0] == 0, "CPL_CNT not cleared"
        assert (await tb.rd(qreg(qq, 0x38)))[0] == 0, "ERR_CNT not cleared"
