"""test_inline_perf: inline throughput at Datacenter-RoT (acceptance of the stream path,
throughput): back-to-back 4 KiB SHA-256 APPEND packets, no source pauses, m_axis_tready high.
Target: each core at no more than 72 eclk per two 512-bit blocks (the dual-lane target of the
requirements holds for inline traffic).

Measured as test_pair_perf measures: every CORE_BLOCK command handshake on each cluster's
core-command channel is logged with its lane mask (eclk). The window runs from the first eclk
cycle after every core has issued a CORE_BLOCK command to the handshake of the last packet's
TLAST on s_axis (from then on fewer packets wait). Per core, the span from its first to its
last CORE_BLOCK handshake inside the window is divided by the two-block units issued after the
first (a paired command one, a single-lane command one half); the figure is the sum of the
spans over the sum of the units, with the worst core. Every packet's output is checked against
hashlib. A miss prints MISS and fails the test."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_inline_base_test import INL_APPEND, HceInlineBaseTest, prf_ctrl
from hce_inl_packet import ref_digest
from hce_lane_monitor import CMD_MASK_LSB, CMD_OP_LSB, CORE_BLOCK

LIMIT = 72


@pyuvm.test()
class test_inline_perf(HceInlineBaseTest):
    SEED = 4601
    MAX_CYCLES = 1_500_000
    STALL_CYCLES = 300_000

    async def inline_body(self):
        env, sb = self.env, self.env.sb
        dut = env.dut
        rng = random.Random(self.SEED)
        await self.set_profile(0, prf_ctrl(1, INL_APPEND, 0, tlm.ALG_CODE["sha256"]))
        await self.stream_enable(True)
        self.axis.set_backpressure(0.0, 0.0)
        npk = 12 if self.small else 40
        pkts = []
        for _ in range(npk):
            p = self.new_packet(0, 4096, rng, null_prob=0.0, null_beat_prob=0.0)
            p.digest = ref_digest("sha256", 32, p.msg)
            pkts.append(p)
        self.log_blocks = {c: [] for c in range(self.cfg.num_cores)}
        self.ecyc = 0
        self.t_end = None
        watch = cocotb.start_soon(self._watch(dut))
        tl = cocotb.start_soon(self._watch_last(dut, npk))
        sender = cocotb.start_soon(self.send_all(pkts))
        await self.recv_check(pkts, "4 KiB SHA-256 APPEND", limit=400_000)
        await sender
        watch.cancel()
        tl.cancel()
        logs = self.log_blocks
        firsts = [v[0][0] for v in logs.values() if v]
        if len(firsts) != self.cfg.num_cores or self.t_end is None:
            sb.error(f"inline rate: no window ({len(firsts)} cores issued blocks, last TLAST "
                     f"at {self.t_end})")
            return
        t0, t1 = max(firsts), self.t_end
        spans, units, per_core, single = [], [], [], 0
        for c, v in logs.items():
            log = [(cy, m) for cy, m in v if t0 <= cy <= t1]
            if len(log) < 2:
                continue
            span = log[-1][0] - log[0][0]
            u = sum(1.0 if m == 3 else 0.5 for _, m in log[1:])
            single += sum(1 for _, m in log if m != 3)
            spans.append(span)
            units.append(u)
            per_core.append(span / u if u else float("inf"))
        if not units or not sum(units):
            sb.error("inline rate: no CORE_BLOCK command inside the window")
            return
        fig = sum(spans) / sum(units)
        met = fig <= LIMIT
        verdict = "PASS" if met else "MISS"
        if self.small:
            verdict = f"INFO ({verdict} against the Datacenter-RoT target)"
        self.record_perf(f"inline_append_sha256_4k_eclk_per_2_blocks={fig:.2f} "
                         f"target<={LIMIT} {verdict} worst_core={max(per_core):.2f} "
                         f"window_eclk=[{t0},{t1}] two_block_units={sum(units):.1f} "
                         f"single_lane_blocks={single} packets={npk}")
        if not met and not self.small:
            sb.error(f"inline SHA-256 APPEND: {fig:.2f} eclk per two blocks per core > "
                     f"{LIMIT}: MISS")

    async def _watch(self, dut):
        et = dut.u_eng_top
        chans = [(et.gen_cluster[c].u_cluster.ctrl_core_cmd_valid,
                  et.gen_cluster[c].u_cluster.core_ctrl_cmd_ready,
                  et.gen_cluster[c].u_cluster.ctrl_core_cmd) for c in range(self.cfg.num_cores)]
        while True:
            await RisingEdge(dut.eclk)
            self.ecyc += 1
            for c, (v, r, d) in enumerate(chans):
                if int(v.value) and int(r.value):
                    cmd = int(d.value)
                    if ((cmd >> CMD_OP_LSB) & 0x7) == CORE_BLOCK:
                        self.log_blocks[c].append((self.ecyc, (cmd >> CMD_MASK_LSB) & 0x3))

    async def _watch_last(self, dut, npk):
        seen = 0
        while True:
            await RisingEdge(dut.aclk)
            if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value) and \
                    int(dut.s_axis_tlast.value):
                seen += 1
                if seen == npk:
                    self.t_end = self.ecyc
                    return
