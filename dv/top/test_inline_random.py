"""test_inline_random: the inline path end to end (doc/units/inline.rst; acceptance of the
stream path): random packets of 0 to 8 KiB hashed bytes on random TIDs, random TKEEP null bytes
and all-null beats, random back-pressure on both streams.

Profiles: APPEND SHA-256, SHA3-256, SHA-384 truncated to 20 bytes, SHAKE128 with 40 bytes,
SHA-512/256; RECORD SHA-512 and SHA-224 with a digest ring of 32 slots; one APPEND SHA-256
profile with a maximum packet length of 1,000 bytes; TIDs 9 and 12 disabled. Expected, from
the specification and hashlib: APPEND packets leave in arrival order with their data beats as
they came and the digest as trailing beats (TUSER digest flag, TLAST and status OK on the last);
RECORD packets leave as they came with OK on TLAST and their digest in the ring slot of their
index (base + index * slot size, wrapping at the count); packets past the profile's maximum and
one packet longer than the packet buffer leave without digest beats with PACKET_TOO_LONG;
disabled TIDs pass with STREAM_TID; one error-log record per non-OK packet. The CQ records of
RECORD packets are not checked here."""

import random

import cocotb
import pyuvm

import hce_tlm as tlm
from hce_inl_packet import ST_PACKET_TOO_LONG, ST_STREAM_TID, ref_digest
from hce_inline_base_test import INL_APPEND, INL_RECORD, HceInlineBaseTest, prf_ctrl
from hce_timing import aclk_cycles


@pyuvm.test()
class test_inline_random(HceInlineBaseTest):
    SEED = 4301
    MAX_CYCLES = 3_000_000
    STALL_CYCLES = 400_000

    async def inline_body(self):
        env, sb = self.env, self.env.sb
        rng = random.Random(self.SEED)
        slot, count = 64, 32
        profiles = {
            0: ("sha256", INL_APPEND, 0, 0xFFFFFFFF),
            1: ("sha3_256", INL_APPEND, 0, 0xFFFFFFFF),
            2: ("sha384", INL_APPEND, 20, 0xFFFFFFFF),
            3: ("shake128", INL_APPEND, 40, 0xFFFFFFFF),
            4: ("sha512_256", INL_APPEND, 0, 0xFFFFFFFF),
            5: ("sha512", INL_RECORD, 0, 0xFFFFFFFF),
            6: ("sha224", INL_RECORD, 0, 0xFFFFFFFF),
            7: ("sha256", INL_APPEND, 0, 1000),
        }
        rings, ring_idx = {}, {}
        for tid, (alg, mode, out_len, max_len) in profiles.items():
            base = env.mem_agent.alloc(slot * count) if mode == INL_RECORD else 0
            rings[tid], ring_idx[tid] = base, 0
            await self.set_profile(tid, prf_ctrl(1, mode, 0, tlm.ALG_CODE[alg], weight=2),
                                   out_len=out_len, max_len=max_len, ring_base=base,
                                   slot_size=slot, slot_count=count)
        await self.stream_enable(True)
        self.axis.set_backpressure(0.2, 0.25)
        tids = list(profiles) + [9, 12]
        pkts = []
        small = self.small
        for i in range(24 if small else 60):
            tid = rng.choice(tids)
            n = rng.choice((0, 1, 55, 56, 63, 64, 65, 135, 136, 137, 999, 1000, 1001,
                            rng.randrange(8193)))
            pkts.append(self.new_packet(tid, n, rng))
        # one packet longer than the packet buffer on an APPEND profile
        pkts.insert(len(pkts) // 2, self.new_packet(0, self.cfg.inline_buf_bytes + 4096, rng,
                                                    null_prob=0.0, null_beat_prob=0.0))
        for j, p in enumerate(pkts):
            p.serial = j
        ring_pkts = []
        for p in pkts:
            if p.tid not in profiles:
                p.status = ST_STREAM_TID
                continue
            alg, mode, out_len, max_len = profiles[p.tid]
            out_len = out_len or tlm.DIGEST_BYTES[alg]
            if len(p.msg) > max_len or len(p.msg) > self.cfg.inline_buf_bytes:
                p.status = ST_PACKET_TOO_LONG
                continue
            dg = ref_digest(alg, out_len, p.msg)
            if mode == INL_APPEND:
                p.digest = dg
            else:
                p.ring_digest = dg
                p.ring_addr = rings[p.tid] + slot * ring_idx[p.tid]
                ring_idx[p.tid] = (ring_idx[p.tid] + 1) % count
                ring_pkts.append(p)
        self.serial = len(pkts)
        # Send and receive concurrently. A ring slot is read once its packet has left (plus a
        # settle time for the digest write); the ring has more slots than the packet table
        # has entries, so no later packet of the profile has reused the slot by then.
        sender = cocotb.start_soon(self.send_all(pkts))
        for k in range(0, len(pkts), 8):
            grp = pkts[k:k + 8]
            await self.recv_check(grp, f"packets {k}..{k + len(grp) - 1}")
            await aclk_cycles(env.dut.aclk, 300)
            for p in grp:
                if p.ring_digest is None:
                    continue
                got = env.mem_agent.read(p.ring_addr, len(p.ring_digest))
                if got != p.ring_digest:
                    sb.error(f"RECORD packet {p.serial} (tid {p.tid}): ring slot "
                             f"0x{p.ring_addr:x} holds {got.hex()}, digest "
                             f"{p.ring_digest.hex()} expected")
                else:
                    sb.checked_digests += 1
            await self.drain_log()
        await sender
        await self.wait_table_empty()
        await self.drain_log()
        self.check_stream_records(pkts, "random packets")
        n_app = sum(p.digest is not None for p in pkts)
        self.record_perf(f"INFO inline packets {len(pkts)}: {n_app} APPEND digests, "
                         f"{len(ring_pkts)} RECORD digests, "
                         f"{sum(p.status == ST_PACKET_TOO_LONG for p in pkts)} too-long, "
                         f"{sum(p.status == ST_STREAM_TID for p in pkts)} STREAM_TID")
