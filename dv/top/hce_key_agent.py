"""Sideband key port driver of the top level (the SoC key manager's side): offers one operation
at a time on key_valid_i with the slot, key, length, policy and zeroize fields, holds them until
key_ready_o takes it at an aclk edge, and counts the operations taken."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

KEY_POLICY_HMAC256 = 1 << 2
KEY_POLICY_HMAC512 = 1 << 3
KEY_POLICY_KMAC128 = 1 << 4
KEY_POLICY_KMAC256 = 1 << 5


class HceKeyPort:
    def __init__(self, dut):
        self.dut = dut
        self.taken = 0
        self.lock = cocotb.triggers.Lock()

    async def offer(self, slot: int, key: int = 0, length: int = 0, policy: int = 0,
                    zeroize: bool = False, timeout: int = 20000) -> int:
        """Offers one operation; returns the aclk cycles it waited for key_ready_o."""
        dut = self.dut
        async with self.lock:
            await FallingEdge(dut.aclk)
            dut.key_slot_i.value = slot
            dut.key_data_i.value = key
            dut.key_len_i.value = length
            dut.key_policy_i.value = policy
            dut.key_zeroize_i.value = int(zeroize)
            dut.key_valid_i.value = 1
            waited = 0
            while True:
                await ReadOnly()
                if int(dut.key_ready_o.value):
                    break
                await RisingEdge(dut.aclk)
                waited += 1
                if waited > timeout:
                    raise AssertionError(f"sideband key offer of slot {slot} not taken")
            await RisingEdge(dut.aclk)
            await FallingEdge(dut.aclk)
            dut.key_valid_i.value = 0
            # The payload is cleared so no key bits stay on the port after the transfer.
            dut.key_data_i.value = 0
            self.taken += 1
            return waited
