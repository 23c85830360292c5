"""test_inline_append: the inline path's APPEND mode end to end (doc/units/inline.rst, APPEND
output, Too-long rule, Errors): random packets of 0 to 8 KiB hashed bytes on random TIDs of
APPEND HASH profiles, random TKEEP null bytes and all-null beats, random back-pressure on both
streams.

Profiles: APPEND SHA-256, SHA3-256, SHA-384 truncated to 20 bytes, SHAKE128 with 40 bytes,
SHA-512/256, and an APPEND SHA-256 profile with a maximum packet length of 1,000 bytes; TIDs 9
and 12 disabled. Expected, from the specification and hashlib: packets leave in arrival order
with their data beats as they came and the digest as trailing beats (TUSER digest flag, TLAST
and status OK on the last); packets past the profile's maximum and one packet longer than the
packet buffer leave without digest beats with PACKET_TOO_LONG; disabled TIDs pass with
STREAM_TID; one error-log record per non-OK packet. RECORD profiles are covered by
test_inline_random."""

import random

import cocotb
import pyuvm

import hce_tlm as tlm
from hce_inl_packet import ST_PACKET_TOO_LONG, ST_STREAM_TID, ref_digest
from hce_inline_base_test import INL_APPEND, HceInlineBaseTest, prf_ctrl
from hce_timing import aclk_cycles


@pyuvm.test()
class test_inline_append(HceInlineBaseTest):
    SEED = 4351
    MAX_CYCLES = 3_000_000
    STALL_CYCLES = 400_000

    async def inline_body(self):
        env = self.env
        rng = random.Random(self.SEED)
        profiles = {
            0: ("sha256", 0, 0xFFFFFFFF),
            1: ("sha3_256", 0, 0xFFFFFFFF),
            2: ("sha384", 20, 0xFFFFFFFF),
            3: ("shake128", 40, 0xFFFFFFFF),
            4: ("sha512_256", 0, 0xFFFFFFFF),
            7: ("sha256", 0, 1000),
        }
        for tid, (alg, out_len, max_len) in profiles.items():
            await self.set_profile(tid, prf_ctrl(1, INL_APPEND, 0, tlm.ALG_CODE[alg],
                                                 weight=2), out_len=out_len, max_len=max_len)
        await self.stream_enable(True)
        self.axis.set_backpressure(0.2, 0.25)
        tids = list(profiles) + [9, 12]
        pkts = []
        for _ in range(20 if self.small else 48):
            tid = rng.choice(tids)
            n = rng.choice((0, 1, 55, 56, 63, 64, 65, 135, 136, 137, 999, 1000, 1001,
                            rng.randrange(8193)))
            pkts.append(self.new_packet(tid, n, rng))
        pkts.insert(len(pkts) // 2, self.new_packet(0, self.cfg.inline_buf_bytes + 4096, rng,
                                                    null_prob=0.0, null_beat_prob=0.0))
        for j, p in enumerate(pkts):
            p.serial = j
        for p in pkts:
            if p.tid not in profiles:
                p.status = ST_STREAM_TID
                continue
            alg, out_len, max_len = profiles[p.tid]
            out_len = out_len or tlm.DIGEST_BYTES[alg]
            if len(p.msg) > max_len or len(p.msg) > self.cfg.inline_buf_bytes:
                p.status = ST_PACKET_TOO_LONG
                continue
            p.digest = ref_digest(alg, out_len, p.msg)
        self.serial = len(pkts)
        sender = cocotb.start_soon(self.send_all(pkts))
        for k in range(0, len(pkts), 8):
            grp = pkts[k:k + 8]
            await self.recv_check(grp, f"packets {k}..{k + len(grp) - 1}")
            await self.drain_log()
        await sender
        await self.wait_table_empty()
        await aclk_cycles(env.dut.aclk, 100)
        await self.drain_log()
        self.check_stream_records(pkts, "APPEND packets")
        self.record_perf(f"INFO inline APPEND packets {len(pkts)}: "
                         f"{sum(p.digest is not None for p in pkts)} digests, "
                         f"{sum(p.status == ST_PACKET_TOO_LONG for p in pkts)} too-long, "
                         f"{sum(p.status == ST_STREAM_TID for p in pkts)} STREAM_TID")
