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
from hce_entropy_agent import HceEntropyAgent
from hce_mem_agent import HceMemAgent
from hce_scoreboard import HceScoreboard
from hce_timing import ACLK_PS, ECLK_PS, aclk_cycles
from hce_watchdog import HceWatchdog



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
        # through the factory, so that a test may override the scoreboard's type
        self.sb = HceScoreboard.create("scoreboard", self)
        self.watchdog = HceWatchdog("watchdog", self)
        # further checkers a test adds (objects with an errors list, e.g. the lane monitor)
        self.extra_checkers = []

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
        # Entropy words for the cores' PRNGs (masked Keccak builds only)
        # (seeded from the test's seed, not drawn from self.rng: the other agents' stimulus
        # stays what it is in builds without the option)
        self.entropy = HceEntropyAgent(dut, random.Random(self.seed * 1_000_003 + 17))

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
        if self.cfg.masked_keccak:
            self.entropy.start()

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
        # Share 1 of the sideband key (MASKED_KECCAK builds; the key is key_data_i ^ key_data1_i)
        dut.key_data1_i.value = 0
        # Life-cycle injection enable: high by default, so the injection tests run as in a
        # development life cycle (the lock tests drive it low themselves).
        dut.inj_en_i.value = 1
        # AXI4-Stream inline ports: no packet offered, output always taken (the stream agent
        # of the inline tests drives them itself).
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tkeep.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tid.value = 0
        dut.m_axis_tready.value = 1
        # Entropy port (masked Keccak tests drive it through their agent).
        dut.ent_valid_i.value = 0
        dut.ent_data_i.value = 0

    async def reset(self, domains=("a", "e"), cycles=20, on_assert=None, mem_port=True):
        """Assert the chosen resets (asynchronously, off the clock edge), hold, release.
        on_assert is called right after the assertion (jobs in flight are dropped there).
        mem_port=False keeps the memory's port out of the reset (an interconnect that is not
        reset): it goes on answering the bursts outstanding at the reset."""
        dut = self.dut
        mem = self.mem_agent.mem
        await Timer(self.rng.randrange(1, ACLK_PS), unit="ps")
        if "a" in domains:
            dut.aresetn.value = 0
        if "e" in domains:
            dut.eresetn.value = 0
        if mem_port:
            mem.set_reset(True)
        if on_assert is not None:
            on_assert()
        await aclk_cycles(dut.aclk, cycles)
        await Timer(self.rng.randrange(1, ACLK_PS), unit="ps")
        dut.aresetn.value = 1
        dut.eresetn.value = 1
        await ClockCycles(dut.aclk, 2)
        if mem_port:
            mem.set_reset(False)
        await ClockCycles(dut.aclk, 10)
        self.model.reset()

    async def mark_port_reset(self):
        """An engine-only reset is a request that the AXI port guard serves before the block's
        internal reset asserts (doc/axi.rst, Reset): the guard stops granting, lets everything
        granted reach the port and acknowledges, and the internal reset follows. The port rules
        of a manager reset (HceAxiMem.mark_manager_reset) apply from that acknowledge on."""
        dut = self.dut
        while not int(dut.rst_port_ack.value):
            await RisingEdge(dut.aclk)
        self.mem_agent.mem.mark_manager_reset()

    async def check_idle_after_reset(self):
        """Every register the map fixes reads its reset value (so every queue is disabled and
        not halted, the engine idle, interrupts masked and clear, the error log empty): the
        design started from random register contents, so this also shows that no register
        relies on its initial value."""
        errs = []
        for name, addr, mask, want in self.cfg.reset_values():
            got = await self.csr.read(addr)
            if got & mask != want:
                errs.append(f"{name} (0x{addr:03x}) reads 0x{got:08x} after reset, "
                            f"0x{want:08x} expected (mask 0x{mask:08x})")
        if int(self.dut.irq_cq_o.value) or int(self.dut.irq_err_o.value):
            errs.append(f"interrupt outputs set after reset: irq_cq_o "
                        f"{self.dut.irq_cq_o.value}, irq_err_o {self.dut.irq_err_o.value}")
        return errs

    async def check_quiescent(self):
        """End of a test, every job completed: each queue software set up has no job in
        flight, is idle, its SQ head has reached the doorbell and its CQ tail sits after the
        last record written; the engine is idle."""
        errs = []
        for q, sw in sorted(self.driver.qs.items()):
            qm = self.model.queues[q]
            st = await self.csr.qread(q, tlm.QREG_STATUS)
            if (st >> 8) & 0xFF or not st & 2:
                errs.append(f"q{q} at the end: QREG_STATUS 0x{st:08x} (jobs in flight or not "
                            f"idle)")
            head = await self.csr.qread(q, tlm.QREG_SQ_HEAD)
            if head != sw.doorbell_written_abs % qm.sq_size:
                errs.append(f"q{q} at the end: SQ_HEAD {head}, the doorbell is at "
                            f"{sw.doorbell_written_abs % qm.sq_size}")
            tail = await self.csr.qread(q, tlm.QREG_CQ_TAIL)
            if tail != qm.cq_written_abs % qm.cq_size:
                errs.append(f"q{q} at the end: CQ_TAIL {tail}, {qm.cq_written_abs % qm.cq_size} "
                            f"records written")
        st = await self.csr.read(tlm.REG_STATUS)
        if not st & 1:
            errs.append(f"engine not idle at the end (REG_STATUS 0x{st:08x})")
        return errs

    async def init_after_reset(self):
        """Unmask every interrupt and enable the engine (both reset to off)."""
        await self.csr.write(tlm.REG_INTR_MASK,
                             ((1 << self.cfg.num_queues) - 1) | (1 << tlm.INTR_ERR_BIT))
        await self.driver.enable_engine()
        await self.sessions_from_features()

    async def sessions_from_features(self):
        """The model predicts session parts (not one-shot jobs) as the context store runs them
        when FEATURE bit 7 (multi-part sessions) says the build has it, else UNSUPPORTED; and
        HMAC, KMAC, CHAIN and TREE jobs as the engine runs them when their FEATURE bit is set,
        else UNSUPPORTED. The session, MAC and chain/tree tests also check the bits they need."""
        feat = await self.csr.read(tlm.REG_FEATURE)
        self.features = feat
        if (feat >> tlm.FEAT_SESSIONS) & 1:
            self.model.sessions_supported = True
        op_bits = ((tlm.OP_HMAC, tlm.FEAT_HMAC), (tlm.OP_KMAC, tlm.FEAT_KMAC),
                   (tlm.OP_CHAIN, tlm.FEAT_CHAIN), (tlm.OP_TREE, tlm.FEAT_TREE),
                   (tlm.OP_SAMPLE, tlm.FEAT_SAMPLE))
        # SAMPLE: without the bit the queue manager does not know the operation.
        self.model.sample_built = bool((feat >> tlm.FEAT_SAMPLE) & 1)
        self.model.unsupported_ops = tuple(
            op for op in self.model.unsupported_ops
            if not any(o == op and (feat >> bit) & 1 for o, bit in op_bits))

    async def wait_all_done(self, poll=64):
        """Wait until every item handed to the driver is in its SQ and has completed."""
        waited = 0
        while self.sb.outstanding() or self.driver.pending():
            await aclk_cycles(self.dut.aclk, poll)
            waited += poll
            if waited % 50_000 < poll:
                self.logger.info("progress: %d completions, %d outstanding, %d not yet in "
                                 "their SQ", self.sb.completions, self.sb.outstanding(),
                                 self.driver.pending())

    def collect_errors(self):
        errs = list(self.sb.errors) + list(self.driver.violations) + \
            list(self.mem_agent.mem.violations) + list(self.csr.errors)
        for chk in self.extra_checkers:
            errs += list(chk.errors)
        return errs
