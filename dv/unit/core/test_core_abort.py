"""abort_i on one lane of a dual-lane SHA-256 pair mid-block while the other lane completes;
the aborted lane's running block must leave its chaining value unchanged (read back through a
digest copy). Also lane 0 aborted while lane 1 completes, and a SHA-512 block aborted."""

import cocotb

import hce_hash_model as model
from core_env import CoreEnv


def aborted_pair(env, keep, kill, alg_keep, alg_kill, n_keep, n_kill, abort_blk, job):
    """Both lanes run in lockstep up to block abort_blk; lane `kill` is aborted 20 cycles after
    that block was taken; lane `keep` continues alone to its digest."""
    rng = env.rng
    msg = {keep: rng.randbytes(n_keep), kill: rng.randbytes(n_kill)}
    alg = {keep: alg_keep, kill: alg_kill}
    blocks = {ln: model.sha2_pad(alg[ln], msg[ln]) for ln in (0, 1)}
    states = {ln: model.sha2_states(alg[ln], msg[ln]) for ln in (0, 1)}
    assert len(blocks[kill]) > abort_blk and len(blocks[keep]) > abort_blk + 1
    env.init(alg[0], 0b01)
    env.init(alg[1], 0b10)
    for i in range(abort_blk + 1):
        env.block(alg[0], {0: blocks[0][i], 1: blocks[1][i]})
    env.seq.add(("wait_taken", env.blocks_issued))
    env.seq.add(("delay", 20))
    env.seq.add(("abort", 1 << kill))
    for i in range(abort_blk + 1, len(blocks[keep])):
        env.block(alg[keep], {keep: blocks[keep][i]})
    exp = model.sha2_finish(alg[keep], states[keep][-1])
    assert exp == model.digest(alg[keep], msg[keep])
    env.squeeze(f"abort pair: kept lane {keep}", job, keep, alg[keep], 0, len(exp), True, exp,
                env.sha2_dig_check(alg[keep], keep, states[keep][-1]))
    # The aborted lane keeps the chaining value from before the aborted block.
    held = states[kill][abort_blk]
    held_bytes = model.sha2_state_bytes(alg[kill], held)
    env.squeeze(f"abort pair: aborted lane {kill} holds H before block {abort_blk}", job + 1,
                kill, alg[kill], 0, 32, True, held_bytes,
                env.sha2_dig_check(alg[kill], kill, held))


@cocotb.test()
async def test_core_abort(dut):
    env = CoreEnv(dut, seed=404, ready_prob=0.8, sqz_gap=0.2)
    await env.start()
    aborted_pair(env, keep=0, kill=1, alg_keep="sha256", alg_kill="sha256", n_keep=400,
                 n_kill=300, abort_blk=2, job=1)
    await env.drain()
    aborted_pair(env, keep=1, kill=0, alg_keep="sha224", alg_kill="sha256", n_keep=500,
                 n_kill=130, abort_blk=1, job=3)
    await env.drain()
    # SHA-512: abort block 1 of 3; the chaining value stays at H after block 0.
    msg = env.rng.randbytes(300)
    blocks = model.sha2_pad("sha512", msg)
    states = model.sha2_states("sha512", msg)
    env.init("sha512", 0b01)
    env.block("sha512", {0: blocks[0]})
    env.block("sha512", {0: blocks[1]})
    env.seq.add(("wait_taken", env.blocks_issued))
    env.seq.add(("delay", 30))
    env.seq.add(("abort", 0b01))
    env.seq.add(("wait_idle",))
    env.squeeze("sha512 after abort of block 1", 5, 0, "sha512", 0, 64, True,
                model.sha2_state_bytes("sha512", states[1]),
                env.sha2_dig_check("sha512", 0, states[1]))
    await env.drain()
    # The core runs a clean job afterwards.
    env.sha2_job("sha256", env.rng.randbytes(100), 6, 1)
    env.dual_job("sha256", env.rng.randbytes(70), "sha224", env.rng.randbytes(10), 7, 8)
    await env.drain()
    env.finish()
