"""Release of a kept CHAIN midstate (cluster page, Kept midstate and Release of the kept
midstate): a SHA-384/512 or Keccak CHAIN job that ends normally keeps its midstate in the
core's midstate store for the next CHAIN job of its slot; the store is zeroed once that
midstate is released. The bench reads the store (the core's hce_core_mid words) after:
- a CHAIN job: the store holds its midstate (not zero) right after its STATUS word, and a
  resident CHAIN job of the same slot and algorithm (its successor) runs from it, right;
- the job ends without a successor: after MID_RELEASE_IDLE (256) idle cycles without an offer
  the store is zero;
- eviction by a SHA-256 HASH job on lane 1 (its own CORE_CLEAR zeroes only its half) and by a
  non-final HASH part (saves its context, sends no CORE_CLEAR): the store is zero once the
  evicting job has been accepted (and at its end), and the evicting job's result is right;
- a kill (abort) of the successor before its first command: the store is zero once the lanes
  are idle.
Every prefix is one or two blocks long, so no kept midstate is zero (an empty Keccak prefix
leaves the zero state). Expected results from hashlib / pycryptodome (chain_tree_ref, the
scoreboard)."""

import cocotb

from cluster_env import ClusterEnv
from cluster_job import FEAT_CHAIN, ClusterJob
from hce_codes import FLAG_FIRST, ST_ABORTED
from tb_cycle_loop import reader
from test_cluster_chain import make_chain

MID_RELEASE_IDLE = 256


class MidStore:
    def __init__(self, dut):
        self.r_words = reader(dut.u_cluster.u_core.u_mid.word_q)

    def zero(self):
        return self.r_words() == 0


@cocotb.test()
async def test_cluster_mid_zero(dut):
    env = ClusterEnv(dut, seed=4413, watchdog_cycles=2_000_000)
    await env.start()
    if not int(dut.features_o.value) & FEAT_CHAIN:
        env.loop.fatal("build without CHAIN: run make full")
    err = env.loop.error
    store = MidStore(dut)

    for i, alg in enumerate(("sha512", "shake256", "sha384", "sha3_256")):
        slot = 2 * i
        # A CHAIN job keeps its midstate; its resident successor runs from it.
        pre, job = make_chain(env, alg, slot=slot, steps=3, prefix_blocks=1)
        await env.run([pre, job], what=f"{alg}: prefix and CHAIN")
        if store.zero():
            err(f"{alg}: the midstate store is zero after a CHAIN job (nothing kept)")
        succ = ClusterJob(alg, b"", job.out_field, op=job.op, flags=job.flags,
                          expected=job.expected, slot=slot, tmpl=job.tmpl, params=job.params,
                          resident=1, label=f"{alg}: resident successor")
        await env.run([succ], what=succ.label)
        if store.zero():
            err(f"{alg}: nothing kept after the resident successor")
        # No successor: zero after the idle count.
        await env.loop.cycles(MID_RELEASE_IDLE + 16)
        if not store.zero():
            err(f"{alg}: the midstate store is not zero {MID_RELEASE_IDLE + 16} idle cycles "
                f"after the last CHAIN job")

        # Eviction by a SHA-256 job on lane 1 (its clear zeroes only half 1).
        pre, job = make_chain(env, alg, slot=slot + 1, steps=2,
                              prefix_blocks=2)
        await env.run([pre, job], what=f"{alg}: CHAIN to keep")
        if store.zero():
            err(f"{alg}: nothing kept before the eviction")
        ev = env.make_job("sha256", env.rng.randrange(1, 200))
        ev.force_lane = 1
        await env.run([ev], what=f"{alg}: SHA-256 on lane 1 after the CHAIN")
        if not store.zero():
            err(f"{alg}: the midstate store is not zero after a SHA-256 job on lane 1 evicted "
                f"the kept midstate")

        # Eviction by a non-final HASH part (no CORE_CLEAR of its own).
        pre, job = make_chain(env, alg, slot=slot + 1, steps=2,
                              prefix_blocks=2)
        await env.run([pre, job], what=f"{alg}: CHAIN to keep")
        part = ClusterJob(alg, env.rng.randbytes(3 * 136), 0, flags=FLAG_FIRST, expected=b"",
                          slot=40 + i, label=f"{alg}: non-final part after the CHAIN")
        await env.run([part], what=part.label)
        if not store.zero():
            err(f"{alg}: the midstate store is not zero after a non-final part evicted the "
                f"kept midstate")

        # The resident successor aborted at its accept: zero once the lanes are idle.
        pre, job = make_chain(env, alg, slot=slot + 1, steps=2,
                              prefix_blocks=2)
        await env.run([pre, job], what=f"{alg}: CHAIN to keep")
        ab = ClusterJob(alg, b"", job.out_field, op=job.op, flags=job.flags,
                        expected=job.expected, slot=slot + 1, tmpl=job.tmpl, params=job.params,
                        resident=1, label=f"{alg}: resident successor aborted")
        ab.exp_status = ST_ABORTED
        env.submit([ab])
        await env.loop.wait_for(lambda: ab.accept_cycle is not None, 20000, "accept")
        env.abort(0)
        await env.loop.wait_for(env.all_done, 100000, "aborted successor")
        await env.loop.cycles(8)
        if not store.zero():
            err(f"{alg}: the midstate store is not zero after the successor's abort")
    env.finish()
