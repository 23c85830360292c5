"""Unit test of hce_cdc's entropy crossing with ENT_W = 32 and MASKED_KECCAK = 1.

Specification (masking unit page, Entropy input and registers): with ENT_W = 32 two words of
the aclk entropy port are paired on the aclk side, the first in bits 31:0, and the 64-bit word
crosses to eclk through an 8-entry asynchronous FIFO; valid/ready on both sides; both resets
are asserted together (hce_reset) and a reset discards what is in flight.

Per clock ratio:
- pairing order: random words with random gaps and random eclk stalls; every 64-bit word read
  is (word 2k) | (word 2k+1) << 32 of the words taken, in order, nothing lost or repeated;
- back-pressure: eclk ready held low while the source offers words at every aclk cycle: the
  port takes at most 17 words (8 entries of two, one waiting for its pair) and at least 16
  (the FIFO's eight entries fill), then holds ready low with the offer stable; once the reader
  runs, every word comes out in order;
- reset: both resets asserted with one word waiting for its pair and words in the FIFO: after
  the release no word from before the reset is read, eclk valid is low, and the next two words
  pair with the first in bits 31:0;
- ERR_CAUSE_ENTROPY pulses (the source spaces them eight eclk apart) give one aclk pulse each.
A cycle watchdog fails a test whose traffic stops. The other crossings' inputs are held idle.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

# (aclk period, eclk period) in ps: the reference clocks (500/400 MHz), the inverse, 1:3, 3:1.
RATIOS = [(2000, 2500), (2500, 2000), (1000, 3000), (3000, 1000)]
FIFO_WORDS = 8                    # entries of the crossing FIFO (64-bit words)
MAX_TAKEN = 2 * FIFO_WORDS + 1    # with one 32-bit word waiting for its pair
WATCHDOG = 20_000                 # aclk cycles without a transfer

# Inputs of the other crossings, held idle (valid low, ready high on the receiving sides).
IDLE_LOW = ("a_cmd_valid_i", "e_rd_cmd_valid_i", "a_rd_valid_i", "e_out_valid_i",
            "a_csr_req_valid_i", "a_key_valid_i", "e_csr_rsp_valid_i", "e_ras_valid_i",
            "a_rew_tgl_i", "a_spill_ret_i", "inj_en_i", "a_inj_lock_i", "e_ent_evt_i",
            "a_cmd_i", "e_rd_cmd_i", "a_rd_meta_i", "a_rd_data_i", "e_out_i", "a_csr_req_i",
            "a_key_i", "e_csr_rsp_i", "e_ras_i")
IDLE_HIGH = ("e_cmd_ready_i", "a_rd_cmd_ready_i", "e_rd_ready_i", "a_out_ready_i",
             "e_csr_req_ready_i", "e_key_ready_i", "a_csr_rsp_ready_i", "a_ras_ready_i")


class Bench:
    def __init__(self, dut, ratio, seed):
        self.dut = dut
        self.a_ps, self.e_ps = ratio
        self.rng = random.Random(seed)
        self.taken = []       # 32-bit words the port took, in order
        self.read = []        # 64-bit words read on the eclk side
        self.last_move = 0
        self.acycle = 0

    async def start(self):
        dut = self.dut
        for n in IDLE_LOW:
            getattr(dut, n).value = 0
        for n in IDLE_HIGH:
            getattr(dut, n).value = (1 << len(getattr(dut, n))) - 1
        dut.a_ent_valid_i.value = 0
        dut.a_ent_data_i.value = 0
        dut.e_ent_ready_i.value = 0
        dut.arst_ni.value = 1
        dut.erst_ni.value = 1
        await Timer(1, unit="ns")
        dut.arst_ni.value = 0
        dut.erst_ni.value = 0
        cocotb.start_soon(Clock(dut.aclk_i, self.a_ps, unit="ps").start())
        cocotb.start_soon(Clock(dut.eclk_i, self.e_ps, unit="ps").start())
        cocotb.start_soon(self._count())
        await self.release_reset()

    async def release_reset(self):
        dut = self.dut
        for _ in range(5):
            await RisingEdge(dut.aclk_i)
            await RisingEdge(dut.eclk_i)
        await FallingEdge(dut.aclk_i)
        dut.arst_ni.value = 1
        dut.erst_ni.value = 1
        # the common reset synchronizers of the integration release each domain a few cycles
        # later; the FIFO's own synchronizers need their flops' worth of cycles
        for _ in range(8):
            await RisingEdge(dut.aclk_i)
            await RisingEdge(dut.eclk_i)

    async def _count(self):
        while True:
            await RisingEdge(self.dut.aclk_i)
            self.acycle += 1
            assert self.acycle - self.last_move < WATCHDOG, \
                f"watchdog: no entropy transfer for {WATCHDOG} aclk cycles"

    async def writer(self, words, gap):
        """Offer each word at aclk's falling edge, held until taken; gap: chance of an idle
        cycle between offers."""
        dut = self.dut
        idx = 0
        offered = False
        while idx < len(words):
            await FallingEdge(dut.aclk_i)
            if not offered:
                if self.rng.random() >= gap:
                    dut.a_ent_valid_i.value = 1
                    dut.a_ent_data_i.value = words[idx]
                    offered = True
                else:
                    dut.a_ent_valid_i.value = 0
                    dut.a_ent_data_i.value = self.rng.getrandbits(32)
            await ReadOnly()
            if offered and int(dut.a_ent_ready_o.value):
                self.taken.append(words[idx])
                self.last_move = self.acycle
                idx += 1
                offered = False
        await FallingEdge(dut.aclk_i)
        dut.a_ent_valid_i.value = 0

    async def reader(self, count, stall):
        """Take count 64-bit words at eclk's falling edge with random stalls; valid and data
        must stay while not taken."""
        dut = self.dut
        got = 0
        held = None
        while got < count:
            await FallingEdge(dut.eclk_i)
            rdy = 1 if self.rng.random() >= stall else 0
            dut.e_ent_ready_i.value = rdy
            await ReadOnly()
            v = int(dut.e_ent_valid_o.value)
            d = int(dut.e_ent_data_o.value) if v else None
            if held is not None:
                assert v and d == held, \
                    f"eclk valid dropped or data changed while not taken (held {held:#018x})"
            if v and rdy:
                self.read.append(d)
                self.last_move = self.acycle
                got += 1
                held = None
            elif v:
                held = d
        await FallingEdge(dut.eclk_i)
        dut.e_ent_ready_i.value = 0

    def check_pairs(self, taken, read, what):
        assert len(taken) == 2 * len(read), \
            f"{what}: {len(taken)} words taken, {len(read)} 64-bit words read"
        for k, got in enumerate(read):
            want = taken[2 * k] | (taken[2 * k + 1] << 32)
            assert got == want, (f"{what}: 64-bit word {k} is {got:#018x}, expected {want:#018x} "
                                 f"(word {2 * k} in bits 31:0, word {2 * k + 1} in 63:32)")


async def run_random(dut, ratio, seed):
    b = Bench(dut, ratio, seed)
    await b.start()
    n = 400
    words = [b.rng.getrandbits(32) for _ in range(2 * n)]
    for gap, stall in ((0.0, 0.0), (0.5, 0.3), (0.1, 0.8), (0.8, 0.1)):
        b.taken.clear()
        b.read.clear()
        wr = cocotb.start_soon(b.writer(words[:n // 2 * 2], gap))
        await b.reader(n // 2, stall)
        await wr
        b.check_pairs(b.taken, b.read, f"ratio {ratio} gap {gap} stall {stall}")
    dut._log.info("ratio %s: pairing order checked over %d words", ratio, 4 * (n // 2 * 2))


async def run_backpressure(dut, ratio, seed):
    b = Bench(dut, ratio, seed)
    await b.start()
    words = [b.rng.getrandbits(32) for _ in range(60)]
    wr = cocotb.start_soon(b.writer(words, 0.0))
    # eclk ready stays low: the port must fill the FIFO and then refuse
    for _ in range(40 * FIFO_WORDS):
        await RisingEdge(dut.aclk_i)
        b.last_move = b.acycle
    n_taken = len(b.taken)
    assert 2 * FIFO_WORDS <= n_taken <= MAX_TAKEN, \
        (f"ratio {ratio}: the port took {n_taken} words with eclk ready low; "
         f"{2 * FIFO_WORDS} to {MAX_TAKEN} expected")
    await ReadOnly()
    assert int(dut.a_ent_valid_i.value) and not int(dut.a_ent_ready_o.value), \
        f"ratio {ratio}: with the FIFO full the offer must wait with ready low"
    assert int(dut.e_ent_valid_o.value), f"ratio {ratio}: eclk valid low with the FIFO full"
    first = int(dut.e_ent_data_o.value)
    assert first == words[0] | (words[1] << 32), \
        f"ratio {ratio}: head word {first:#018x}, expected the first two words paired"
    await b.reader(len(words) // 2, 0.2)
    await wr
    b.check_pairs(b.taken, b.read, f"ratio {ratio} back-pressure")
    dut._log.info("ratio %s: %d words taken against a stalled reader", ratio, n_taken)


async def run_reset(dut, ratio, seed):
    b = Bench(dut, ratio, seed)
    await b.start()
    # five words in: two 64-bit words in the FIFO, one waiting for its pair
    pre = [b.rng.getrandbits(32) for _ in range(5)]
    await b.writer(pre, 0.0)
    for _ in range(20):
        await RisingEdge(dut.aclk_i)
    await FallingEdge(dut.aclk_i)
    dut.arst_ni.value = 0
    dut.erst_ni.value = 0
    await b.release_reset()
    await ReadOnly()
    assert not int(dut.e_ent_valid_o.value), \
        f"ratio {ratio}: eclk valid high after the reset: a word from before it is offered"
    b.taken.clear()
    b.read.clear()
    post = [b.rng.getrandbits(32) for _ in range(2 * 20)]
    wr = cocotb.start_soon(b.writer(post, 0.3))
    await b.reader(20, 0.3)
    await wr
    b.check_pairs(b.taken, b.read, f"ratio {ratio} after the reset")
    for _ in range(50):
        await RisingEdge(dut.eclk_i)
    await ReadOnly()
    assert not int(dut.e_ent_valid_o.value), f"ratio {ratio}: a word left after the reset"
    # reset with an idle port and resumed at once: pairing starts again at bits 31:0
    await FallingEdge(dut.aclk_i)
    dut.arst_ni.value = 0
    dut.erst_ni.value = 0
    await b.release_reset()
    b.taken.clear()
    b.read.clear()
    post = [b.rng.getrandbits(32) for _ in range(8)]
    wr = cocotb.start_soon(b.writer(post, 0.0))
    await b.reader(4, 0.0)
    await wr
    b.check_pairs(b.taken, b.read, f"ratio {ratio} after an idle reset")


async def run_events(dut, ratio, seed):
    b = Bench(dut, ratio, seed)
    await b.start()
    seen = {"n": 0}

    async def count_a():
        while True:
            await RisingEdge(dut.aclk_i)
            await ReadOnly()
            if int(dut.a_ent_evt_o.value):
                seen["n"] += 1

    mon = cocotb.start_soon(count_a())
    sent = 0
    for _ in range(30):
        await FallingEdge(dut.eclk_i)
        dut.e_ent_evt_i.value = 1
        await FallingEdge(dut.eclk_i)
        dut.e_ent_evt_i.value = 0
        sent += 1
        for _ in range(7 + b.rng.randrange(20)):    # the source spaces them 8 eclk apart
            await FallingEdge(dut.eclk_i)
        b.last_move = b.acycle
    for _ in range(40):
        await RisingEdge(dut.aclk_i)
    mon.cancel()
    assert seen["n"] == sent, f"ratio {ratio}: {sent} eclk event pulses gave {seen['n']} aclk"


RATIO_IDS = {ratio: r for r, ratio in enumerate(RATIOS)}


@cocotb.test()
@cocotb.parametrize(ratio=RATIOS)
async def test_cdc_ent_pairing(dut, ratio):
    """Pairing order with random gaps and stalls."""
    await run_random(dut, ratio, 1000 + RATIO_IDS[ratio])


@cocotb.test()
@cocotb.parametrize(ratio=RATIOS)
async def test_cdc_ent_backpressure(dut, ratio):
    """17 words at most against a stalled reader, then every word in order."""
    await run_backpressure(dut, ratio, 2000 + RATIO_IDS[ratio])


@cocotb.test()
@cocotb.parametrize(ratio=RATIOS)
async def test_cdc_ent_reset(dut, ratio):
    """Both resets with a half pair and a filled FIFO: nothing from before the reset leaves."""
    await run_reset(dut, ratio, 3000 + RATIO_IDS[ratio])


@cocotb.test()
@cocotb.parametrize(ratio=RATIOS[:2])
async def test_cdc_ent_events(dut, ratio):
    """ERR_CAUSE_ENTROPY pulses cross one for one (the reference clocks and their inverse:
    the source's eight-eclk spacing is specified for those)."""
    await run_events(dut, ratio, 4000 + RATIO_IDS[ratio])
