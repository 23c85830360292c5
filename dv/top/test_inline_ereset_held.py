"""test_inline_ereset_held: an engine-only reset with the packet table full, one packet taken
whole behind it and the next packet's first beat held back on s_axis (doc/units/inline.rst,
Interfaces, Packet table, Reset and flush, INL_CTRL.enable; doc/integration.rst, Resets:
eresetn may be asserted at any time).

Profile 3 is SHA-256 APPEND, enabled, bound queue 0; CTRL.enable = 1 and INL_CTRL = 1.
m_axis_tready is held low from the start. 20 to 24 packets of 1 to 48 bytes (1 to 3 beats of 16
bytes, no null bytes) are offered back to back on s_axis with TID 3, TVALID held until TREADY.
The packet table has 16 entries (INLINE_PKTS at datacenter_rot_inline) and a first beat with no
free entry waits in the input skid buffer (output register and skid register), so the unit takes
17 packets: 16 fill the table and the 17th waits whole in the skid buffer. Its length is two
beats (17 to 32 bytes), as many as the skid buffer holds: a longer one would not be taken whole,
a one-beat one would let the 18th packet's first beat in beside it. Then s_axis_tready stays low
with the 18th packet's first beat offered (TVALID high). The first packet is three beats (33 to
48 bytes, five output beats with its digest): the output stage holds a short packet whole once
its digest is known, which retires its table entry while m_axis_tready is low (a one-beat first
packet does, and the 17th packet then takes the entry), and a three-beat one does not fit there.
The test checks this state from the ports (beats taken, TREADY low and TVALID high on the 18th
packet's first beat, INL_STATUS counting 16 packets) and fails as "case not exercised" without
it.

HASH_WAIT aclk after s_axis_tready fell (16 times the 234 aclk that test_inline_latency
measures for one 64-byte packet from TLAST in to its last digest beat out, so enough even if
the 16 one-block jobs ran one at a time) eresetn is low for 20 aclk and high again, aresetn
high throughout. From 200 aclk after the release m_axis_tready is high with INL_CTRL at its
reset value 0 for OFF_WATCH aclk; then software enables the engine, sets the profile and
INL_CTRL again.

Expected: packets 0 to 15, hashed before the reset, leave in order with the SHA-256 digest of
hashlib as trailing beats and status OK; packet 16, whose first beat the port took before the
reset and whose job was not taken, is hashed once the engine is back and leaves OK with its
digest; s_axis takes no beat after the cut window while INL_CTRL.enable is 0, so the held beat
is taken after the re-enable and that packet and every later one leave OK with their digests.
A packet whose first beat the port took from eresetn low to CUT_MARGIN aclk after its release
(the synchronizer, the acknowledge flop, the two edges of the reset synchronizer and the
window's three aclk, with room) may instead leave ABORTED without digest beats. One error-log
record per packet that left ABORTED, none for the others; m_axis_tvalid never falls before its
transfer, and the stimulus's s_axis_tvalid never does either (the held-beat premise)."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_inl_packet import ref_digest
from hce_inline_base_test import INL_APPEND, PRF_CTRL_RESET, HceInlineBaseTest, prf_ctrl
from hce_timing import aclk_cycles

TID = 3
TABLE = 16           # packet-table entries at datacenter_rot_inline (INLINE_PKTS)
HASH_WAIT = 4000     # aclk from s_axis_tready falling to eresetn low
CUT_MARGIN = 16      # aclk after eresetn rises by which the cut window has closed
OFF_WATCH = 600      # aclk with m_axis_tready high and INL_CTRL 0 after the reset
STALL = 64           # aclk of TREADY low with TVALID high that count as the port stalled


@pyuvm.test()
class test_inline_ereset_held(HceInlineBaseTest):
    SEED = 4701
    MAX_CYCLES = 200_000

    async def inline_body(self):
        env, sb, csr = self.env, self.env.sb, self.env.csr
        dut, rng = env.dut, random.Random(self.SEED)
        self.cyc, self.taken, self.stall = 0, [], 0
        self.efall = self.erise = None
        cocotb.start_soon(self._s_axis_mon())
        cocotb.start_soon(self.m_axis_rule())
        self.axis.hold_output(True)
        await self.set_profile(TID, prf_ctrl(1, INL_APPEND, 0, tlm.ALG_CODE["sha256"]))
        await self.stream_enable(True)
        bb = self.bb
        n = rng.randint(20, 24)
        lens = [rng.randint(1, 3 * bb) for _ in range(n)]
        lens[0] = rng.randint(2 * bb + 1, 3 * bb)
        lens[TABLE] = rng.randint(bb + 1, 2 * bb)
        pkts = [self.new_packet(TID, ln, rng, null_prob=0.0, null_beat_prob=0.0)
                for ln in lens]
        for p in pkts:
            p.digest = ref_digest("sha256", 32, p.msg)
        self.start = [0]
        for p in pkts:
            self.start.append(self.start[-1] + len(p.beats))
        held = self.start[TABLE + 1]    # index of the 18th packet's first beat
        self.logger.info("%d packets, bytes %s", n, lens)
        await self.send_all(pkts)

        # The table full, the 17th packet in the skid buffer, the 18th's first beat held.
        await self.wait_until(lambda: self.taken and self.stall >= STALL, 20_000)
        tfell = self.cyc - self.stall
        if len(self.taken) != held or self.stall < STALL:
            sb.error(f"case not exercised: s_axis took {len(self.taken)} beats "
                     f"({self._where(len(self.taken))} next) and TREADY was low with TVALID "
                     f"high for {self.stall} aclk; 17 whole packets ({held} beats) with the "
                     f"18th packet's first beat held expected")
            return
        await aclk_cycles(dut.aclk, max(1, tfell + HASH_WAIT - self.cyc))
        st = await csr.read(tlm.REG_INL_STATUS)
        if len(self.taken) != held or (st >> 8) & 0xFF != TABLE or \
                not int(dut.m_axis_tvalid.value):
            sb.error(f"case not exercised: {HASH_WAIT} aclk after s_axis_tready fell, "
                     f"{len(self.taken)} beats taken ({held} expected), INL_STATUS "
                     f"0x{st:08x} ({TABLE} packets in the table expected), m_axis_tvalid "
                     f"{dut.m_axis_tvalid.value} (the first packet's output offered expected)")
            return

        # Engine-only reset with the held beat still offered.
        env.watchdog.paused = True
        await env.reset(("e",), cycles=20, mem_port=False)
        ctrl = await csr.read(tlm.REG_INL_CTRL)
        prf = await csr.read(tlm.prf_reg(TID, tlm.PRF_CTRL))
        if ctrl != 0 or prf != PRF_CTRL_RESET:
            sb.error(f"after the reset INL_CTRL 0x{ctrl:08x}, PRF_CTRL[{TID}] 0x{prf:08x}: "
                     f"reset values 0 and 0x{PRF_CTRL_RESET:08x} expected")
        await aclk_cycles(dut.aclk, max(1, self.erise + 200 - self.cyc))
        self.axis.hold_output(False)
        await aclk_cycles(dut.aclk, OFF_WATCH)
        self.logger.info("eresetn low at aclk %d, high at %d; %d beats taken by aclk %d (the "
                         "held beat is beat %d); %d packets out with INL_CTRL 0", self.efall,
                         self.erise, len(self.taken), self.cyc, held, self.axis.received())
        t_off = self.cyc
        self._check_no_beat(self.erise + CUT_MARGIN, t_off,
                            "m_axis_tready high, INL_CTRL 0 after the reset")

        # Software sets the engine, the profile and the stream again.
        await env.init_after_reset()
        await self.set_profile(TID, prf_ctrl(1, INL_APPEND, 0, tlm.ALG_CODE["sha256"]))
        t_en = self.cyc
        await self.stream_enable(True)
        self._check_no_beat(t_off, t_en, "before INL_CTRL.enable was written 1")
        kinds = {p.serial: self._kind(i) for i, p in enumerate(pkts)}
        self.logger.info("first beats taken at aclk %s, INL_CTRL written 1 at %d: %s",
                         [self._first(i) for i in range(n)], t_en, kinds)
        ok = await self.recv_forms(pkts, kinds, "after the engine-only reset")
        env.watchdog.paused = False
        if not ok:
            return
        await self.wait_table_empty()
        await aclk_cycles(dut.aclk, 100)
        await self.drain_log()
        self.check_stream_records(pkts, "engine-only reset with a beat held")

    def _first(self, i: int):
        """aclk cycle at which s_axis took packet i's first beat (None: not yet)."""
        k = self.start[i]
        return self.taken[k] if k < len(self.taken) else None

    def _kind(self, i: int) -> str:
        f = self._first(i)
        if f is not None and self.efall <= f <= self.erise + CUT_MARGIN:
            return "either"
        return "digest"

    def _where(self, k: int) -> str:
        """Beat k of the stream as packet and beat."""
        i = max(j for j in range(len(self.start)) if self.start[j] <= k)
        return f"packet {i} beat {k - self.start[i]}"

    def _check_no_beat(self, since: int, until: int, what: str):
        """No beat taken after aclk since up to until (since is at least the end of the cut
        window, CUT_MARGIN after the release)."""
        for k, c in enumerate(self.taken):
            if since < c <= until:
                self.env.sb.error(f"{what}: s_axis took {self._where(k)} at aclk {c}, "
                                  f"{c - self.erise} aclk after eresetn rose, with "
                                  f"INL_CTRL.enable 0")
                return

    async def _s_axis_mon(self):
        """Every beat s_axis takes (aclk cycle), the run of TREADY low with TVALID high, the
        cycles at which eresetn fell and rose; and the stimulus's TVALID held until TREADY."""
        dut, sb = self.env.dut, self.env.sb
        prev_v, prev_r = 0, 0
        while True:
            await RisingEdge(dut.aclk)
            self.cyc += 1
            try:
                v, r = int(dut.s_axis_tvalid.value), int(dut.s_axis_tready.value)
                e = int(dut.eresetn.value)
            except ValueError:
                continue
            if not e and self.efall is None:
                self.efall = self.cyc
            if e and self.efall is not None and self.erise is None:
                self.erise = self.cyc
            if v and r:
                self.taken.append(self.cyc)
            self.stall = self.stall + 1 if v and not r else 0
            if prev_v and not prev_r and not v:
                sb.error(f"s_axis_tvalid fell without a transfer (aclk {self.cyc}): the "
                         f"stimulus does not hold the beat")
            prev_v, prev_r = v, r
