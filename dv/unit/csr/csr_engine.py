"""CSR-crossing responder that stands for the engine-domain register block (no test in this
file): it takes every request on csr_req, keeps the engine copies of the registers held on both
sides (INJECT, INJECT_BITS, SCRUB_CTRL) as the Engine front end page specifies them (implemented
bits, reset values, byte strobes), answers their reads from those copies and every other
address with read data 0 and OKAY, after a random delay. The log lists every request."""

import os

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

# Engine copies: offset -> (implemented bits, reset value); INJECT bit 6 (silent state-bank
# fault) exists in the recomputation build only (csr_tb's dcv configuration).
VERIFY = os.environ.get("HCE_CONFIG", "dc") == "dcv"
DUAL = {0x460: (0x037F if VERIFY else 0x033F, 0), 0x464: (0xFFFF, 0), 0x468: (0xFFFF_0001, 0x0100_0000)}


def req_fields(v):
    return {"addr": v >> 37 & 0x3FFF, "write": v >> 36 & 1, "wdata": v >> 4 & 0xFFFF_FFFF,
            "wstrb": v & 0xF}


class EngineModel:
    def __init__(self, dut, rng, delay=(1, 8)):
        self.dut = dut
        self.rng = rng
        self.delay = delay
        self.regs = {off: reset for off, (_, reset) in DUAL.items()}
        self.log = []
        self.task = cocotb.start_soon(self.run())

    def answer(self, req):
        word = req["addr"] & ~3
        if word in DUAL:
            mask, _ = DUAL[word]
            if req["write"]:
                sm = sum(0xFF << (8 * b) for b in range(4) if req["wstrb"] >> b & 1)
                self.regs[word] = (self.regs[word] & ~(mask & sm)) | (req["wdata"] & mask & sm)
                return 0, 0
            return self.regs[word], 0
        return 0, 0

    async def run(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk_i)
            d.csr_req_ready_i.value = 1
            await ReadOnly()
            if not (int(d.csr_req_valid_o.value) and int(d.csr_req_ready_i.value)):
                continue
            req = req_fields(int(d.csr_req_o.value))
            self.log.append(req)
            rdata, error = self.answer(req)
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
