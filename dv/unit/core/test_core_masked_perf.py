"""Masked Keccak throughput at the core bench (make MASKED=1 perf): back-to-back CORE_BLOCK
commands of 4 KiB messages, masked SHAKE256 and KMAC256 (target <= 80 eclk per 1088-bit rate
block) with seed words always offered and no reseed, then masked SHAKE256 with a reseed every
16 permutations (the same target), and unmasked SHAKE256 in the masked build (target <= 28).
Figure: mean interval between bb_taken_o pulses of consecutive blocks of one message; results
go to the log and to $BUILD_DIR/core_perf_masked.txt. A missed target fails the test."""

import os

import cocotb

from masked_env import MaskedCoreEnv


async def measure(env, name, build):
    first = env.seq.taken_count
    build()
    await env.drain(what=f"{name} 4 KiB")
    cycles = env.seq.taken_cycles[first:]
    steps = [b - a for a, b in zip(cycles, cycles[1:])]
    mean = sum(steps) / len(steps) if steps else float("inf")
    return {"name": name, "blocks": len(cycles), "mean": mean,
            "max": max(steps) if steps else None, "min": min(steps) if steps else None}


@cocotb.test()
async def test_core_masked_perf(dut):
    env = MaskedCoreEnv(dut, seed=919)
    await env.start()
    rng = env.rng
    msg = rng.randbytes(4096)
    key = rng.randbytes(32)
    res = []
    env.next_masked = True
    res.append((await measure(env, "masked_shake256",
                              lambda: env.keccak_job("shake256", msg, 1, 64)), 80))
    res.append((await measure(env, "masked_kmac256",
                              lambda: env.kmac_job(256, key, msg, 2, 64)), 80))
    env.dut.reseed_perms_i.value = 16
    res.append((await measure(env, "masked_shake256_reseed16",
                              lambda: env.keccak_job("shake256", msg, 3, 64)), 80))
    env.next_masked = False
    res.append((await measure(env, "unmasked_shake256",
                              lambda: env.keccak_job("shake256", msg, 4, 64)), 28))
    lines = []
    for r, target in res:
        ok = r["mean"] <= target
        lines.append(f"{r['name']}: {r['blocks']} blocks, mean {r['mean']:.2f} eclk per block "
                     f"(min {r['min']}, max {r['max']}), target <= {target}: "
                     f"{'met' if ok else 'MISSED'}")
        if not ok:
            env.loop.error(f"throughput target missed: {lines[-1]}")
    lines.append("fresh bits: 1600 per masked round (N cycle) and 1600 per permutation start "
                 "(refresh): 40000 per permutation")
    for line in lines:
        env.log.info("perf %s", line)
    out_dir = os.environ.get("BUILD_DIR", ".")
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "core_perf_masked.txt"), "w") as fh:
        fh.write("\n".join(lines) + "\n")
    env.finish()
