"""hce_csr queue-manager interface: queue registers appear on qcfg_o (48-bit bases from LO/HI,
ring sizes, enable, policy, weight, tail, CQ head); each SQ_TAIL / CQ_HEAD write pulses
sq_tail_wr_o / cq_head_wr_o for one cycle, in a cycle where qcfg_o already holds the new value;
CMD bit 0 / bit 1 pulse restart_o / abort_o once; CTRL drives eng_enable_o; SQ_HEAD, CQ_TAIL,
STATUS and the queue STATUS read the status inputs (idle = no job in flight and head = tail)."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from csr_tb import NQ, OKAY, RING_IDX_W, CsrTb, qcfg, qreg


class PulseMon:
    def __init__(self, dut):
        self.dut = dut
        self.events = []
        cocotb.start_soon(self.run())

    async def run(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk_i)
            await ReadOnly()
            for name in ("sq_tail_wr_o", "cq_head_wr_o", "restart_o", "abort_o"):
                v = int(getattr(d, name).value)
                for q in range(NQ):
                    if v >> q & 1:
                        self.events.append((name, q, qcfg(d, q)))


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_csr_qm_if(dut):
    rng = random.Random(0xC5_0008)
    tb = CsrTb(dut)
    await tb.start()
    mon = PulseMon(dut)
    for q in range(NQ):
        sq_lo, sq_hi = rng.getrandbits(32), rng.getrandbits(16)
        cq_lo, cq_hi = rng.getrandbits(32), rng.getrandbits(16)
        sq_l, cq_l = rng.randrange(2, 13), rng.randrange(2, 13)
        en, pol, w = rng.randrange(2), rng.randrange(2), rng.getrandbits(8)
        for off, value in ((0x00, sq_lo), (0x04, sq_hi), (0x08, cq_lo), (0x0C, cq_hi),
                           (0x10, sq_l | cq_l << 8), (0x24, en | pol << 1 | w << 8)):
            assert await tb.wr(qreg(q, off), value) == OKAY
        c = qcfg(dut, q)
        assert c["sq_base"] == (sq_hi << 32 | sq_lo) & ~0x3F, f"queue {q} sq_base"
        assert c["cq_base"] == (cq_hi << 32 | cq_lo) & ~0xF, f"queue {q} cq_base"
        assert (c["sq_log2"], c["cq_log2"]) == (sq_l, cq_l), f"queue {q} sizes"
        assert (c["enable"], c["halt_policy"], c["weight"]) == (en, pol, w), f"queue {q} ctrl"
        for _ in range(3):
            tail, head = rng.getrandbits(12), rng.getrandbits(12)
            for off, value, want in ((0x14, tail, ["sq_tail_wr_o"]),
                                     (0x1C, head, ["cq_head_wr_o"]),
                                     (0x2C, 0b11, ["abort_o", "restart_o"])):
                mon.events.clear()
                assert await tb.wr(qreg(q, off), value) == OKAY
                await FallingEdge(dut.clk_i)
                names = sorted((n, qq) for n, qq, _ in mon.events)
                assert names == [(n, q) for n in want], f"pulses {names} for offset {off:#x}"
                for n, _, c in mon.events:
                    if n == "sq_tail_wr_o":
                        assert c["sq_tail"] == tail, "doorbell before the tail value"
                    if n == "cq_head_wr_o":
                        assert c["cq_head"] == head, "CQ head pulse before the value"
        mon.events.clear()
        assert await tb.wr(qreg(q, 0x2C), 0b00) == OKAY
        assert await tb.wr(qreg(q, 0x2C), 0b10) == OKAY
        await FallingEdge(dut.clk_i)
        assert [(n, qq) for n, qq, _ in mon.events] == [("abort_o", q)], "CMD abort only"
    for en in (1, 0):
        assert await tb.wr(0x020, en) == OKAY
        await ReadOnly()
        assert int(dut.eng_enable_o.value) == en
        await FallingEdge(dut.clk_i)
    for _ in range(5):
        heads = [rng.getrandbits(RING_IDX_W) for _ in range(NQ)]
        tails = [rng.getrandbits(RING_IDX_W) for _ in range(NQ)]
        halted = rng.getrandbits(NQ)
        infl = [rng.choice([0, rng.getrandbits(8)]) for _ in range(NQ)]
        idle = rng.randrange(2)
        await FallingEdge(dut.clk_i)
        dut.sq_head_i.value = sum(h << (RING_IDX_W * q) for q, h in enumerate(heads))
        dut.cq_tail_i.value = sum(t << (RING_IDX_W * q) for q, t in enumerate(tails))
        dut.halted_i.value = halted
        dut.inflight_i.value = sum(n << (8 * q) for q, n in enumerate(infl))
        dut.idle_i.value = idle
        value, _ = await tb.rd(0x024)
        assert value == idle, "STATUS idle"
        for q in range(NQ):
            if rng.random() < 0.5:
                c = qcfg(dut, q)
                heads[q] = c["sq_tail"] & ((1 << c["sq_log2"]) - 1)
                await FallingEdge(dut.clk_i)
                dut.sq_head_i.value = sum(h << (RING_IDX_W * i) for i, h in enumerate(heads))
            value, _ = await tb.rd(qreg(q, 0x18))
            assert value == heads[q], f"queue {q} SQ_HEAD"
            value, _ = await tb.rd(qreg(q, 0x20))
            assert value == tails[q], f"queue {q} CQ_TAIL"
            value, _ = await tb.rd(qreg(q, 0x28))
            c = qcfg(dut, q)
            q_idle = int(infl[q] == 0 and (c["sq_tail"] & ((1 << c["sq_log2"]) - 1)) == heads[q])
            want = (halted >> q & 1) | q_idle << 1 | infl[q] << 8
            assert value == want, f"queue {q} STATUS {value:#x}, expected {want:#x}"
