"""Sideband key agent of the Abacus-HCE top-level testbench: the SoC key manager's side of the
key port of hce_top (aclk, valid/ready: key_valid_i, key_ready_o, key_slot_i, key_data_i,
key_len_i, key_policy_i, key_zeroize_i, and key_data1_i, share 1 of the key: the key is
key_data_i xor key_data1_i).

An operation holds valid and its payload stable until the cycle in which key_ready_o is high
(the transfer); then valid drops, or the next queued operation follows back to back. The
payload bits that the operation does not define (key bytes at and above the length, the key of
a zeroize) carry random filler, so a key store that did not clear them would be caught by the
MAC results. An operation not taken within `timeout` aclk cycles is an error (a check that
cannot run fails): the caller is released, while valid stays high as the port's protocol
requires and the operations behind it wait. The key bytes never stay on the port: data, length
and policy are refilled with random values when valid drops.

Key shares: an operation carries a share-1 value (default 0, so key_data_i alone is the key). A
load with share1 drives key_data1_i = share1 and key_data_i = (key bytes and filler) xor share1,
so neither input alone holds a key bit; a zeroize with share1 drives two random shares. While
valid is low key_data1_i is 0 (the port group's rule: 0 unless a test drives key shares). A top
level without key_data1_i (a build before the key-share port) takes share-1 value 0 silently;
a load with a non-zero share 1 on such a top is an error (the check cannot run); a zeroize
carries no key, so its shares do not matter there."""

from __future__ import annotations

import random
from typing import List, Optional

import cocotb
from cocotb.triggers import Event, RisingEdge
from pyuvm import uvm_component


class HceSidebandOp:
    """One sideband operation; done is set in the cycle it transfers (taken is False when it
    timed out)."""

    def __init__(self, slot: int, key: bytes = b"", policy: int = 0, zeroize: bool = False,
                 share1: int = 0):
        self.slot = slot
        self.share1 = share1 & ((1 << 512) - 1)
        self.key = bytes(key)
        self.policy = policy
        self.zeroize = zeroize
        self.done = Event()
        self.taken = False
        self.cycle: Optional[int] = None   # aclk cycle (memory clock count) of the transfer

    def __str__(self):
        what = "zeroize" if self.zeroize else f"load len {len(self.key)} pol 0x{self.policy:02x}"
        shared = " (two shares)" if self.share1 else ""
        return f"sideband {what} slot {self.slot}{shared}"


class HceSidebandAgent(uvm_component):

    def build_phase(self):
        self.dut = None
        self.rng = random.Random(0)
        self.queue: List[HceSidebandOp] = []
        self.kick = Event()
        self.errors: List[str] = []
        self.taken: List[HceSidebandOp] = []
        self.timeout = 20_000
        self.now = None
        self.task = None
        self.stuck: Optional[HceSidebandOp] = None   # an operation past its time-out, still offered

    def attach(self, dut, rng: random.Random, now):
        """now(): the aclk cycle counter used for time stamps."""
        self.dut = dut
        self.rng = rng
        self.now = now
        self.has_share1 = hasattr(dut, "key_data1_i")
        self._idle()
        self.task = cocotb.start_soon(self._run())

    def _idle(self):
        d = self.dut
        d.key_valid_i.value = 0
        d.key_slot_i.value = self.rng.randrange(256)
        d.key_data_i.value = self.rng.getrandbits(512)
        d.key_len_i.value = self.rng.randrange(128)
        d.key_policy_i.value = self.rng.randrange(256)
        d.key_zeroize_i.value = self.rng.randrange(2)
        if self.has_share1:
            d.key_data1_i.value = 0

    def _drive(self, op: HceSidebandOp):
        d = self.dut
        n = len(op.key)
        filler = self.rng.getrandbits(512)
        if op.zeroize:
            data = filler
        else:
            data = int.from_bytes(op.key, "little") | ((filler >> (8 * n)) << (8 * n))
            data &= (1 << 512) - 1
        if self.has_share1:
            d.key_data1_i.value = op.share1
            data ^= op.share1
        elif op.share1 and not op.zeroize:
            self.errors.append(f"{op}: the top level has no key_data1_i port, so the key "
                               f"cannot be offered as two shares")
        d.key_slot_i.value = op.slot
        d.key_data_i.value = data
        d.key_len_i.value = self.rng.randrange(128) if op.zeroize else n
        d.key_policy_i.value = self.rng.randrange(256) if op.zeroize else op.policy
        d.key_zeroize_i.value = 1 if op.zeroize else 0
        d.key_valid_i.value = 1

    def submit(self, op: HceSidebandOp) -> HceSidebandOp:
        if self.stuck is not None:
            self.errors.append(f"{op}: not offered, the port is still offering {self.stuck}")
            op.done.set()
            return op
        self.queue.append(op)
        self.kick.set()
        return op

    def load(self, slot: int, key: bytes, policy: int, share1: int = 0) -> HceSidebandOp:
        """share1: the share-1 value of key_data1_i (0: the key on key_data_i alone)."""
        assert 1 <= len(key) <= 64, "the sideband port carries keys of 1..64 bytes"
        return self.submit(HceSidebandOp(slot, key, policy, share1=share1))

    def zeroize(self, slot: int, share1: int = 0) -> HceSidebandOp:
        return self.submit(HceSidebandOp(slot, zeroize=True, share1=share1))

    async def _run(self):
        clk = self.dut.aclk
        while True:
            if not self.queue:
                self.kick.clear()
                await self.kick.wait()
                await RisingEdge(clk)
                continue
            op = self.queue.pop(0)
            self._drive(op)
            waited = 0
            while True:
                await RisingEdge(clk)
                waited += 1
                if int(self.dut.key_ready_o.value):
                    op.taken = True
                    op.cycle = self.now()
                    self.taken.append(op)
                    break
                if waited == self.timeout:
                    # valid stays high (the port's protocol): the caller goes on, the
                    # operations behind this one wait
                    self.errors.append(f"{op}: key_ready_o not high within {self.timeout} aclk "
                                       f"cycles (the sideband port takes no key)")
                    self.stuck = op
                    op.done.set()
                    for later in self.queue:
                        self.errors.append(f"{later}: not offered, the port is still offering "
                                           f"{op}")
                        later.done.set()
                    self.queue.clear()
            self.stuck = None
            if not self.queue:
                self._idle()
            op.done.set()
