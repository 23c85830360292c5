"""CHAIN jobs through the cluster (the interface contract, "Descriptor rules" and "Pass sequence
in the controller"): the prefix midstate is made as software makes it, by a HASH part with
first set and last clear over P bytes (P a multiple of the block, 0 included); then a CHAIN job
on that context slot. Expected results from hashlib / pycryptodome over prefix || T_i
(chain_tree_ref). Every algorithm but cSHAKE, random templates, counter offsets and widths (a
second counter, counter over feedback), feedback lengths up to the digest, 1 to 40 steps,
outputs truncated or (SHAKE) beyond a rate block; SHA-224/256 chains on both lanes at once.
The lockstep figure: two SHA-256 chains of 15 steps on one core (both lanes), eclk per step and
the share of CORE_BLOCK commands that carry both lanes, written to
cluster_chain_perf_w<AXI_DATA_W>.txt in the build folder (architecture budget 72 eclk per paired
step). An abort in the middle of a chain ends it ABORTED with no output and the lane clean."""

import os

import cocotb
import hce_hash_model as model

from chain_tree_ref import chain_params, chain_result
from cluster_env import ClusterEnv
from cluster_job import FEAT_CHAIN, ClusterJob
from hce_codes import FLAG_FIRST, FLAG_LAST, OP_CHAIN, ST_ABORTED

ALGS = ("sha256", "sha224", "sha512", "sha384", "sha512_256", "sha3_256", "sha3_512",
        "shake128", "shake256")


def max_template(alg):
    bsz = model.block_bytes(alg)
    if model.is_keccak(alg):
        return bsz - 1
    return bsz - (9 if bsz == 64 else 17)


def make_chain(env, alg, slot, steps=None, prefix_blocks=None, out_len=None, label=None):
    """A prefix part and the CHAIN job on its context, with random parameters."""
    rng = env.rng
    bsz = model.block_bytes(alg)
    pblocks = rng.randrange(3) if prefix_blocks is None else prefix_blocks
    prefix = rng.randbytes(pblocks * bsz)
    tlen = rng.randrange(8, max_template(alg) + 1)
    tmpl = rng.randbytes(tlen)
    digest = model.digest_bytes(alg)
    width = rng.randrange(1, 5)
    ctr_off0 = rng.randrange(tlen - width + 1)
    ctr_off1 = 0xFF if rng.random() < 0.5 else rng.randrange(tlen - width + 1)
    fb_len = rng.randrange(1, min(digest, tlen) + 1)
    fb_off = rng.randrange(tlen - fb_len + 1)
    steps = rng.randrange(1, 41) if steps is None else steps
    ctr_start = rng.getrandbits(32)
    if out_len is None:
        out_len = rng.choice((digest, rng.randrange(1, digest + 1)))
        if model.is_xof(alg) and rng.random() < 0.3:
            out_len = rng.randrange(digest, 3 * bsz)
    exp = chain_result(alg, prefix, tmpl, steps, ctr_off0, ctr_off1, width, fb_off, fb_len,
                       ctr_start, out_len)
    tag = label or f"CHAIN {alg} P {len(prefix)} T {tlen} steps {steps} ctr {ctr_off0}/" \
        f"{ctr_off1}x{width} fb {fb_off}+{fb_len} out {out_len}"
    pre = ClusterJob(alg, prefix, 0, flags=FLAG_FIRST, expected=b"", slot=slot,
                     label=f"{tag}: prefix")
    job = ClusterJob(alg, b"", out_len, op=OP_CHAIN, flags=FLAG_FIRST | FLAG_LAST,
                     expected=exp, slot=slot, tmpl=tmpl, after=pre, label=tag,
                     params=chain_params(steps, ctr_off0, ctr_off1, width, fb_off, fb_len,
                                         ctr_start))
    return pre, job


@cocotb.test()
async def test_cluster_chain(dut):
    env = ClusterEnv(dut, seed=4409, watchdog_cycles=4_000_000, probe=True)
    await env.start()
    if not int(dut.features_o.value) & FEAT_CHAIN:
        env.loop.fatal("build without CHAIN: run make full")
    rng = env.rng

    # Every algorithm, one at a time, then mixed.
    for i, alg in enumerate(ALGS):
        for k in range(3):
            pre, job = make_chain(env, alg, slot=i, steps=(1, 2, None)[k])
            await env.run([pre, job], what=job.label)
    jobs = []
    for i in range(16):
        pre, job = make_chain(env, rng.choice(ALGS), slot=16 + i)
        jobs += [pre, job]
    await env.run(jobs, what="mixed chains")

    # SHA-224/256 chains on both lanes at once.
    jobs = []
    for i in range(8):
        pre, job = make_chain(env, ("sha256", "sha224")[i % 2], slot=40 + i)
        pre.force_lane = job.force_lane = i % 2
        jobs += [pre, job]
    await env.run(jobs, what="chains on both lanes")

    # Lockstep figure: two SHA-256 chains of 15 steps, one per lane, started together.
    env.sb.ready_prob = 1.0
    env.resp.cmd_ready_prob = 1.0
    env.resp.gap_prob = [0.0, 0.0]
    pairs = []
    for ln in (0, 1):
        pre, job = make_chain(env, "sha256", slot=50 + ln, steps=15, prefix_blocks=1,
                              out_len=32, label=f"perf chain lane {ln}")
        pre.force_lane = job.force_lane = ln
        pairs.append((pre, job))
    await env.run([p for p, _ in pairs], what="perf prefixes")
    start = env.loop.cycle
    await env.run([j for _, j in pairs], what="perf chains")
    first = min(j.accept_cycle for _, j in pairs)
    last = max(j.status_cycle for _, j in pairs)
    blocks = env.probe.blocks_since(start)
    paired = sum(1 for _, m in blocks if m == 3)
    per_step = (last - first) / 15
    line = (f"chain w{len(dut.rd0_data_i)} two SHA-256 chains of 15 steps on one core: "
            f"{per_step:.1f} eclk per paired step (accept to last STATUS {last - first}), "
            f"{paired} of {len(blocks)} CORE_BLOCK commands with both lanes; architecture "
            f"budget 72 eclk per paired step")
    env.log.info(line)
    path = os.path.join(os.environ.get("BUILD_DIR", "."),
                        f"cluster_chain_perf_w{len(dut.rd0_data_i)}.txt")
    with open(path, "w") as f:
        f.write(line + "\n")
    env.sb.ready_prob = 0.8
    env.resp.cmd_ready_prob = 0.8
    env.resp.gap_prob = [0.3, 0.3]

    # An abort in the middle of a chain: ABORTED, no DATA; the next chain on the lane is right.
    for i, alg in enumerate(("sha256", "sha512", "shake256", "sha224")):
        pre, job = make_chain(env, alg, slot=56 + i, steps=30)
        await env.run([pre], what=f"{job.label}: prefix")
        job.exp_status = ST_ABORTED
        env.submit([job])
        await env.loop.wait_for(lambda job=job: job.accept_cycle is not None, 10_000,
                                "chain accepted")
        await env.loop.cycles(300 + 97 * i)
        env.abort(job.lane)
        await env.loop.wait_for(env.all_done, 100_000, "aborted chain")
        pre2, job2 = make_chain(env, alg, slot=60 + i)
        await env.run([pre2, job2], what=f"{job2.label} after an abort")
    env.summary("chain")
    env.finish()
