"""test_fence: a FENCE job starts only after every earlier job of its queue has completed. The
check: the FENCE job's first source read (its start) comes after the completion record of
every job submitted before it on that queue. A second queue runs random traffic."""

import random

import pyuvm

from hce_base_test import HceBaseTest
from hce_seq_fence import HceSeqFence
from hce_seq_random import HceSeqRandom


@pyuvm.test()
class test_fence(HceBaseTest):
    SEED = 909
    MAX_CYCLES = 300_000

    async def body(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        await self.setup_queues([0, 1], sq_log2=4, cq_log2=4)
        rng = random.Random(self.SEED)
        self.order = []     # HceJobItem of queue 0 in submission order
        self.started = set()
        mem.read_callbacks.append(self._check_read)
        seq = HceSeqFence("fence", queue=0, rounds=3, rng=rng)
        seq.build_items()
        self.order = list(seq.items)
        seq.build_items = lambda: None
        await self.run_seqs([seq, HceSeqRandom("bg", queue=1, count=8, max_len=2000,
                                               rng=rng)])
        await self.wait_done()
        fences = [it for it in self.order if it.fence]
        if len(self.started & {id(f) for f in fences}) != len(fences):
            env.sb.error("a FENCE job's source read was never observed")

    def _check_read(self, rid, addr, beats, cycle):
        if (rid >> 4) != 0:
            return
        hi = addr + beats * self.cfg.beat_bytes
        drv = self.env.driver
        for pos, it in enumerate(self.order):
            if not it.fence or id(it) in self.started or it.expect is None:
                continue
            d = it.expect.desc
            if not (addr < d.src_addr + d.src_len and d.src_addr < hi):
                continue
            self.started.add(id(it))
            for prev in self.order[:pos]:
                if prev.expect is None or \
                        (0, prev.sq_idx, prev.tag) not in drv.record_write_cycle:
                    self.env.sb.error(f"FENCE job {it.get_name()} started (source read at "
                                      f"cycle {cycle}) before the completion of earlier job "
                                      f"{prev}")
                    break
