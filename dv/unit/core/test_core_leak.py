"""Fixed-versus-random leakage test of masked KMAC256 at the core bench (make MASKED=1 leak;
doc/units/masking, Leakage test). 2,000 runs, each a masked KMAC256 job with the same
customization string, message and output length; the key (32 bytes) is one fixed key in the
fixed set and a fresh random key in the random set (the set drawn per run); block-buffer words
are written as two fresh random shares; the PRNG reseeds every job (reseed every three
permutations) from random seed words. LeakProbe reads every bit of both share banks, both
block-buffer shares and the DOM register outputs at the named samples and forms the bank
transitions; Welch's t of the two sets must lie within +-4.5 for every bit of every
observation. Every job's MAC is checked against the reference model and pycryptodome.
The largest |t| per observation goes to the log and to $BUILD_DIR/leak.txt."""

import os
import random

import cocotb

from leak_probe import LeakProbe
from leak_stats import BitCounter, max_t
from masked_env import MaskedCoreEnv

RUNS = int(os.environ.get("HCE_LEAK_RUNS", "2000"))
T_LIMIT = 4.5
WIDTH = {"b0": 1600, "b1": 1600, "bb0": 1344, "bb1": 1344, "q0": 1600, "q1": 1600}


@cocotb.test()
async def test_core_leak(dut):
    env = MaskedCoreEnv(dut, seed=4242, reseed_perms=3, watchdog_cycles=400 * RUNS + 100_000)
    await env.start()
    probe = env.loop.add(LeakProbe(env.loop, dut))
    pick = random.Random(4243)
    data_rng = random.Random(4244)
    fixed_key = data_rng.randbytes(32)
    msg = data_rng.randbytes(16)
    custom = b"leakage"
    counters = ({}, {})
    for run in range(RUNS):
        rand_set = pick.random() < 0.5
        key = data_rng.randbytes(32) if rand_set else fixed_key
        probe.new_run()
        env.next_masked = True
        env.kmac_job(256, key, msg, run % 16, 32, custom)
        await env.drain(max_cycles=5000, what=f"leakage run {run}")
        obs = probe.new_run()
        if len(obs) != 18:
            env.loop.error(f"run {run}: {len(obs)} observations sampled, expected 18")
            break
        for name, value in obs.items():
            counters[rand_set].setdefault(name, BitCounter()).add(value)
    lines = []
    failed = []
    for name in sorted(counters[0]):
        width = WIDTH[name.rsplit("_", 1)[1]]
        t, bit, nbits = max_t(counters[0][name], counters[1][name], width)
        ok = abs(t) <= T_LIMIT
        lines.append(f"{name}: {nbits} bits, max |t| {abs(t):.2f} at bit {bit}"
                     f"{'' if ok else ' EXCEEDS 4.5'}")
        if not ok:
            failed.append(name)
    n0 = counters[0][next(iter(counters[0]))].n if counters[0] else 0
    n1 = counters[1][next(iter(counters[1]))].n if counters[1] else 0
    lines.insert(0, f"fixed-versus-random masked KMAC256: {n0} fixed and {n1} random runs, "
                    f"limit |t| <= {T_LIMIT}")
    for line in lines:
        env.log.info("leak %s", line)
    out_dir = os.environ.get("BUILD_DIR", ".")
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "leak.txt"), "w") as fh:
        fh.write("\n".join(lines) + "\n")
    if n0 + n1 < RUNS:
        env.loop.error(f"only {n0 + n1} of {RUNS} runs sampled")
    if failed:
        env.loop.error(f"Welch's t beyond +-{T_LIMIT}: {', '.join(failed)}")
    env.finish()
