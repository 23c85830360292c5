"""test_inline_status_count: INL_STATUS while packets wait in the packet table, past the wrap of
the table pointers (doc/registers.rst, inline stream registers: INL_STATUS [0] flush busy, [1]
idle, [15:8] packets in the table, and INL_FREE; doc/units/inline.rst, Packet buffer: the
free-space accounting, the release and the retire rule of the head entry; Packet table; APPEND
output).

Profile 3 is SHA-256 APPEND, enabled; CTRL.enable = 1 and INL_CTRL = 1. m_axis_tready is low
except while a chosen number of whole packets is let out. At least ten rounds, more until 72
packets have been received (the pointers of the 16-entry table carry one wrap bit, so they wrap
at 32). Each round offers 1 to 8 packets of 17 to 200 hashed bytes (a quarter of them 17 to 24
bytes; random null bytes) on s_axis with TID 3, never more than the 16 entries hold beside the
packets not yet out, and waits until every beat is taken; 40 aclk later it reads INL_STATUS.
Then m_axis_tready is high until a random number (1 up to all) of whole packets has left (the
sink lowers TREADY in the cycle after the last one's TLAST beat, so no beat of the next packet
is taken), and 40 aclk later INL_STATUS is read again. The last round lets every packet out.

Expected at every read, with n the packets received and not yet out (a packet is out when its
TLAST beat is taken): INL_STATUS [15:8] = n - r, r the oldest waiting packets whose words the
egress has all issued although m_axis_tready is low. The head entry retires once the egress has
issued all its words and its TLAST beat has left the read pipeline, the offer has passed it and
its job has sent its STATUS word (an APPEND packet leaves only after that). The specification
does not size the egress output, so with TREADY low a short packet (two data beats and two
digest beats) may sit whole there, out of the table; an entry whose words are not all issued
never retires. r is read from INL_FREE: by the free-space rule the used words are those of the
waiting packets (each its data beats and its two-word digest slot) less the head's words up to
the egress position, so r is the number of leading waiting packets whose words are all free.
INL_FREE is read 40 aclk after the phase, INL_STATUS SETTLE aclk later (time for a TLAST beat
issued before the first read to leave the read pipeline), then INL_FREE again; the count must
lie from n less the second reading's r to n less the first's. Each INL_FREE reading must be a
multiple of BB bytes with no more words used than the waiting packets hold. [1] idle reads 1
exactly when [15:8] reads 0; [0] flush busy reads 0. Every packet leaves in order with its data
beats as they came and hashlib's SHA-256 digest as two trailing beats, TLAST and status OK on
the last; no m_axis beat is taken beyond the packets let out; no error-log record; at the end
INL_STATUS reads idle and INL_FREE the whole buffer; m_axis_tvalid never falls before its
transfer.

At least one read must find the pointers wrapped apart (packets in the table, the packets
received past a multiple of 32 that the retired packets have not reached), else the test fails
with "case not exercised". The reads that found a packet out of the table but still in the
egress output are counted (INFO)."""

import random

import cocotb
import pyuvm

import hce_tlm as tlm
from hce_inl_packet import ref_digest
from hce_inline_base_test import INL_APPEND, HceInlineBaseTest, prf_ctrl
from hce_timing import aclk_cycles

TID = 3
TABLE = 16           # packet-table entries at datacenter_rot_inline (INLINE_PKTS)
PTR_WRAP = 2 * TABLE  # the table pointers carry one wrap bit
ROUNDS = 10
MIN_RECEIVED = 72    # past the pointers' wrap at 32 and at 64
MAX_ROUNDS = 30
SHORT_SHARE = 0.25   # packets of 17 to 24 bytes
WAIT = 40            # aclk from the last beat in (or the last packet out) to the reads
SETTLE = 16          # aclk between the first INL_FREE read and the INL_STATUS read
LET_OUT_LIMIT = 40_000


