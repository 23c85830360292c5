"""test_inline_mixed: inline and queue traffic at once (acceptance of the stream path, mixed
traffic). Random memory jobs on every queue (checked by the scoreboard against the model and
hashlib) while random APPEND SHA-256 and SHA3-256 packets of 0 to 4 KiB stream through the
inline path with back-pressure on both streams (checked against hashlib). Both must finish
correctly (profiles' WRR weight 4, queues' weight 1). INFO: the counts of both kinds; the
share each gets while both wait is not measured by this test yet."""

import random

import cocotb
import pyuvm

import hce_tlm as tlm
from hce_inline_base_test import INL_APPEND, HceInlineBaseTest, prf_ctrl
from hce_inl_packet import ref_digest
from hce_seq_random import HceSeqRandom


@pyuvm.test()
class test_inline_mixed(HceInlineBaseTest):
    SEED = 4501
    MAX_CYCLES = 1_500_000
    STALL_CYCLES = 300_000

    async def inline_body(self):
        env = self.env
        rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(5, 40), wr=(5, 40))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        nq = self.cfg.num_queues
        await self.setup_queues(range(nq), sq_log2=4, cq_log2=4)
        algs = {0: "sha256", 1: "sha3_256"}
        for tid, alg in algs.items():
            await self.set_profile(tid, prf_ctrl(1, INL_APPEND, 0, tlm.ALG_CODE[alg],
                                                 weight=4))
        await self.stream_enable(True)
        self.axis.set_backpressure(0.2, 0.2)
        pkts = []
        for _ in range(32):
            tid = rng.choice(list(algs))
            p = self.new_packet(tid, rng.randrange(4097), rng)
            alg = algs[tid]
            p.digest = ref_digest(alg, tlm.DIGEST_BYTES[alg], p.msg)
            pkts.append(p)
        sender = cocotb.start_soon(self.send_all(pkts))
        inline = cocotb.start_soon(self.recv_check(pkts, "mixed traffic", limit=400_000))
        await self.run_seqs([HceSeqRandom(f"mixed{q}", queue=q, count=6, max_len=4096,
                                          rng=random.Random(rng.getrandbits(32)))
                             for q in range(nq)])
        await self.wait_done()
        await sender
        await inline
        await self.wait_table_empty()
        await self.drain_log()
        self.check_stream_records(pkts, "mixed traffic")
        self.record_perf(f"INFO mixed traffic: {len(pkts)} inline packets (weight 4), "
                         f"{6 * nq} memory jobs (weight 1) completed")
