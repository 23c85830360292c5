"""TREE jobs through the cluster (the interface contract, "Descriptor rules" and "Pass sequence
in the controller"): the prefix midstate is made by a HASH part with first set and last clear
over P bytes; the TREE job on that slot reduces leaf_count leaves (the source) with the
template to the root of the left-balanced tree of RFC 6962 section 2.1. Expected roots from
hashlib / pycryptodome over prefix || T (chain_tree_ref). Every algorithm but cSHAKE, random
templates with the children, height and index at random offsets (or none), node lengths up to
the digest, 1 to 200 leaves (a single leaf is its own root, sent by the tree sequencer), the
on-chip stack large enough that nothing spills; then on-chip limits of 2 to 5 entries
(stack_limit or tree_limit_i) so that entries spill through the output register (whole
bursts, written into the test memory as the write DMA would) and return as spill reads (held,
as the read DMA holds them, until that many spill bursts are out). A TREE job runs on lane 0
with lane 1 idle. An abort mid-tree (with and without spills) ends it ABORTED with no output,
a double-bit node-stack flip ends it STACK_ECC with no output, and the next tree is right."""

import cocotb
import hce_hash_model as model

from chain_tree_ref import tree_params, tree_root
from cluster_env import ClusterEnv
from cluster_job import FEAT_TREE, ClusterJob
from cluster_codes import ST_STACK_ECC
from hce_codes import FLAG_FIRST, FLAG_LAST, OP_TREE, ST_ABORTED

ALGS = ("sha256", "sha224", "sha512", "sha384", "sha512_224", "sha3_256", "sha3_384",
        "shake128", "shake256")


def max_template(alg):
    bsz = model.block_bytes(alg)
    if model.is_keccak(alg):
        return bsz - 1
    return 2 * bsz - (9 if bsz == 64 else 17)


def make_tree(env, alg, slot, leaves=None, node_len=None, label=None, stack_limit=0):
    rng = env.rng
    bsz = model.block_bytes(alg)
    prefix = rng.randbytes(rng.randrange(3) * bsz)
    digest = model.digest_bytes(alg)
    nl = node_len or rng.choice((digest, rng.randrange(1, digest + 1)))
    tmax = max_template(alg)
    tlen = rng.randrange(min(2 * nl + 5, tmax), tmax + 1)
    tmpl = rng.randbytes(tlen)
    child_off = rng.randrange(tlen - 2 * nl + 1)
    height_off = 0xFF if rng.random() < 0.3 else rng.randrange(tlen)
    index_off = 0xFF if rng.random() < 0.3 or tlen < 4 else rng.randrange(tlen - 3)
    n = leaves or rng.randrange(1, 201)
    leaf_list = [rng.randbytes(nl) for _ in range(n)]
    root = tree_root(alg, prefix, tmpl, leaf_list, nl, child_off, height_off, index_off)
    tag = label or f"TREE {alg} P {len(prefix)} T {tlen} leaves {n} node {nl} child " \
        f"{child_off} height {height_off} index {index_off} limit {stack_limit}"
    scratch = env.scratch(16)
    pre = ClusterJob(alg, prefix, 0, flags=FLAG_FIRST, expected=b"", slot=slot,
                     label=f"{tag}: prefix")
    job = ClusterJob(alg, b"".join(leaf_list), nl, op=OP_TREE, flags=FLAG_FIRST | FLAG_LAST,
                     expected=root, slot=slot, tmpl=tmpl, after=pre, label=tag,
                     params=tree_params(n, child_off, height_off, index_off, nl, stack_limit,
                                        scratch))
    return pre, job


@cocotb.test()
async def test_cluster_tree(dut):
    env = ClusterEnv(dut, seed=5501, watchdog_cycles=6_000_000)
    await env.start()
    if not int(dut.features_o.value) & FEAT_TREE:
        env.loop.fatal("build without TREE: run make full")
    rng = env.rng
    for i, alg in enumerate(ALGS):
        for k, n in enumerate((1, 2, 3, None)):
            pre, job = make_tree(env, alg, slot=(4 * i + k) % 64, leaves=n)
            await env.run([pre, job], what=job.label)
    # Powers of two and one past them, mixed with HASH jobs on the other lane.
    jobs = []
    for i, n in enumerate((4, 5, 8, 9, 16, 17, 31, 32, 33, 64, 65)):
        pre, job = make_tree(env, rng.choice(ALGS), slot=40 + i, leaves=n)
        jobs += [pre, job, env.make_job(rng.choice(("sha256", "sha224")), rng.randrange(300))]
    await env.run(jobs, what="tree sizes around powers of two")
    # Spill: an on-chip limit of 2 to 4 entries (the descriptor's stack_limit, or the core's
    # EREG_TREE_LIMIT), so the oldest entries go to the scratch buffer as spill bursts through
    # the output register and come back as spill reads.
    for i, (lim, reg) in enumerate(((2, 0), (3, 0), (4, 0), (0, 2), (0, 3), (5, 3))):
        alg = ALGS[i % len(ALGS)]
        dut.tree_limit_i.value = reg
        pre, job = make_tree(env, alg, slot=20 + i, leaves=rng.randrange(40, 160),
                             stack_limit=lim)
        await env.run([pre, job], what=job.label)
        if not job.spill_words or not job.spill_reads:
            env.loop.error(f"{job.label}: {job.spill_words} spill words, {job.spill_reads} "
                           f"spill reads (the limit should make it spill)")
    dut.tree_limit_i.value = 0
    for i, alg in enumerate(("sha256", "sha512", "shake256")):
        pre, job = make_tree(env, alg, slot=56 + i, leaves=150, stack_limit=(0, 3, 2)[i])
        await env.run([pre], what=f"{job.label}: prefix")
        job.exp_status = ST_ABORTED
        env.submit([job])
        await env.loop.wait_for(lambda job=job: job.accept_cycle is not None, 10_000,
                                "tree accepted")
        await env.loop.cycles(500 + 211 * i)
        env.abort(0)
        await env.loop.wait_for(env.all_done, 200_000, "aborted tree")
        pre2, job2 = make_tree(env, alg, slot=60 + i)
        await env.run([pre2, job2], what=f"{job2.label} after an abort")
    # A double-bit flip in a node-stack word (stack_inj_i): the tree sequencer reports
    # STACK_ECC (detail: the RAM word address) through cts_ctrl_err_o; the controller ends the
    # job with it, no DATA word; the next tree is right.
    for i, alg in enumerate(("sha256", "sha3_256")):
        pre, job = make_tree(env, alg, slot=62 + i, leaves=120)
        await env.run([pre], what=f"{job.label}: prefix")
        job.exp_status = ST_STACK_ECC
        job.detail_mask = 0
        env.submit([job])
        await env.loop.wait_for(lambda job=job: job.accept_cycle is not None, 10_000,
                                "tree accepted")
        await env.loop.cycles(200 + 100 * i)
        dut.stack_inj_dbl_i.value = 1
        dut.stack_inj_bit_a_i.value = 3
        dut.stack_inj_bit_b_i.value = 17
        dut.stack_inj_arm_i.value = 1
        await env.loop.wait_for(lambda: int(dut.stack_inj_fired_o.value) == 1, 20_000,
                                "node-stack injection fired")
        dut.stack_inj_arm_i.value = 0
        await env.loop.wait_for(env.all_done, 200_000, job.label)
        pre2, job2 = make_tree(env, alg, slot=60 + i)
        await env.run([pre2, job2], what=f"{job2.label} after a node-stack error")
    env.summary("tree")
    env.finish()
