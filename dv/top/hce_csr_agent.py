"""AXI4-Lite CSR agent of the Abacus-HCE top-level testbench (cocotbext-axi AxiLiteMaster)."""

from __future__ import annotations

from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from pyuvm import uvm_component

import hce_tlm as tlm


class HceCsrAgent(uvm_component):
    """Register reads and writes with response checks; errors are collected for the
    scoreboard (a SLVERR on a defined register is a failure)."""

    def build_phase(self):
        self.dut = None
        self.master = None
        self.errors = []
        self.writes = 0
        self.reads = 0

    def attach(self, dut):
        self.dut = dut
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.aclk,
                                    dut.aresetn, reset_active_level=False)

    async def write(self, addr: int, value: int, expect_ok: bool = True) -> int:
        rsp = await self.master.write(addr, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        self.writes += 1
        resp = int(rsp.resp)
        if expect_ok and resp != 0:
            self.errors.append(f"CSR write 0x{addr:03x} = 0x{value:08x}: resp {resp}")
        return resp

    async def read(self, addr: int, expect_ok: bool = True) -> int:
        rsp = await self.master.read(addr, 4)
        self.reads += 1
        resp = int(rsp.resp)
        if expect_ok and resp != 0:
            self.errors.append(f"CSR read 0x{addr:03x}: resp {resp}")
        return int.from_bytes(rsp.data, "little")

    async def qwrite(self, q: int, off: int, value: int) -> int:
        return await self.write(tlm.qreg(q, off), value)

    async def qread(self, q: int, off: int) -> int:
        return await self.read(tlm.qreg(q, off))
