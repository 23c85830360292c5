"""Base of the HMAC, KMAC and key-store tests: the lane base test (core-lane occupancy monitor
on) with the sideband key agent and the CSR key helpers, key loads and zeroizes that wait until
the key store shows them (KEY_STATUS, KEY_PENDING) and then update the model's key store, the
key-register checks against the model, and a builder for HMAC and KMAC job items.

The model predicts every HMAC and KMAC job as the specification runs it; a build whose FEATURE
register lacks the key store, HMAC or KMAC bit fails the test (the test goes on, so that every
job's status is still reported)."""

from __future__ import annotations

import random
from typing import Optional

from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_job_item import HceJobItem
from hce_sideband_agent import HceSidebandAgent
from hce_key_csr import HceKeyCsr
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed
from hce_timing import aclk_cycles

KEY_SETTLE = 300      # aclk cycles for a load or zeroize of a slot without holders to land
KEY_POLL_LIMIT = 6000  # aclk cycles to wait for KEY_STATUS / KEY_PENDING to show an operation
MAC_OPS = (tlm.OP_HMAC, tlm.OP_KMAC)
SHA2 = ("sha224", "sha256", "sha384", "sha512", "sha512_224", "sha512_256")
KMAC_ALGS = ("cshake128", "cshake256")


