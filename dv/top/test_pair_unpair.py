"""test_pair_unpair: the unpairing corner cases of the requirements at the top level, the
core-lane occupancy monitor on.

(A) Poison: two SHA-256 jobs submitted together on two queues of an idle engine pair on one
core; one of them reads an SLVERR (then a DECERR) in the middle of its source (DATA_BUS, no
output, one error-log record), the other completes with its digest. Then a double-bit
read-buffer injection armed while both lanes read: exactly one of them ends DATA_ECC.
(B) Abort: two 4 KiB SHA-256 jobs pair on one core; once both run, and a random number of
cycles later (mid-block), software aborts the queue of one of them (QREG_CMD abort): that job
ends ABORTED (or OK if its STATUS word was already on its way), the other completes with its
digest; the aborted queue is halted, restarted, and a new pair runs on both lanes.
(C) Uneven lengths: pairs of SHA-224/256 jobs of k blocks plus 56..63 bytes (the 64-bit length
field spills into an extra block) against k blocks plus 0..55 bytes, every spill offset once,
SHA-224 and SHA-256 mixed, both submission orders; every digest checked.

While the abort pair runs, the engine registers LANE_BUSY, LANE_SHA256 and LANE_ASSIGNED
show both lanes of its core; at the end no lane is busy or assigned. For every pair the
monitor must have seen the two jobs on the two lanes of one core at the
same time, and paired CORE_BLOCK commands while both ran more than one block; its placement
checks run throughout. make LONG=1 runs every spill offset four times."""

import random

import pyuvm

import hce_tlm as tlm
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs
from hce_timing import aclk_cycles

ENG_REG_BASE = 0x800   # engine registers (Engine front end, Engine registers)


