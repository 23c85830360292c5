"""Throughput from back-to-back CORE_BLOCK commands on 4 KiB messages: SHA-512 (target <= 88
eclk per block), dual-lane SHA-256 (<= 72 per block pair), SHAKE256 (<= 28 per rate block);
also SHA-384, SHAKE128 and SHA3-512 against the same family targets.
The figure is the mean interval between bb_taken_o pulses of consecutive blocks of one message;
results go to the log and to $BUILD_DIR/core_perf.txt. A missed target fails the test."""

import os

import cocotb

from core_env import CoreEnv

TARGETS = {"sha512": 88, "sha384": 88, "dual_sha256": 72, "shake256": 28, "shake128": 28,
           "sha3_512": 28}
# With two SHA-2 rounds per cycle (make SHA2_RPC=2): the option's targets, and single-lane
# SHA-256 per block as well.
RPC = int(os.environ.get("HCE_SHA2_RPC", "1") or "1")
if RPC == 2:
    TARGETS.update({"sha512": 48, "sha384": 48, "dual_sha256": 40, "sha256": 40})
RPC_TAG = "_r2" if RPC == 2 else ""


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
async def test_core_perf(dut):
    env = CoreEnv(dut, seed=909)
    await env.start()
    rng = env.rng
    msg = rng.randbytes(4096)
    res = [await measure(env, "sha512", lambda: env.sha2_job("sha512", msg, 1))]
    m0, m1 = rng.randbytes(4096), rng.randbytes(4096)
    res.append(await measure(env, "dual_sha256",
                             lambda: env.dual_job("sha256", m0, "sha256", m1, 2, 3)))
    res.append(await measure(env, "shake256",
                             lambda: env.keccak_job("shake256", msg, 4, 64)))
    # The other block sizes the targets name: SHA-384 (SHA-512 family) and Keccak at the
    # largest (SHAKE128, 21 words) and smallest (SHA3-512, 9 words) rates.
    res.append(await measure(env, "sha384", lambda: env.sha2_job("sha384", msg, 5)))
    res.append(await measure(env, "shake128",
                             lambda: env.keccak_job("shake128", msg, 6, 32)))
    res.append(await measure(env, "sha3_512", lambda: env.keccak_job("sha3_512", msg, 7)))
    if RPC == 2:
        res.append(await measure(env, "sha256", lambda: env.sha2_job("sha256", msg, 8)))
    lines = []
    for r in res:
        target = TARGETS[r["name"]]
        ok = r["mean"] <= target
        lines.append(f"{r['name']}: {r['blocks']} blocks, mean {r['mean']:.2f} eclk per block"
                     f"{' pair' if r['name'] == 'dual_sha256' else ''} (min {r['min']}, "
                     f"max {r['max']}), target <= {target}: {'met' if ok else 'MISSED'}")
        if not ok:
            env.loop.error(f"throughput target missed: {lines[-1]}")
    for line in lines:
        env.log.info("perf %s", line)
    out_dir = os.environ.get("BUILD_DIR", ".")
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, f"core_perf{RPC_TAG}.txt"), "w") as fh:
        fh.write("\n".join(lines) + "\n")
    env.finish()
