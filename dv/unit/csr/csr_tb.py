"""Testbench helpers of hce_csr (no test in this file): clock, reset, the cocotbext-axi
AxiLiteMaster on the harness, idle values of every input, and the register map as the
specification (doc/registers.rst) gives it: offset, access, implemented bits, reset value."""

import os
import random
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from csr_engine import EngineModel

CLK_PS = 2000
OKAY, SLVERR = 0, 2
RING_IDX_W = 12

CONFIGS = {
    "dc": dict(NUM_QUEUES=8, NUM_CORES=4, NUM_CONTEXTS=64, NUM_KEYS=16, AXI_DATA_W=128,
               RD_OUTSTANDING=16, RD_BUF_BYTES=4096, WR_OUTSTANDING=8, PREFETCH_PER_QUEUE=4,
               TREE_STACK_ENTRIES=64, DISPATCH_WINDOW=16),
    "sb": dict(NUM_QUEUES=2, NUM_CORES=1, NUM_CONTEXTS=4, NUM_KEYS=2, AXI_DATA_W=64,
               RD_OUTSTANDING=2, RD_BUF_BYTES=512, WR_OUTSTANDING=2, PREFETCH_PER_QUEUE=4,
               TREE_STACK_ENTRIES=64, DISPATCH_WINDOW=4),
}
# Datacenter-RoT with the recomputation option: QREG_CTRL[2], VERIFY_CTRL, VERIFY_TIMEOUT and
# the reserved words up to 0x4BC (doc/units/verify.rst, Registers).
CONFIGS["dcv"] = dict(CONFIGS["dc"], VERIFY=1)
P = CONFIGS[os.environ.get("HCE_CONFIG", "dc")]
NQ = P["NUM_QUEUES"]
VERIFY = P.get("VERIFY", 0)
NUM_RAM_IDS = 8

QREG_BASE, QREG_STRIDE = 0x100, 0x40
INTR_BITS = (1 << 16) | ((1 << NQ) - 1)
ERRLOG_DEPTH = 16
PKG = os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "pkg", "hce_pkg.sv")


def feature_value():
    """REG_FEATURE: the bits of HCE_FEATURES named in hce_pkg (FEAT_* names, the register map's
    bit positions checked against the specification's list)."""
    text = open(PKG).read()
    spec = ["SHA2", "SHA3", "CSHAKE", "HMAC", "KMAC", "CHAIN", "TREE", "SESSIONS", "KEY_STORE",
            "PAIRING", "PAR_RETRY", "SCRUB_BUS", "SCRUB_ENG", "INJ_ENG", "IRQ_COAL",
            "QUEUE_CNT"]
    pos = {m.group(1): int(m.group(2)) for m in
           re.finditer(r"FEAT_(\w+) = (\d+);", text)}
    assert [pos[n] for n in spec] == list(range(16)), f"FEAT_* positions {pos}"
    body = re.search(r"HCE_FEATURES =(.*?);", text, re.S).group(1)
    return sum(1 << pos[n] for n in re.findall(r"FEAT_(\w+)", body))


def qreg(q, off):
    return QREG_BASE + q * QREG_STRIDE + off


