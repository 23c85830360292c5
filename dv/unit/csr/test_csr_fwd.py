"""hce_csr forwarding: every access to REG_KEY_STATUS..REG_CTX_VALID_HI and to offsets at or
above ENG_REG_BASE goes out on csr_req with its address, direction, data and strobes, one at a
time, and answers with csr_rsp's data (reads) and SLVERR when error is set; the responder stalls
both channels at random. While a forwarded read waits, local writes complete; while a forwarded
write waits, local reads complete; forwarded reads and writes issued together both complete."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from csr_tb import OKAY, SLVERR, CsrTb, qreg

FWD = [0x548, 0x54C, 0x580, 0x584, 0x588, 0x800, 0x804, 0xFFC, 0x3FFC]


class Engine:
    """CSR-crossing responder: takes requests with random ready, answers after a delay."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.log = []
        self.delay = (1, 20)
        self.outstanding = 0
        cocotb.start_soon(self.run())

    async def run(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk_i)
            d.csr_req_ready_i.value = int(self.rng.random() < 0.6)
            await ReadOnly()
            if int(d.csr_req_valid_o.value) and int(d.csr_req_ready_i.value):
                v = int(d.csr_req_o.value)
                req = {"addr": v >> 37 & 0x3FFF, "write": v >> 36 & 1,
                       "wdata": v >> 4 & 0xFFFF_FFFF, "wstrb": v & 0xF}
                assert self.outstanding == 0, "second request before the response"
                self.outstanding += 1
                self.log.append(req)
                rdata = self.rng.getrandbits(32)
                error = int(self.rng.random() < 0.3)
                req["rsp"] = (rdata, error)
                await FallingEdge(d.clk_i)
                d.csr_req_ready_i.value = 0
                for _ in range(self.rng.randrange(*self.delay)):
                    await FallingEdge(d.clk_i)
                d.csr_rsp_valid_i.value = 1
                d.csr_rsp_i.value = rdata << 1 | error
                while True:
                    await ReadOnly()
                    if int(d.csr_rsp_ready_o.value):
                        break
                    await FallingEdge(d.clk_i)
                await FallingEdge(d.clk_i)
                d.csr_rsp_valid_i.value = 0
                self.outstanding -= 1


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_csr_fwd(dut):
    rng = random.Random(0xC5_0007)
    tb = CsrTb(dut)
    await tb.start(engine=False)
    eng = Engine(dut, rng)
    for _ in range(30):
        addr = rng.choice(FWD)
        if rng.random() < 0.5:
            value, resp = await tb.rd(addr)
            req = eng.log[-1]
            assert (req["addr"], req["write"]) == (addr, 0), f"forwarded read {req}"
            assert value == req["rsp"][0], "read data not the engine's"
            assert resp == (SLVERR if req["rsp"][1] else OKAY), "read response"
        else:
            data = rng.getrandbits(32)
            resp = await tb.wr(addr, data)
            req = eng.log[-1]
            assert (req["addr"], req["write"], req["wdata"], req["wstrb"]) == \
                (addr, 1, data, 0xF), f"forwarded write {req}"
            assert resp == (SLVERR if req["rsp"][1] else OKAY), "write response"
    # independence of the paths
    eng.delay = (300, 301)
    task = cocotb.start_soon(tb.rd(0x800))
    await ClockCycles(dut.clk_i, 5)
    for i in range(10):
        assert await tb.wr(qreg(0, 0x04), i) == OKAY
    assert not task.done(), "forwarded read finished too early"
    await task
    task = cocotb.start_soon(tb.wr(0x900, 5))
    await ClockCycles(dut.clk_i, 5)
    for _ in range(10):
        value, resp = await tb.rd(qreg(0, 0x04))
        assert (value, resp) == (9, OKAY), "local read during a forwarded write"
    assert not task.done(), "forwarded write finished too early"
    await task
    eng.delay = (1, 10)
    n = len(eng.log)
    both = [cocotb.start_soon(tb.rd(0x804)), cocotb.start_soon(tb.wr(0x808, 7)),
            cocotb.start_soon(tb.rd(0x548)), cocotb.start_soon(tb.wr(0x580, 1 << 31))]
    for t in both:
        await t
    assert len(eng.log) == n + 4, "forwarded accesses lost"
