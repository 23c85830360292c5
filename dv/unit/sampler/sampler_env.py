"""Driver, monitor and scoreboard of the rejection-sampler unit bench.

The driver plays the squeeze unit and the cluster controller: it starts a job, offers the XOF
stream of hashlib's SHAKE as 64-bit words (back to back, with random gaps, or at the core's
cadence of one rate block per 28 cycles), keeps offering the words of the chunks a controller
would already have issued after full_o (the rest of the block and one more block), and ends the
job once the sampler is idle. The monitor collects the output words and the kept count of every
word at the compare row (cover bins); the scoreboard compares the bytes with the model.
"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import hce_sample_model as m

# hce_out_word_t bit positions (LSB first): detail 16, status 8, spill_hdr, spill, burst_end,
# nbytes 4, data 64, job_id 4, kind.
OW_BURST_END = 26
OW_NBYTES = 27
OW_DATA = 31
OW_JOB = 95
OW_KIND = 99
BURST_WORDS = 8
CYCLE_BLOCK = 28  # core cadence: one rate block per 28 eclk
MAX_KEPT = {4: 16, 8: 8, 12: 6, 16: 4, 24: 3}
GRP_CODE = {0: 4, 1: 8, 2: 12, 3: 16, 4: 24}

# Kept-count bins of all tests of the run: {g: {count: hits}}
COVER = {g: {n: 0 for n in range(MAX_KEPT[g] + 1)} for g in MAX_KEPT}


class SamplerEnv:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.job_id = 0

    async def start_clock_and_reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
        for sig in (dut.start_i, dut.end_i, dut.kill_i, dut.in_valid_i, dut.out_ready_i):
            sig.value = 0
        dut.job_id_i.value = 0
        dut.params_i.value = 0
        dut.in_data_i.value = 0
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def _sample_cover(self):
        dut = self.dut
        if int(dut.s2_valid_q.value) and int(dut.s2_adv.value) and not int(dut.flush.value):
            g = GRP_CODE[int(dut.grp_q.value)]
            COVER[g][int(dut.word_cnt.value)] += 1

    async def run_job(self, alg, seed, g, w, q, n, cb, cmap=m.MAP_NONE, in_gap=0.0,
                      out_stall=0.0, cadence=False, kill_at=None, log=None):
        """Runs one job; returns (output bytes, stats). kill_at: cycle of the kill (None)."""
        dut = self.dut
        rng = self.rng
        rate = m.RATE[alg]
        words_per_block = rate // 8
        need = m.blocks_needed(alg, seed, g, w, q, n, cmap)
        stream = m._xof(alg)(seed).digest(rate * (need + 2))
        words = [int.from_bytes(stream[i:i + 8], "little") for i in range(0, len(stream), 8)]
        self.job_id = (self.job_id + 1) % 16
        job_id = self.job_id

        await FallingEdge(dut.clk_i)
        dut.start_i.value = 1
        dut.job_id_i.value = job_id
        dut.params_i.value = m.params_word(g, w, q, n, cb, cmap)
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 0

        out = bytearray()
        bursts = []
        cur_burst = 0
        idx = 0
        stop_idx = len(words)  # words offered: set once full_o is seen
        cycle = 0
        stalls = 0
        first_cycle = None
        last_out_cycle = None
        killed = False
        offered = False
        while True:
            if kill_at is not None and cycle >= kill_at:
                killed = True
            dut.kill_i.value = 1 if killed else 0
            # Input: one word per cycle unless a gap (random or the cadence's idle cycles).
            if not offered and idx < stop_idx:
                if cadence:
                    blk, pos = divmod(cycle - (first_cycle or 0), CYCLE_BLOCK)
                    want = idx < (blk * words_per_block + min(pos + 1, words_per_block))
                else:
                    want = rng.random() >= in_gap
                offered = want or first_cycle is None and cadence
            dut.in_valid_i.value = 1 if offered else 0
            dut.in_data_i.value = words[idx] if offered else rng.getrandbits(64)
            out_ready = rng.random() >= out_stall
            dut.out_ready_i.value = 1 if out_ready else 0
            await ReadOnly()
            self._sample_cover()
            if offered and int(dut.in_ready_o.value):
                if first_cycle is None:
                    first_cycle = cycle
                idx += 1
                offered = False
            elif offered and not int(dut.full_o.value):
                stalls += 1
            if int(dut.full_o.value) and stop_idx == len(words):
                # The controller stops after the chunks it has issued: this block and one more.
                stop_idx = min(len(words), (idx // words_per_block + 2) * words_per_block)
            if int(dut.out_valid_o.value) and out_ready:
                assert not killed, "output word offered in a kill cycle"
                word = int(dut.out_o.value)
                assert (word >> OW_KIND) & 1 == 0
                assert (word >> OW_JOB) & 0xF == job_id, "word of another job id"
                nb = (word >> OW_NBYTES) & 0xF
                data = (word >> OW_DATA) & ((1 << 64) - 1)
                out += data.to_bytes(8, "little")[:nb]
                assert data >> (8 * nb) == 0, "bytes past the count not zero"
                cur_burst += 1
                last_out_cycle = cycle
                if (word >> OW_BURST_END) & 1:
                    bursts.append(cur_burst)
                    cur_burst = 0
            await FallingEdge(dut.clk_i)
            cycle += 1
            done_in = idx >= stop_idx or killed
            if done_in and not offered and int(dut.idle_o.value):
                if killed or len(out) >= n * cb:
                    break
            if cycle >= 20000:
                raise AssertionError(
                    f"sampler job does not finish: in {idx}/{stop_idx} of {len(words)}, out "
                    f"{len(out)}/{n * cb}, idle {dut.idle_o.value}, full {dut.full_o.value}, "
                    f"fill {dut.u_pack.fill_q.value}, all_in {dut.u_pack.all_in_q.value}, "
                    f"in_cnt {dut.u_pack.in_cnt_q.value}, rem {dut.rem_q.value}")
        dut.in_valid_i.value = 0
        dut.end_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.end_i.value = 0
        dut.kill_i.value = 0
        stats = {"stalls": stalls, "bursts": bursts, "cycles": (last_out_cycle or 0) -
                 (first_cycle or 0) + 1, "words_in": idx, "blocks": need}
        if not killed:
            assert cur_burst == 0, "last word without burst_end"
            assert all(1 <= b <= BURST_WORDS for b in bursts), f"burst lengths {bursts}"
            assert int(dut.full_o.value) == 0  # job ended
        return bytes(out), stats

    async def check_job(self, alg, seed, g, w, q, n, cb, cmap=m.MAP_NONE, **kw):
        got, stats = await self.run_job(alg, seed, g, w, q, n, cb, cmap, **kw)
        exp = m.sample_bytes(alg, seed, g, w, q, n, cb, cmap)
        assert got == exp, (f"{alg} g={g} w={w} q={q} n={n} cb={cb} map={cmap}: "
                            f"{len(got)} bytes, first difference at "
                            f"{next((i for i in range(min(len(got), len(exp))) if got[i] != exp[i]), None)}")
        return stats


RNG_SEED = 22


async def new_env(dut, salt):
    """Clock, reset and an environment with its own random stream per test."""
    import random
    env = SamplerEnv(dut, random.Random(RNG_SEED * 1000 + salt))
    await env.start_clock_and_reset()
    return env
