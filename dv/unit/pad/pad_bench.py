"""Set-up and comparison helpers shared by the padding-unit tests."""

import random

from pad_env import PadEnv
from pad_frames import block_bytes
from tb_cycle_loop import CycleLoop


async def start_bench(dut, seed, watchdog_cycles=3_000_000, **knobs):
    """Clock, reset, environment. knobs: seq_gap, key_gap, hold_rate, take_max."""
    rng = random.Random(seed)
    loop = CycleLoop(dut, dut.clk_i, dut.rst_ni, watchdog_cycles=watchdog_cycles)
    env = loop.add(PadEnv(dut, loop, rng, **knobs))
    await loop.start()
    await loop.reset(cycles=4)
    return loop, env, rng


def first_diff(a, b):
    for i, (x, y) in enumerate(zip(a, b)):
        if x != y:
            return i
    return min(len(a), len(b))


def check_stream(loop, job, expected, final_part=True):
    """The blocks of a job against the expected padded stream: bytes, block count and the
    final flag (on the last block of a final part only)."""
    got = job.stream()
    ok = True
    if got != expected:
        i = first_diff(got, expected)
        loop.error(f"{job.describe()}: stream of {len(got)} bytes, expected {len(expected)}; "
                   f"first difference at byte {i}: got {got[i:i + 8].hex()} expected "
                   f"{expected[i:i + 8].hex()}")
        ok = False
    n = len(expected) // block_bytes(job.alg)
    want = [0] * n
    if final_part and n:
        want[-1] = 1
    if job.finals() != want and ok:
        loop.error(f"{job.describe()}: final flags {job.finals()}, expected {want}")
        ok = False
    return ok


def check_equal(loop, what, got, want):
    if got != want:
        loop.error(f"{what}: got {got.hex() if isinstance(got, bytes) else got}, expected "
                   f"{want.hex() if isinstance(want, bytes) else want}")
        return False
    return True


def near_boundaries(size, blocks, spread=9):
    """Every length within spread bytes of a multiple of size, for 0..blocks multiples."""
    out = set()
    for k in range(blocks + 1):
        for d in range(-spread, spread + 1):
            if k * size + d >= 0:
                out.add(k * size + d)
    return sorted(out)