class HceMacBaseTest(HceLaneBaseTest):

    def build_phase(self):
        super().build_phase()
        self.key_agent = HceSidebandAgent("sideband_agent", self)

    async def body(self):
        env = self.env
        self.keycsr = HceKeyCsr(env.csr, random.Random(self.SEED + 1))
        self.key_agent.attach(env.dut, random.Random(self.SEED + 2), env.mem_agent.mem.now)
        env.extra_checkers.append(self.key_agent)
        await super().body()

    @property
    def keys(self) -> tlm.HceKeyStore:
        return self.env.model.keys

    # -- build features -----------------------------------------------------------------------
    async def require_mac(self, sessions: bool = False) -> None:
        env = self.env
        model = env.model
        model.unsupported_ops = tuple(op for op in model.unsupported_ops if op not in MAC_OPS)
        feat = await env.csr.read(tlm.REG_FEATURE)
        need = [(tlm.FEAT_KEY_STORE, "key store"), (tlm.FEAT_HMAC, "HMAC"),
                (tlm.FEAT_KMAC, "KMAC")]
        if sessions:
            need.append((tlm.FEAT_SESSIONS, "multi-part sessions"))
            model.sessions_supported = True
        for bit, name in need:
            if not (feat >> bit) & 1:
                env.sb.error(f"FEATURE 0x{feat:08x}: bit {bit} ({name}) clear: the build does "
                             f"not run it")

    # -- key loads ------------------------------------------------------------------------------
    async def load_key(self, slot: int, key: bytes, policy: int = tlm.POL_ALL,
                       via: str = "csr", wait: bool = True) -> None:
        """Load a key over the CSRs or the sideband port and, with wait, until the store has
        it (KEY_STATUS); then the model's slot holds it. The slot must have no holder. An empty
        key goes over the CSRs (the sideband port carries keys of 1..64 bytes)."""
        was_valid = self.keys.slots[slot].valid
        if via == "sideband" and not key:
            via = "csr"   # the sideband port carries keys of 1..64 bytes
        if via == "csr":
            await self.keycsr.load(slot, key, policy)
        else:
            op = self.key_agent.load(slot, key, policy | tlm.POL_SIDEBAND)
            await op.done.wait()
            if not op.taken:
                return
            policy |= tlm.POL_SIDEBAND
        if not wait:
            return
        if was_valid:
            await aclk_cycles(self.env.dut.aclk, KEY_SETTLE)
        self.keys.load(slot, key, policy)
        await self.wait_key_regs(f"load of key slot {slot} ({via})")

    async def zeroize_key(self, slot: int, via: str = "csr", wait: bool = True) -> None:
        if via == "csr":
            await self.keycsr.zeroize(slot)
        else:
            op = self.key_agent.zeroize(slot)
            await op.done.wait()
            if not op.taken:
                return
        if not wait:
            return
        was_valid = self.keys.slots[slot].valid
        self.keys.zeroize(slot)
        if not was_valid:
            await aclk_cycles(self.env.dut.aclk, KEY_SETTLE)
        await self.wait_key_regs(f"zeroize of key slot {slot} ({via})")

    async def wait_key_regs(self, where: str, limit: int = KEY_POLL_LIMIT) -> bool:
        """Poll KEY_STATUS and KEY_PENDING until they equal the model's bits; an error after
        limit aclk cycles."""
        start = self.env.mem_agent.mem.now()
        while True:
            st = await self.keycsr.status()
            pend = await self.keycsr.pending()
            if st == self.keys.status_bits() and pend == self.keys.pending_bits():
                return True
            if self.env.mem_agent.mem.now() - start > limit:
                self.env.sb.error(f"{where}: KEY_STATUS 0x{st:04x} KEY_PENDING 0x{pend:04x}, "
                                  f"model 0x{self.keys.status_bits():04x} / "
                                  f"0x{self.keys.pending_bits():04x} after {limit} cycles")
                return False
            await aclk_cycles(self.env.dut.aclk, 16)

    async def core_cmds(self, core, lane, trigger, limit=200_000):
        """Watch the core-command channel of core for lane; trigger(op) is called on each
        command handshake that includes the lane and returns True to stop (white-box probe of
        the cluster's ctrl_core_cmd port)."""
        cl = self.env.dut.u_eng_top.gen_cluster[core].u_cluster
        hv, hr, hc = cl.ctrl_core_cmd_valid, cl.core_ctrl_cmd_ready, cl.ctrl_core_cmd
        width = len(hc)
        for _ in range(limit):
            await RisingEdge(self.env.dut.eclk)
            if int(hv.value) and int(hr.value):
                cmd = int(hc.value)
                op = (cmd >> (width - 3)) & 0x7
                mask = (cmd >> (width - 5)) & 0x3
                if mask & (1 << lane) and trigger(op):
                    return True
        return False

    async def wait_cores_seeded(self) -> int:
        """Masked builds: poll ENT_STATUS until every core's seeded bit is set (the PRNGs ask
        for a seed from reset on); an error after 200 polls 50 aclk apart. Returns the last
        ENT_STATUS read."""
        csr, nc = self.env.csr, self.cfg.num_cores
        status = 0
        for _ in range(200):
            status = await csr.read(tlm.EREG_ENT_STATUS)
            if all((status >> (4 * c)) & 1 for c in range(nc)):
                return status
            await aclk_cycles(self.env.dut.aclk, 50)
        self.env.sb.error(f"ENT_STATUS 0x{status:08x}: not every core seeded after 10,000 aclk")
        return status

    async def check_key_regs(self, where: str) -> None:
        st = await self.keycsr.status()
        pend = await self.keycsr.pending()
        if st != self.keys.status_bits() or pend != self.keys.pending_bits():
            self.env.sb.error(f"{where}: KEY_STATUS 0x{st:04x} KEY_PENDING 0x{pend:04x}, model "
                              f"0x{self.keys.status_bits():04x} / "
                              f"0x{self.keys.pending_bits():04x}")

    async def check_read_back_zero(self, where: str) -> None:
        words = await self.keycsr.read_back()
        if any(words):
            self.env.sb.error(f"{where}: KEY_DATA reads {[hex(w) for w in words]}, all zero "
                              f"expected (keys are never readable)")

    # -- jobs -----------------------------------------------------------------------------------
    def mac_item(self, q: int, op: int, alg: str, key_slot: int, msg: bytes,
                 out_len: int = 0, s: bytes = b"", xof: bool = False,
                 flags: Optional[int] = None, ctx_slot: int = 0,
                 name: str = "mac") -> HceJobItem:
        it = HceJobItem(name)
        it.queue = q
        it.op = op
        it.alg = alg
        it.key_slot = key_slot
        it.msg = msg
        it.out_len = out_len
        it.s = s
        it.xof = xof
        it.session_flags = flags
        it.ctx_slot = ctx_slot
        return it

    async def run_items(self, items, wait: bool = True) -> None:
        """Submit the items (each queue's in list order) and, with wait, wait for all of
        them."""
        qs = sorted({it.queue for it in items})
        await self.run_seqs([HceSeqJobs(f"q{q}", items=[it for it in items if it.queue == q])
                             for q in qs])
        if wait:
            for it in items:
                await wait_completed(self.env, it)

    def random_key(self, rng: random.Random, lens=(0, 1, 8, 16, 31, 32, 55, 56, 63, 64)):
        return rng.randbytes(rng.choice(lens + (rng.randrange(65),)))