@pyuvm.test()
class test_inline_status_count(HceInlineBaseTest):
    SEED = 4801
    MAX_CYCLES = 1_000_000

    async def inline_body(self):
        env, sb = self.env, self.env.sb
        dut = env.dut
        rng = random.Random(self.SEED)
        self.depth = self.cfg.inline_buf_bytes // self.bb
        self.dg_words = (32 + self.bb - 1) // self.bb
        self.waiting = []            # packets received and not yet out, oldest first
        self.received = self.out = 0
        self.beats_want = 0
        self.reads = self.wrapped_reads = self.short_reads = 0
        self.max_cnt = 0
        cocotb.start_soon(self.m_axis_rule())
        await self.set_profile(TID, prf_ctrl(1, INL_APPEND, 0, tlm.ALG_CODE["sha256"]))
        await self.stream_enable(True)
        self.axis.hold_output(True)
        all_pkts = []
        rnd = 0
        while rnd < ROUNDS or self.received < MIN_RECEIVED:
            if rnd >= MAX_ROUNDS:
                sb.error(f"{MIN_RECEIVED} packets not received in {MAX_ROUNDS} rounds")
                break
            n = rng.randint(1, min(8, TABLE - len(self.waiting)))
            # A quarter of the packets short (two data beats, four words with the digest,
            # most of the time), so that a head packet can sit whole in the egress output.
            pkts = [self.new_packet(TID, rng.randint(17, 24) if rng.random() < SHORT_SHARE
                                    else rng.randint(17, 200), rng) for _ in range(n)]
            for p in pkts:
                p.digest = ref_digest("sha256", 32, p.msg)
            await self.send_all(pkts)
            if not await self.wait_until(self.axis.source.idle, 20_000):
                sb.error(f"round {rnd}: s_axis did not take every beat of {n} packets with "
                         f"{len(self.waiting)} in the table")
                return
            self.received += n
            self.waiting += pkts
            all_pkts += pkts
            await aclk_cycles(dut.aclk, WAIT)
            await self._read_check(f"round {rnd}, {n} packets in")
            last = rnd + 1 >= ROUNDS and self.received >= MIN_RECEIVED
            k = len(self.waiting) if last else rng.randint(1, len(self.waiting))
            if not await self._let_out(k, f"round {rnd}, {k} packets out"):
                return
            await aclk_cycles(dut.aclk, WAIT)
            await self._read_check(f"round {rnd}, {k} packets out")
            rnd += 1
        await aclk_cycles(dut.aclk, 100)
        await self.drain_log()
        self.check_stream_records(all_pkts, "APPEND packets")
        self.logger.info("%d rounds, %d packets; %d INL_STATUS reads, %d with the pointers "
                         "wrapped apart, %d with a packet out of the table but still in the "
                         "egress output; most packets counted %d", rnd, self.received,
                         self.reads, self.wrapped_reads, self.short_reads, self.max_cnt)
        if self.wrapped_reads == 0:
            sb.error(f"no INL_STATUS read with packets in the table and the packets received "
                     f"past a multiple of {PTR_WRAP} that the retired ones had not reached "
                     f"(case not exercised)")

    async def _let_out(self, k: int, what: str) -> bool:
        """m_axis_tready high until k whole packets have left, then low; check them."""
        sb = self.env.sb
        sink = self.axis.sink
        if sink.count():
            sb.error(f"{what}: {sink.count()} packets left while m_axis_tready was low")
            return False
        # The sink lowers TREADY itself in the cycle after the k-th TLAST beat (its queue
        # limit), so no beat of the next packet is taken.
        sink.queue_occupancy_limit_frames = k - 1 if k > 1 else -1
        sink.queue_occupancy_limit_bytes = 1 if k == 1 else -1
        self.axis.hold_output(False)
        ok = await self.wait_until(lambda: sink.count() >= k, LET_OUT_LIMIT)
        self.axis.hold_output(True)
        sink.queue_occupancy_limit_frames = -1
        sink.queue_occupancy_limit_bytes = -1
        if not ok:
            sb.error(f"{what}: {sink.count()} of {k} packets left in {LET_OUT_LIMIT} aclk")
            return False
        pkts = self.waiting[:k]
        await self.recv_check(pkts, what, limit=1000)
        del self.waiting[:k]
        self.out += k
        self.beats_want += sum(len(p.expected_beats()) for p in pkts)
        return True

    def _released(self, free: int, words, what: str, name: str):
        """Leading packets whose words are all free by an INL_FREE reading (None: no reading
        the packets in the table allow)."""
        if free % self.bb or not 0 <= free <= self.depth * self.bb:
            self.env.sb.error(f"{what}: {name} 0x{free:08x}: not a multiple of {self.bb} "
                              f"bytes within the buffer")
            return None
        used = self.depth - free // self.bb
        if used > sum(words):
            self.env.sb.error(f"{what}: {name} {free} bytes: {used} words used, the "
                              f"{len(words)} packets in the table hold {sum(words)}")
            return None
        r = 0
        while r < len(words) and used <= sum(words[r + 1:]):
            r += 1
        return r

    async def _read_check(self, what: str):
        env, sb, csr = self.env, self.env.sb, self.env.csr
        f1 = await csr.read(tlm.REG_INL_FREE)
        await aclk_cycles(env.dut.aclk, SETTLE)
        st = await csr.read(tlm.REG_INL_STATUS)
        f2 = await csr.read(tlm.REG_INL_FREE)
        self.reads += 1
        n = len(self.waiting)
        what = f"{what} ({self.received} received, {self.out} out, {n} waiting)"
        if self.m_axis_beats != self.beats_want:
            sb.error(f"{what}: {self.m_axis_beats} m_axis beats taken, {self.beats_want} "
                     f"expected (a beat of a packet still waiting was taken)")
        words = [len(p.beats) + self.dg_words for p in self.waiting]
        r1 = self._released(f1, words, what, "INL_FREE (before INL_STATUS)")
        r2 = self._released(f2, words, what, "INL_FREE (after INL_STATUS)")
        cnt = (st >> 8) & 0xFF
        self.max_cnt = max(self.max_cnt, cnt)
        if r1 is not None and r2 is not None:
            if not n - r2 <= cnt <= n - r1:
                want = str(n - r1) if r1 == r2 else f"{n - r2} to {n - r1}"
                sb.error(f"{what}: INL_STATUS 0x{st:08x}: {cnt} packets in the table, {want} "
                         f"expected (INL_FREE {f1} and {f2} bytes: the first {r1} and {r2} "
                         f"waiting packets wholly issued by the egress)")
            if cnt < n:
                self.short_reads += 1
            head = self.out + (r2 or 0)
            if self.received > head and self.received // PTR_WRAP > head // PTR_WRAP:
                self.wrapped_reads += 1
        if (st >> 1) & 1 != int(cnt == 0):
            sb.error(f"{what}: INL_STATUS 0x{st:08x}: idle bit {(st >> 1) & 1} with {cnt} "
                     f"packets in the table")
        if st & 1:
            sb.error(f"{what}: INL_STATUS 0x{st:08x}: flush busy without a flush")
        self.logger.info("%s: INL_STATUS 0x%08x, INL_FREE %d / %d (packets' words %s)", what,
                         st, f1, f2, words)
