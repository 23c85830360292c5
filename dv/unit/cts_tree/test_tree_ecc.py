"""Node-stack SECDED: a one-bit injection into a leaf word and into a feedback word is
corrected (root right, one corrected event at the word's address); a two-bit injection into a
leaf word read for a pass (of a paired tree: one read by lane 0's message builder, one by
lane 1's, each with its exact word address as detail), into a node read for a spill burst (limit 2) and into the one-leaf
root ends the job with one cts_ctrl_err_o, ST_STACK_ECC and the RAM word address of the
uncorrectable event; after the kill the next job is right. The scrubber (enabled at the end)
skips the free entries, so the uncorrectable word the killed job left gives neither an event
nor a report, and jobs run right with the scrub on."""

import cocotb

from tree_env import ST_STACK_ECC, TreeEnv, TreeJob, random_spec
from tree_model import ALG_SHA256


async def expect_error(env, job, arm_when, tree_limit=0, what="", after_arm=None, want=None):
    """Start job, arm a two-bit injection when arm_when() holds (then call after_arm), wait
    for the error report, check it (detail want when given), kill, then check the next
    job."""
    loop = env.loop
    env.dut.tree_limit_i.value = tree_limit
    await env.wait_idle()
    env.seq.start(job)
    env.core.start(job)
    env.out.start(job)
    e0 = len(env.ctl.errs)
    u0 = len(env.ras.uncorr)
    f0 = len(env.ras.fired)
    env.ctl.start_req = job
    await loop.cycles(1)
    await loop.wait_for(arm_when, 20000, f"arm point ({what})")
    # Two equal positions would flip nothing: use distinct bits.
    a = env.rng.randrange(71)
    env.ras.arm(1, a, a + 1)
    if after_arm is not None:
        await loop.cycles(2)
        after_arm()
    await loop.wait_for(lambda: len(env.ctl.errs) > e0, 40000, f"error report ({what})")
    cycle, status, detail = env.ctl.errs[e0]
    if len(env.ras.fired) != f0 + 1:
        loop.error(f"{what}: injection fired {len(env.ras.fired) - f0} times")
    if status != ST_STACK_ECC:
        loop.error(f"{what}: status {status:#x}")
    addrs = [a for _, a in env.ras.uncorr[u0:]]
    if detail not in addrs:
        loop.error(f"{what}: detail {detail:#x}, uncorrectable events at {addrs}")
    if want is not None and detail != want:
        loop.error(f"{what}: detail {detail:#x}, the flipped word is at {want:#x}")
    loop.log.info("%s: error at word %#x (cycle %d)", what, detail, cycle)
    await loop.cycles(env.rng.randint(0, 20))
    await env.kill_job()
    if len(env.ctl.errs) != e0 + 1:
        loop.error(f"{what}: {len(env.ctl.errs) - e0} error reports")
    return detail


@cocotb.test()
async def test_tree_ecc(dut):
    env = TreeEnv(dut, seed=404)
    await env.start()
    rng = env.rng
    loop = env.loop

    # One-bit: armed before the job (first leaf word) and at the first feedback.
    for when in ("leaf", "fb"):
        spec = random_spec(rng, ALG_SHA256, 9, node_len=32)
        job = TreeJob(spec, job_id=1)
        c0 = len(env.ras.corr)
        if when == "leaf":
            env.ras.arm(0, rng.randrange(72))
            await env.run_job(job)
        else:
            task = cocotb.start_soon(env.run_job(job))
            await loop.wait_for(lambda: bool(env.core.fb_queue), 20000, "first feedback")
            env.ras.arm(0, rng.randrange(72))
            await task
        if len(env.ras.corr) == c0:
            loop.error(f"one-bit injection ({when}): no corrected event")

    # Two-bit into a leaf word: the first pass's read finds it.
    spec = random_spec(rng, ALG_SHA256, 6, node_len=24)
    await expect_error(env, TreeJob(spec, job_id=2), lambda: True, what="pass read")

    # Two-bit into the first feedback word with limit 2 on 4 leaves: the parent of leaves 0
    # and 1 is spilled at the push of leaf 3, so the spill burst reads it first.
    spec = random_spec(rng, ALG_SHA256, 4, node_len=32)
    env.seq.lat = (1, 3)
    env.core.lat = (40, 60)
    s0 = env.out.spills
    await expect_error(env, TreeJob(spec, job_id=3, stack_limit=2),
                       lambda: env.core.passes == 1 and env.seq.leaf_j == 4 and
                       not env.seq.entries and not env.seq.tmpl,
                       what="spill burst read")
    if env.out.spills == s0:
        loop.error("spill burst read: no spill burst before the error")
    env.seq.lat = (4, 30)
    env.core.lat = (1, 12)

    # Each lane's entries in a paired tree of 8 leaves (node_len 32, 4 words per slot, leaf j
    # in slot j): leaves 0 and 1 are combined on lane 0, leaves 2 and 3 on lane 1. Armed
    # before the job, the flip hits leaf 0's first word (address {0, 0}), read by lane 0's
    # builder; armed after leaf 1's last word (the sequencer held there), leaf 2's first word
    # (address {2, 0} = 16), read by lane 1's builder. The detail is that exact address.
    spec = random_spec(rng, ALG_SHA256, 8, node_len=32)
    await expect_error(env, TreeJob(spec, job_id=8, pair=True), lambda: True,
                       what="lane 0 pass read", want=0)
    spec = random_spec(rng, ALG_SHA256, 8, node_len=32)
    env.seq.hold_words = 8

    def release():
        env.seq.hold_words = None

    await expect_error(env, TreeJob(spec, job_id=9, pair=True),
                       lambda: env.seq.leaf_words_sent == 8 and env.seq.cur is None,
                       what="lane 1 pass read", after_arm=release, want=16)
    if env.core.lane_passes[1] != 1:
        loop.error(f"lane 1 pass read: lane 1 took {env.core.lane_passes[1]} passes, the "
                   f"one with the flipped leaf expected")

    # Two-bit into the one-leaf root.
    spec = random_spec(rng, ALG_SHA256, 1, node_len=32)
    await expect_error(env, TreeJob(spec, job_id=4), lambda: True, what="root read")

    # Clean jobs after the errors.
    for n in (2, 13):
        await env.run_job(TreeJob(random_spec(rng, ALG_SHA256, n), job_id=5))

    # Scrub: a two-bit word left in the RAM by a killed job is not reported: after the kill no
    # slot is live, so the scrubber skips every entry (no event, no report) for two passes.
    spec = random_spec(rng, ALG_SHA256, 3, node_len=32)
    await expect_error(env, TreeJob(spec, job_id=6), lambda: True, what="scrub setup")
    s0 = len(env.ras.scrub_reports)
    u0 = len(env.ras.uncorr)
    env.ras.scrub = (1 << 16) | 1
    await loop.cycles(2 * 64 * 8 + 40)
    if len(env.ras.scrub_reports) != s0 or len(env.ras.uncorr) != u0:
        loop.error(f"scrub of the free entries after a kill: reports "
                   f"{env.ras.scrub_reports[s0:]}, uncorrectable events {env.ras.uncorr[u0:]}")
    env.ras.scrub = 0
    # With the scrub on, jobs keep running right.
    env.ras.scrub = (1 << 16) | 3
    await env.run_job(TreeJob(random_spec(rng, ALG_SHA256, 17), job_id=7))
    env.ras.scrub = 0
    loop.check()
