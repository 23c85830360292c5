"""Lossless merge of the two node-stack banks' ECC events (hce_cts_tree_dual, TB=dual).

Both contexts run SHA-256 trees at once (random leaf counts, node lengths and templates,
one of each pair with a stack limit) while the bench flips one bit of every stored word of
both banks several times (a backdoor write of the RAM model's array, one bit per word that
holds no flip yet, no word that the RAM writes in the same cycle). Every read of a flipped
word (seen at the bank's RAM read port, cleared by the next write of the word) must give one
corrected event on the merged stack_evt_o with that word's address ({bank, slot, word}):
the multiset of events equals the multiset of such reads, none lost and none extra, and no
uncorrectable event. Both roots of every pair are right (checked by the job runs). Heavy
error traffic makes both banks report in many consecutive cycles, the case in which a
one-entry hold register lost reports."""

import collections

import cocotb
from cocotb.triggers import FallingEdge

from tree_dual_env import DualEnv
from tree_env import TreeJob, random_spec
from tree_model import ALG_SHA256

BANK_WORDS = 32 * 8  # STACK_ENTRIES 64 of the bench top: 32 entries of 8 words per bank
BANK_SHIFT = 8  # the bank bit of the word address


class BankFlips:
    """Backdoor bit flips in both banks' RAM arrays and the reads that must report them."""

    def __init__(self, dut):
        self.rams = [dut.u_dual.gen_ctx[j].u_tree.u_stack.u_ram for j in (0, 1)]
        self.flipped = [set(), set()]
        self.expected = collections.Counter()
        self.sweeps = 0
        self.flips = 0

    def reset(self):
        pass

    def drive(self, cycle):
        pass

    async def sweep(self, clk):
        """Flip one bit of every stored word of both banks in the middle of a cycle (no RAM
        write or read is taking place then). The ports seen now act at the next edge and
        were already counted by sample(): the word written there is skipped, and a word read
        there and flipped now gives one more expected event."""
        await FallingEdge(clk)
        self.sweeps += 1
        for bank, ram in enumerate(self.rams):
            mem = ram.u_ram.mem_q
            wr = int(ram.wr_addr_i.value) if int(ram.wr_en_i.value) else None
            rd = int(ram.rd_addr_i.value) if int(ram.rd_en_i.value) else None
            for addr in range(BANK_WORDS):
                if addr in self.flipped[bank] or addr == wr:
                    continue  # a second flip would make the word uncorrectable
                word = int(mem[addr].value)
                mem[addr].value = word ^ (1 << (addr % 64))
                self.flipped[bank].add(addr)
                self.flips += 1
                if addr == rd:
                    self.expected[(bank << BANK_SHIFT) | addr] += 1

    def sample(self, cycle):
        # The RAM's ports of this cycle act at the next edge; no read and write of one word
        # meet in one cycle.
        for bank, ram in enumerate(self.rams):
            if int(ram.rd_en_i.value):
                addr = int(ram.rd_addr_i.value)
                if addr in self.flipped[bank]:
                    self.expected[(bank << BANK_SHIFT) | addr] += 1
            if int(ram.wr_en_i.value):
                self.flipped[bank].discard(int(ram.wr_addr_i.value))


def job_of(rng, n, job_id, limit=0, base=0):
    spec = random_spec(rng, ALG_SHA256, n)
    return TreeJob(spec, job_id=job_id, src_addr=base + 0x1000 + rng.randrange(64),
                   scratch_addr=base + 0x80000 + 64 * rng.randrange(16), stack_limit=limit,
                   pair=False)


@cocotb.test()
async def test_tree_dual_evt_merge(dut):
    d = DualEnv(dut, seed=906)
    flips = BankFlips(dut)
    d.a.loop.add(flips)
    await d.start()
    rng = d.a.rng
    a, b = d.a, d.b
    ras = a.ras  # the core's RAS ports: both banks' merged events
    c0 = len(ras.corr)
    u0 = len(ras.uncorr)
    for i in range(4):
        job_a = job_of(rng, rng.randint(40, 120), 2 * i, limit=3 if i % 2 else 0)
        job_b = job_of(rng, rng.randint(40, 120), 2 * i + 1, limit=0 if i % 2 else 3,
                       base=0x100000)
        ta = cocotb.start_soon(a.run_job(job_a, kill_at_end=True))
        await a.loop.cycles(rng.randint(1, 20))
        tb = cocotb.start_soon(b.run_job(job_b, kill_at_end=True))
        for _ in range(3):
            await a.loop.cycles(rng.randint(100, 300))
            await flips.sweep(dut.clk_i)
        await ta
        await tb
    await a.loop.cycles(20)
    got = collections.Counter(addr for _, addr in ras.corr[c0:])
    want = flips.expected
    if sum(want.values()) < 100:
        a.loop.error(f"only {sum(want.values())} reads of flipped words: the test is too weak")
    lost = want - got
    extra = got - want
    if lost:
        a.loop.error(f"{sum(lost.values())} of {sum(want.values())} corrected events lost, "
                     f"e.g. word addresses {sorted(lost)[:8]}")
    if extra:
        a.loop.error(f"{sum(extra.values())} corrected events without a read of a flipped "
                     f"word, e.g. {sorted(extra)[:8]}")
    if len(ras.uncorr) != u0:
        a.loop.error(f"{len(ras.uncorr) - u0} uncorrectable events from one-bit flips")
    banks = collections.Counter(addr >> BANK_SHIFT for addr in want.elements())
    a.loop.log.info("%d sweeps, %d flips; %d reads of flipped words (bank 0: %d, bank 1: %d), "
                    "%d corrected events", flips.sweeps, flips.flips, sum(want.values()),
                    banks[0], banks[1], sum(got.values()))
    if banks[0] == 0 or banks[1] == 0:
        a.loop.error("the flipped words of one bank were never read")
    d.check()