def cfg_values():
    return {
        0x008: P["NUM_CORES"] | P["NUM_QUEUES"] << 8 | P["NUM_CONTEXTS"] << 16 |
        P["NUM_KEYS"] << 24,
        0x00C: (P["AXI_DATA_W"] // 8) | P["RD_OUTSTANDING"] << 8 | P["WR_OUTSTANDING"] << 16 |
        P["PREFETCH_PER_QUEUE"] << 24,
        0x010: P["RD_BUF_BYTES"] | P["TREE_STACK_ENTRIES"] << 16 | P["DISPATCH_WINDOW"] << 24,
        0x014: 6 | 48 << 8,
    }


def register_map():
    """(name, offset, access, writable mask, reset value) of every local register.
    access: RO, RW, RW1C, WO (reads 0), WC (any write clears)."""
    regs = [("ID", 0x000, "RO", 0, 0x4843_4531), ("VERSION", 0x004, "RO", 0, 0x0001_0000)]
    for off, value in cfg_values().items():
        regs.append((f"CFG{(off - 8) // 4}", off, "RO", 0, value))
    regs += [("FEATURE", 0x018, "RO", 0, feature_value()),
             ("CTRL", 0x020, "RW", 0x1, 0), ("STATUS", 0x024, "RO", 0, None),
             ("INTR_RAW", 0x040, "RW1C", INTR_BITS, 0), ("INTR_MASK", 0x044, "RW", INTR_BITS, 0),
             ("INTR_STATUS", 0x048, "RO", 0, 0), ("ERR_CAUSE", 0x04C, "RW1C", 0xFF, 0),
             ("ERR_CAUSE_EN", 0x050, "RW", 0xFF, 0xFF)]
    for q in range(NQ):
        regs += [(f"Q{q}_SQ_BASE_LO", qreg(q, 0x00), "RW", 0xFFFF_FFC0, 0),
                 (f"Q{q}_SQ_BASE_HI", qreg(q, 0x04), "RW", 0xFFFF, 0),
                 (f"Q{q}_CQ_BASE_LO", qreg(q, 0x08), "RW", 0xFFFF_FFF0, 0),
                 (f"Q{q}_CQ_BASE_HI", qreg(q, 0x0C), "RW", 0xFFFF, 0),
                 (f"Q{q}_SIZE", qreg(q, 0x10), "SIZE", 0x0F0F, 0x0202),
                 (f"Q{q}_SQ_TAIL", qreg(q, 0x14), "RW", 0xFFF, 0),
                 (f"Q{q}_SQ_HEAD", qreg(q, 0x18), "RO", 0, 0),
                 (f"Q{q}_CQ_HEAD", qreg(q, 0x1C), "RW", 0xFFF, 0),
                 (f"Q{q}_CQ_TAIL", qreg(q, 0x20), "RO", 0, 0),
                 (f"Q{q}_CTRL", qreg(q, 0x24), "RW", 0xFF07 if VERIFY else 0xFF03, 0x0100),
                 (f"Q{q}_STATUS", qreg(q, 0x28), "RO", 0, 0x2),
                 (f"Q{q}_CMD", qreg(q, 0x2C), "WO", 0, 0),
                 (f"Q{q}_IRQ_COAL", qreg(q, 0x30), "RW", 0xFFFF_00FF, 0),
                 (f"Q{q}_CPL_CNT", qreg(q, 0x34), "WC", 0, 0),
                 (f"Q{q}_ERR_CNT", qreg(q, 0x38), "WC", 0, 0)]
    regs += [("ERRLOG_STATUS", 0x400, "RO", 0, 0), ("ERRLOG_DATA0", 0x404, "RO", 0, 0),
             ("ERRLOG_DATA1", 0x408, "RO", 0, 0), ("ERRLOG_DATA2", 0x40C, "RO", 0, 0),
             ("ERRLOG_POP", 0x410, "WO", 0, 0)]
    for r in range(NUM_RAM_IDS):
        regs.append((f"CORR_CNT{r}", 0x420 + 4 * r, "WC", 0, 0))
    regs += [("INJECT", 0x460, "RW", 0x037F if VERIFY else 0x033F, 0), ("INJECT_BITS", 0x464, "RW", 0xFFFF, 0),
             ("SCRUB_CTRL", 0x468, "RW", 0xFFFF_0001, 0x0100_0000)]
    # REG_LOCK: INJ_LOCK and KEY_CSR_LOCK clear, INJ_EN and allowed set (the bench drives
    # inj_en_i high); its writes set sticky locks, so the access test leaves it out.
    regs += [("LOCK", 0x470, "LOCK", 0, 0x300), ("LOCK_CNT", 0x474, "WC", 0, 0)]
    if VERIFY:
        regs += [("VERIFY_CTRL", 0x4A0, "RW", 0x301, 0), ("VERIFY_TIMEOUT", 0x4A4, "RW",
                                                          0xFF_FFFF, 0x1_0000)]
        regs += [(f"VERIFY_RSVD{a:03X}", a, "RO", 0, 0) for a in range(0x4A8, 0x4C0, 4)]
    for w in range(16):
        regs.append((f"KEY_DATA{w}", 0x500 + 4 * w, "WO", 0, 0))
    regs.append(("KEY_CTRL", 0x540, "WO", 0, 0))
    regs.append(("KEY_ZEROIZE", 0x544, "WO", 0, 0))
    return regs


def is_forwarded(addr):
    return 0x548 <= addr <= 0x588 or addr >= 0x800


def unmapped_offsets():
    mapped = {r[1] for r in register_map()}
    return [a for a in range(0, 0x800, 4) if a not in mapped and not is_forwarded(a)]


IDLE = {"s_axil_awprot": 0, "s_axil_arprot": 0, "sq_head_i": 0, "halted_i": 0,
        "inflight_i": 0, "idle_i": 0, "cq_tail_i": 0, "cq_irq_i": 0, "err_rec_valid_i": 0,
        "err_rec_i": 0, "csr_req_ready_i": 0, "csr_rsp_valid_i": 0, "csr_rsp_i": 0,
        "key_load_ready_i": 0, "rdbuf_evt_i": 0, "descbuf_evt_i": 0, "ras_evt_valid_i": 0,
        "ras_evt_i": 0, "inj_fired_i": 0, "cpl_done_valid_i": 0, "cpl_done_queue_i": 0,
        "cpl_err_valid_i": 0, "cpl_err_queue_i": 0, "rdbuf_scrub_valid_i": 0,
        "rdbuf_scrub_addr_i": 0, "descbuf_scrub_valid_i": 0, "descbuf_scrub_addr_i": 0,
        "inj_en_i": 1, "key_refused_i": 0}


class CsrTb:
    def __init__(self, dut):
        self.dut = dut
        self.axil = None
        self.engine = None

    async def start(self, master=True, engine=True):
        """engine: answer the CSR crossing with an EngineModel (tests with their own responder
        pass False)."""
        d = self.dut
        for name, value in IDLE.items():
            getattr(d, name).value = value
        d.rst_ni.value = 0
        d.port_rst_ni.value = 0
        d.rst_ack_i.value = 0
        cocotb.start_soon(Clock(d.clk_i, CLK_PS, unit="ps").start())
        if master:
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(d, "s_axil"), d.clk_i,
                                      d.port_rst_ni, reset_active_level=False)
        else:
            for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_bready",
                         "s_axil_rready", "s_axil_awaddr", "s_axil_wdata", "s_axil_wstrb",
                         "s_axil_araddr"):
                getattr(d, name).value = 0
        for _ in range(5):
            await RisingEdge(d.clk_i)
        await FallingEdge(d.clk_i)
        d.rst_ni.value = 1
        d.port_rst_ni.value = 1
        # the front end answers SLVERR until three cycles after the register reset's release
        for _ in range(4):
            await RisingEdge(d.clk_i)
        if engine:
            self.engine = EngineModel(d, random.Random(0xE61))

    async def rd(self, addr):
        r = await self.axil.read(addr, 4)
        return int.from_bytes(r.data, "little"), int(r.resp)

    async def wr(self, addr, value, strb=0xF):
        """Writes the bytes selected by strb (contiguous runs are written as one access)."""
        data = value.to_bytes(4, "little")
        if strb == 0xF:
            r = await self.axil.write(addr, data)
            return int(r.resp)
        resp = OKAY
        for b in range(4):
            if strb >> b & 1:
                r = await self.axil.write(addr + b, data[b:b + 1])
                resp = max(resp, int(r.resp))
        return resp

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk_i)

    async def settle(self):
        await ReadOnly()


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


# hce_qcfg_t, from the most significant field down.
QCFG_FIELDS = [("sq_base", 48), ("cq_base", 48), ("sq_log2", 4), ("cq_log2", 4), ("enable", 1),
               ("halt_policy", 1), ("weight", 8), ("sq_tail", 12), ("cq_head", 12), ("verify", 1)]
QCFG_W = sum(w for _, w in QCFG_FIELDS)


def qcfg(dut, q):
    word = int(dut.qcfg_o.value) >> (q * QCFG_W)
    out, pos = {}, QCFG_W
    for name, width in QCFG_FIELDS:
        pos -= width
        out[name] = field(word, pos, width)
    return out
