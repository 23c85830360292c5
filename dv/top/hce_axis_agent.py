"""AXI4-Stream agent of the inline path: a source on s_axis_* and a sink on m_axis_* of hce_top
(cocotbext-axi AxiStreamSource and AxiStreamSink, aclk), each with a random pause pattern
(back-pressure on both streams). The sink keeps every output beat as it came (all lanes,
TKEEP, TLAST, TID, TUSER)."""

from __future__ import annotations

import random
from typing import List, Tuple

from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource


def _pauses(rng: random.Random, prob: float, burst: int):
    """Endless pause pattern: runs of pauses of up to burst cycles with probability prob."""
    while True:
        if prob > 0 and rng.random() < prob:
            for _ in range(rng.randint(1, burst)):
                yield True
        else:
            yield False


class HceAxisAgent:

    def __init__(self, dut, rng: random.Random, bb: int):
        self.dut, self.rng, self.bb = dut, rng, bb
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.aclk,
                                      dut.aresetn, reset_active_level=False)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.aclk,
                                  dut.aresetn, reset_active_level=False)

    def set_backpressure(self, src_pause: float, sink_pause: float, burst: int = 8):
        """Random TVALID gaps on the input and TREADY low cycles on the output."""
        self.source.set_pause_generator(_pauses(random.Random(self.rng.getrandbits(32)),
                                                src_pause, burst))
        self.sink.set_pause_generator(_pauses(random.Random(self.rng.getrandbits(32)),
                                              sink_pause, burst))

    def hold_output(self, hold: bool):
        """TREADY low (True) until released (the random pattern stops while held)."""
        self.sink.clear_pause_generator()
        self.sink.pause = hold

    async def send(self, pkt) -> None:
        data, keep = pkt.frame_bytes()
        await self.source.send(AxiStreamFrame(data, keep, tid=pkt.tid))

    async def wait_sent(self):
        await self.source.wait()

    def received(self) -> int:
        return self.sink.count()

    async def recv_beats(self) -> Tuple[int, List[Tuple[bytes, int, int, int]]]:
        """The next output packet: its TID and (data, keep, last, tuser) per beat."""
        frame = await self.sink.recv(compact=False)
        bb = self.bb
        beats = []
        n = len(frame.tdata) // bb
        for b in range(n):
            data = bytes(frame.tdata[b * bb:(b + 1) * bb])
            keep = sum(frame.tkeep[b * bb + i] << i for i in range(bb))
            beats.append((data, keep, int(b == n - 1), frame.tuser[b * bb]))
        tids = set(frame.tid)
        tid = frame.tid[0] if len(tids) == 1 else -1
        return tid, beats
