"""pyuvm environment of the Abacus-HCE top level: memory agent, CSR agent, sequencer and
driver, reference model, scoreboard and watchdog, with clock, reset and end-of-test checks."""

from __future__ import annotations

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from pyuvm import ConfigDB, uvm_env, uvm_sequencer

import hce_tlm as tlm
from hce_csr_agent import HceCsrAgent
from hce_driver import HceDriver
from hce_mem_agent import HceMemAgent
from hce_scoreboard import HceScoreboard
from hce_watchdog import HceWatchdog

ACLK_PS = 2000  # 500 MHz
ECLK_PS = 2500  # 400 MHz


class HceEnv(uvm_env):

    def build_phase(self):
        self.dut = cocotb.top
        self.seed = int(ConfigDB().get(self, "", "seed"))
        self.rng = random.Random(self.seed)
        cfg_name = os.environ.get("HCE_CFG", "datacenter_rot")
        self.cfg = tlm.CONFIGS[cfg_name]
        self.model = tlm.HceTlm(self.cfg)
        self.mem_agent = HceMemAgent("mem_agent", self)
        self.csr = HceCsrAgent("csr_agent", self)
        self.seqr = uvm_sequencer("seqr", self)
        self.driver = HceDriver("driver", self)
        self.sb = HceScoreboard("scoreboard", self)
        self.watchdog = HceWatchdog("watchdog", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)

    def start_of_simulation_phase(self):
        dut = self.dut
        # cocotbext-axi logs every burst at INFO: keep its warnings only
        logging.getLogger(f"cocotb.{dut._name}").setLevel(logging.WARNING)
        self.check_config()
        region = self.rng.choice((0x0000_4000_0000, 0x0012_3400_0000, 0x7FF0_0000_0000))
        self.mem_agent.attach(dut, ACLK_PS, random.Random(self.rng.randrange(1 << 30)), region)
        self.model.err_ranges = self.mem_agent.mem.err_ranges
        self.csr.attach(dut)
        self.sb.attach(self.model, self.mem_agent)
        self.driver.attach(dut, self.csr, self.mem_agent, self.model, self.sb,
                           random.Random(self.rng.randrange(1 << 30)))
        self.watchdog.attach(dut.aclk, self.sb)

    def check_config(self):
        dut = self.dut
        nq = len(dut.irq_cq_o)
        dw = len(dut.m_axi_rdata)
        if nq != self.cfg.num_queues or dw != self.cfg.axi_data_w:
            raise AssertionError(f"HCE_CFG={self.cfg.name} but the top has {nq} queues and "
                                 f"{dw}-bit AXI data")

    # -- clocks and resets ----------------------------------------------------------------------
    def start_clocks(self):
        # eclk starts at a fractional offset so the two domains drift against each other
        Clock(self.dut.aclk, ACLK_PS, unit="ps").start()
        cocotb.start_soon(self._start_eclk())

    async def _start_eclk(self):
        await Timer(self.rng.randrange(1, ECLK_PS // 2) * 1, unit="ps")
        Clock(self.dut.eclk, ECLK_PS, unit="ps").start()

    def tie_inputs(self):
        dut = self.dut
        dut.key_valid_i.value = 0
        dut.key_slot_i.value = 0
        dut.key_data_i.value = 0
        dut.key_len_i.value = 0
        dut.key_policy_i.value = 0
        dut.key_zeroize_i.value = 0

    async def reset(self, domains=("a", "e"), cycles=20):
        """Assert the chosen resets (asynchronously, off the clock edge), hold, release."""
        dut = self.dut
        mem = self.mem_agent.mem
        await Timer(self.rng.randrange(1, ACLK_PS), unit="ps")
        if "a" in domains:
            dut.aresetn.value = 0
        if "e" in domains:
            dut.eresetn.value = 0
        mem.set_reset(True)
        await ClockCycles(dut.aclk, cycles)
        await Timer(self.rng.randrange(1, ACLK_PS), unit="ps")
        dut.aresetn.value = 1
        dut.eresetn.value = 1
        await ClockCycles(dut.aclk, 2)
        mem.set_reset(False)
        await ClockCycles(dut.aclk, 10)
        self.model.reset()

    async def check_idle_after_reset(self):
        """Every queue disabled, engine idle, identification register correct."""
        errs = []
        ident = await self.csr.read(tlm.REG_ID)
        if ident != tlm.HCE_ID_VALUE:
            errs.append(f"REG_ID 0x{ident:08x}, 0x{tlm.HCE_ID_VALUE:08x} expected")
        for q in range(self.cfg.num_queues):
            ctrl = await self.csr.qread(q, tlm.QREG_CTRL)
            if ctrl & 1:
                errs.append(f"q{q} enabled after reset (QREG_CTRL 0x{ctrl:08x})")
            st = await self.csr.qread(q, tlm.QREG_STATUS)
            if st & 1:
                errs.append(f"q{q} halted after reset (QREG_STATUS 0x{st:08x})")
        st = await self.csr.read(tlm.REG_STATUS)
        if not st & 1:
            errs.append(f"engine not idle after reset (REG_STATUS 0x{st:08x})")
        return errs

    async def init_after_reset(self):
        """Unmask every interrupt and enable the engine (both reset to off)."""
        await self.csr.write(tlm.REG_INTR_MASK,
                             ((1 << self.cfg.num_queues) - 1) | (1 << tlm.INTR_ERR_BIT))
        await self.driver.enable_engine()

    async def wait_all_done(self, poll=64):
        while self.sb.outstanding():
            await ClockCycles(self.dut.aclk, poll)

    def collect_errors(self):
        errs = list(self.sb.errors) + list(self.driver.violations) + \
            list(self.mem_agent.mem.violations) + list(self.csr.errors)
        return errs
