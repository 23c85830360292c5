"""Entropy port driver of the top level (the SoC entropy distribution network's side, aclk):
offers a random ENT_W-bit word on ent_valid_i / ent_data_i whenever the previous one was taken
at an aclk edge (with ent_ready_o high), with optional gaps. starve stops new offers (the word
on offer is held until it is taken: entropy starvation); repeat_once() makes the next 64-bit
seed word equal to the one before it (with a 32-bit port: the next two port words repeat the
two before them). Counts the words taken. Runs only where started (builds with MASKED_KECCAK:
other builds never take a word)."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge


class HceEntropyAgent:
    def __init__(self, dut, rng: random.Random, gap_prob: float = 0.0):
        self.dut = dut
        self.rng = rng
        self.gap_prob = gap_prob
        self.width = len(dut.ent_data_i)
        self.starve = False
        self.taken = 0
        self._repeat = 0
        self._hist = []  # the last two words taken
        self._task = None

    def repeat_once(self):
        self._repeat = 64 // self.width

    def start(self):
        if self._task is None:
            self._task = cocotb.start_soon(self._run())

    def _next_word(self) -> int:
        if self._repeat and len(self._hist) >= 64 // self.width:
            # Replay the port words of the previous 64-bit seed word, oldest first.
            word = self._hist[-(64 // self.width)]
            self._repeat -= 1
            return word
        return self.rng.getrandbits(self.width)

    async def _run(self):
        dut = self.dut
        word = None
        while True:
            await FallingEdge(dut.aclk)
            # Starvation stops new offers; an offer already made is held until it is taken
            # (the port's valid/ready rule).
            if self.starve and word is None:
                dut.ent_valid_i.value = 0
                continue
            if word is None:
                if self.gap_prob and self.rng.random() < self.gap_prob:
                    dut.ent_valid_i.value = 0
                    continue
                word = self._next_word()
                dut.ent_data_i.value = word
            dut.ent_valid_i.value = 1
            # ent_ready_o comes from flops: its value after the falling edge holds at the
            # rising edge that completes the transfer.
            await ReadOnly()
            ready = int(dut.ent_ready_o.value)
            await RisingEdge(dut.aclk)
            if ready:
                self.taken += 1
                self._hist = (self._hist + [word])[-2:]
                word = None
