"""test_inline_latency: a 64-byte SHA-256 APPEND packet on an idle engine (doc/units/inline.rst,
APPEND output; acceptance of the stream path, INFO figure): aclk cycles from the handshake of
its TLAST beat on s_axis to the handshake of its last digest beat on m_axis, m_axis_tready
high. Five packets one at a time, each after the previous one has left; the output of every
packet is checked (data beats as they came, two digest beats of hashlib's SHA-256, TLAST and
OK on the last). The figure is the largest of the five (INFO, no target)."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_inline_base_test import INL_APPEND, HceInlineBaseTest, prf_ctrl
from hce_inl_packet import ref_digest


@pyuvm.test()
class test_inline_latency(HceInlineBaseTest):
    SEED = 4401
    MAX_CYCLES = 200_000

    async def inline_body(self):
        env, sb = self.env, self.env.sb
        dut = env.dut
        rng = random.Random(self.SEED)
        await self.set_profile(1, prf_ctrl(1, INL_APPEND, 0, tlm.ALG_CODE["sha256"]))
        await self.stream_enable(True)
        self.axis.set_backpressure(0.0, 0.0)
        lat = []
        for _ in range(5):
            p = self.new_packet(1, 64, rng, null_prob=0.0, null_beat_prob=0.0)
            p.digest = ref_digest("sha256", 32, p.msg)
            marks = {}
            mon = cocotb.start_soon(self._watch(dut, marks))
            await self.axis.send(p)
            await self.recv_check([p], "64-byte APPEND", limit=20_000)
            mon.cancel()
            if "in" in marks and "out" in marks:
                lat.append(marks["out"] - marks["in"])
        if len(lat) == 5:
            self.record_perf(f"inline_append_sha256_64B_latency_aclk={max(lat)} "
                             f"(TLAST in to last digest beat out, max of 5: {lat}) INFO")
        else:
            sb.error(f"64-byte APPEND latency: {len(lat)} of 5 packets measured (no digest "
                     f"beat out)")

    async def _watch(self, dut, marks):
        cyc = 0
        while True:
            await RisingEdge(dut.aclk)
            cyc += 1
            if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value) and \
                    int(dut.s_axis_tlast.value) and "in" not in marks:
                marks["in"] = cyc
            if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value) and \
                    int(dut.m_axis_tlast.value) and (int(dut.m_axis_tuser.value) & 1):
                marks["out"] = cyc
