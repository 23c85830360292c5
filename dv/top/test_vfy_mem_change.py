"""test_vfy_mem_change: a verified job's source memory changes while the job runs
(datacenter_rot_verify). Queue 0 has the VERIFY policy, queue 1 runs the same kind of jobs
unverified. Every source burst is overwritten with new random bytes as soon as the memory has
sent its last R beat, so a second read of the source (the copy reading for itself) would see
other bytes and end ST_FAULT. Expected, from the one read stream (doc/units/verify.rst, One
read stream): every job ends ST_OK with the digest of the bytes first read (hashlib /
pycryptodome through the model, computed at submission), and every source block is read once,
verified jobs included. SHA-2, SHA-3 and SHAKE jobs of 1 to 3000 bytes at random offsets,
random memory latency and back-pressure."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_seq_bulk import make_item
from hce_vfy_reads import HceVfyReads

QCTRL_VERIFY = 1 << 2
ALGS = ("sha224", "sha256", "sha384", "sha512", "sha3_256", "sha3_512", "shake128", "shake256")


@pyuvm.test()
class test_vfy_mem_change(HceBaseTest):
    SEED = 7171
    MAX_CYCLES = 400_000

    async def body(self):
        env = self.env
        if not env.cfg.verify_built:
            env.sb.error(f"test_vfy_mem_change needs the VERIFY build, not {env.cfg.name}")
            return
        rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(10, 50), wr=(5, 30))
        mem.set_backpressure(0.15, 0.15, 0.15, 0.15, 0.15)
        drv = env.driver
        await self.setup_queues(range(2), sq_log2=4, cq_log2=4)
        await drv.csr.qwrite(0, tlm.QREG_CTRL, 1 | QCTRL_VERIFY | (1 << 8))
        reads = HceVfyReads(env, rewrite=True, seed=self.SEED + 1)
        items = []
        for i in range(24):
            it = make_item(rng, i % 2, rng.choice(ALGS),
                           rng.choice((1, 64, 100, 255, 256, 700, 1500, 3000)))
            items.append(it)
            await drv.submit(it)
            reads.watch(it)
        await self.wait_done()
        reads.check(env.sb, items)
        if reads.rewritten < len(items):
            env.sb.error(f"only {reads.rewritten} source bursts rewritten for {len(items)} jobs")
        self.logger.info("%d jobs (%d verified), %d source bursts rewritten after their read",
                         len(items), sum(1 for it in items if it.queue == 0), reads.rewritten)