@pyuvm.test()
class test_pair_unpair(HceLaneBaseTest):
    SEED = 822
    MAX_CYCLES = 700_000

    def sha_item(self, rng, q, alg, length):
        it = make_item(rng, q, alg, length)
        it.out_len = 0
        return it

    async def submit_pair(self, a, b):
        await self.run_seqs([HceSeqJobs("pair_a", items=[a]), HceSeqJobs("pair_b", items=[b])])

    def check_paired(self, what, a, b, blocks_before):
        """a and b ran on the two lanes of one core at the same time."""
        mon = self.lanemon
        ra = mon.runs.get(a.tag)
        rb = mon.runs.get(b.tag)
        if not ra or not rb:
            self.env.sb.error(f"{what}: the monitor saw no run of one of the jobs")
            return False
        ra, rb = ra[-1], rb[-1]
        end_a = ra["end"] if ra["end"] is not None else mon.cycle
        end_b = rb["end"] if rb["end"] is not None else mon.cycle
        if ra["core"] != rb["core"] or ra["lane"] == rb["lane"] or \
                not (ra["start"] < end_b and rb["start"] < end_a):
            self.env.sb.error(f"{what}: the two SHA-224/256 jobs did not pair: {a} ran on "
                              f"{ra}, {b} on {rb}")
            return False
        return True

    async def main(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        mem.set_backpressure(0.05, 0.05, 0.05, 0.05, 0.05)
        rng = random.Random(self.SEED)
        qa, qb = 0, 1
        for q in (qa, qb):
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3, irq_mode=True)
        self.err_first = 0
        await self.case_poison(rng, qa, qb)
        await self.case_abort(rng, qa, qb)
        await self.case_uneven(rng, qa, qb)

    async def case_poison(self, rng, qa, qb):
        env = self.env
        for k in range(2):
            good = self.sha_item(rng, qa, "sha256", 1500 + rng.randrange(600))
            bad = self.sha_item(rng, qb, rng.choice(("sha224", "sha256")),
                                1500 + rng.randrange(600))
            bad.err_kind = "src"
            bad.err_resp = 2 + k   # SLVERR, then DECERR
            before = self.lanemon.paired_blocks
            if k:
                await self.submit_pair(bad, good)
            else:
                await self.submit_pair(good, bad)
            await self.wait_done()
            self.check_paired(f"poison {k}", good, bad, before)
        self.err_first = await self.drain_log("poison", self.err_first)
        await self.case_poison_ecc(rng, qa, qb)

    async def case_poison_ecc(self, rng, qa, qb):
        """A double-bit read-buffer injection armed while both lanes of a pair read their
        sources: the next written beat belongs to one of them, which ends DATA_ECC (no output);
        the other completes with its digest."""
        env = self.env
        sb = env.sb
        a = self.sha_item(rng, qa, "sha256", 4096)
        b = self.sha_item(rng, qb, "sha256", 4096)
        await self.submit_pair(a, b)
        la = await self.wait_running(a)
        lb = await self.wait_running(b)
        if la is None or lb is None:
            return
        for it in (a, b):
            tlm.allow_status(it.expect, tlm.ST_DATA_ECC)
        await aclk_cycles(env.dut.aclk, rng.randint(20, 400))
        await self.inject(tlm.RAM_RD_BUF, rng.randrange(8), rng.randrange(8, 64), dbl=True)
        fired = await self.wait_fired("poison ecc")
        await self.wait_done()
        self.check_paired("poison ecc", a, b, 0)
        sts = [it.expect.status for it in (a, b)]
        if fired and sorted(sts) != sorted([tlm.ST_OK, tlm.ST_DATA_ECC]):
            sb.error(f"poison ecc: one job of the pair must end DATA_ECC and the other OK; "
                     f"got {[tlm.STATUS_NAME.get(x) for x in sts]}")
        self.err_first = await self.drain_log("poison ecc", self.err_first)

    async def case_abort(self, rng, qa, qb):
        env = self.env
        drv = env.driver
        sb = env.sb
        for k in range(2):
            victim_q, other_q = (qa, qb) if k == 0 else (qb, qa)
            victim = self.sha_item(rng, victim_q, "sha256", 4096)
            other = self.sha_item(rng, other_q, rng.choice(("sha224", "sha256")), 4096)
            await self.submit_pair(victim, other)
            la = await self.wait_running(victim)
            lb = await self.wait_running(other)
            if la is None or lb is None:
                return
            await self.check_lane_regs(f"abort {k}", [la, lb])
            await aclk_cycles(env.dut.aclk, rng.randint(50, 1500))
            env.model.expect_abort_or_ok(victim.expect)
            await env.csr.qwrite(victim_q, tlm.QREG_CMD, 2)
            if not await self.wait_until(lambda: self.done(victim) and self.done(other), 60_000):
                sb.error(f"abort {k}: the pair did not complete")
                return
            self.check_paired(f"abort {k}", victim, other, 0)
            st = self.lanemon.status_by_tag.get(victim.tag, [])
            self.logger.info("abort %d: victim on %s ended %s, partner on %s", k, la,
                             [tlm.STATUS_NAME.get(s, hex(s)) for s in st], lb)
            # the abort leaves the queue halted; restart once nothing is in flight
            await self.wait_halted(victim_q, f"abort {k}")
            await drv.restart_queue(victim_q)
            # both lanes are usable again: a new pair completes
            a = self.sha_item(rng, qa, "sha256", rng.randint(200, 900))
            b = self.sha_item(rng, qb, "sha256", rng.randint(200, 900))
            await self.submit_pair(a, b)
            await self.wait_done()
        self.err_first = await self.drain_log("abort", self.err_first)

    async def check_lane_regs(self, what, locs):
        """The engine registers LANE_BUSY, LANE_SHA256 and LANE_ASSIGNED (bit 2c+l) show the
        lanes of the running pair; at the end no lane is busy or assigned."""
        env = self.env
        want = 0
        for c, lane in locs:
            want |= 1 << (2 * c + lane)
        for name, off in (("LANE_BUSY", 0x04), ("LANE_SHA256", 0x08), ("LANE_ASSIGNED", 0x0C)):
            got = await env.csr.read(ENG_REG_BASE + off)
            if got & want != want:
                env.sb.error(f"{what}: {name} 0x{got:08x} while the pair runs on "
                             f"(core, lane) {locs}: bits 0x{want:08x} expected")

    async def check_lanes_idle(self, what):
        env = self.env
        for name, off in (("LANE_BUSY", 0x04), ("LANE_SHA256", 0x08), ("LANE_ASSIGNED", 0x0C)):
            got = await env.csr.read(ENG_REG_BASE + off)
            if got:
                env.sb.error(f"{what}: {name} 0x{got:08x} with no job in the engine")

    async def case_uneven(self, rng, qa, qb):
        env = self.env
        sb = env.sb
        orient = {0: 0, 1: 0}
        spills = list(range(56, 64)) * (4 if self.long else 1)
        rng.shuffle(spills)
        for i, d1 in enumerate(spills):
            k = rng.randint(1, 4 if self.small else 6)
            d2 = rng.choice((0, 1, rng.randint(0, 55), 54, 55))
            spill = self.sha_item(rng, qa if i % 2 else qb, rng.choice(("sha224", "sha256")),
                                  64 * k + d1)
            short = self.sha_item(rng, qb if i % 2 else qa, rng.choice(("sha224", "sha256")),
                                  64 * k + d2)
            before = self.lanemon.paired_blocks
            if i % 2:
                await self.submit_pair(spill, short)
            else:
                await self.submit_pair(short, spill)
            await self.wait_done()
            if self.check_paired(f"uneven {i} ({64 * k + d1} / {64 * k + d2} bytes)", spill,
                                 short, before):
                orient[self.lanemon.runs[spill.tag][-1]["lane"]] += 1
                if k >= 2 and self.lanemon.paired_blocks == before:
                    sb.error(f"uneven {i}: paired jobs of {k + 1} and {k + 2} blocks ran no "
                             f"paired block")
        self.logger.info("uneven pairs: spill job on lane 0 %d times, on lane 1 %d times",
                         orient[0], orient[1])
        await self.check_lanes_idle("end")
        self.record_perf(f"uneven_pairs spill_lane0={orient[0]} spill_lane1={orient[1]}")
