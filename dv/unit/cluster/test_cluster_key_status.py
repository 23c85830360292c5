"""Key use of HMAC and KMAC jobs that end before any pass (the interface contract, "Key use in
the cluster"): an ACQUIRE per job at acceptance; a non-OK answer (KEY_EMPTY, KEY_POLICY,
KEY_ZEROIZED for a pending slot) ends the job with that status, before any core command, with
no DATA word, no FETCH, no RELEASE and no context request; an abort while the answer is due
ends the job ABORTED and an OK answer that arrives after it is released; a zeroize of the held
slot (key_kill_i) ends the job KEY_ZEROIZED with the hold released, also mid-block and during
the HMAC outer pass (after its opad FETCH), with no DATA word; a key beat with err ends the job
KEY_ECC (and the invalidated slot answers KEY_EMPTY next). Runs with the HMAC and KMAC
functions in the build (make full); HASH jobs on the other lane are unaffected."""

import cocotb

from cluster_codes import (KEY_REQ_ACQUIRE, KEY_REQ_FETCH, KEY_REQ_RELEASE, ST_KEY_ECC,
                           ST_KEY_EMPTY, ST_KEY_POLICY, ST_KEY_ZEROIZED)
from cluster_env import ClusterEnv
from cluster_job import FEAT_HMAC, FEAT_KMAC
from hce_codes import ALG_CODE, OP_HMAC, OP_KMAC, ST_ABORTED
from key_store import POL_ALL, POL_HMAC_SHA256, POL_KMAC128


def check_keys(env, jobs, what):
    ks = env.keys
    if ks.holders():
        env.loop.error(f"{what}: lanes {ks.holders()} still hold a key slot")
    for job in jobs:
        if not job.mac:
            continue
        acq = [e for e in ks.log if e[1] == KEY_REQ_ACQUIRE and e[0] >= job.accept_cycle and
               e[0] <= job.status_cycle and e[2] == job.lane]
        # The lane's next job may send its ACQUIRE before this job's STATUS word leaves.
        if not acq:
            env.loop.error(f"{job.label}: no ACQUIRE between acceptance and STATUS")
            continue
        _, _, lane, slot, jop, alg = acq[0]
        if slot != job.key_slot or jop != job.op or alg != ALG_CODE[job.alg]:
            env.loop.error(f"{job.label}: ACQUIRE slot {slot} op {jop} alg {alg}, expected "
                           f"slot {job.key_slot} op {job.op} alg {ALG_CODE[job.alg]}")


@cocotb.test()
async def test_cluster_key_status(dut):
    env = ClusterEnv(dut, seed=2203, watchdog_cycles=400_000, probe=True)
    await env.start()
    feats = int(dut.features_o.value)
    if not feats & FEAT_HMAC or not feats & FEAT_KMAC:
        env.loop.fatal("build without HMAC and KMAC: run make full")
    ks = env.keys
    mk = env.make_job
    ks.load(1, env.rng.randbytes(32), POL_ALL)
    ks.load(2, env.rng.randbytes(20), POL_KMAC128)
    ks.load(3, env.rng.randbytes(64), POL_HMAC_SHA256)
    ks.load(4, env.rng.randbytes(16), POL_ALL)
    ks.slots[4].pending = True  # a zeroize waits for another holder

    # Each failing job alone: no core command, no read beyond the sequencer's, no DATA.
    cases = [(OP_HMAC, "sha256", 0, ST_KEY_EMPTY), (OP_HMAC, "sha512", 3, ST_KEY_POLICY),
             (OP_HMAC, "sha384", 2, ST_KEY_POLICY), (OP_KMAC, "cshake256", 2, ST_KEY_POLICY),
             (OP_KMAC, "cshake128", 5, ST_KEY_EMPTY), (OP_HMAC, "sha224", 4, ST_KEY_ZEROIZED),
             (OP_KMAC, "cshake128", 4, ST_KEY_ZEROIZED), (OP_HMAC, "sha512_256", 9,
                                                          ST_KEY_EMPTY)]
    for op, alg, slot, status in cases:
        job = mk(alg, env.rng.randrange(200), op=op, key_slot=slot,
                 s=b"cust" if op == OP_KMAC else b"",
                 label=f"op {op} {alg} slot {slot} expects {status:#x}")
        job.exp_status = status
        start = env.loop.cycle
        n_cmds = len(env.probe.cmds)
        await env.run([job], what=job.label)
        if len(env.probe.cmds) != n_cmds:
            env.loop.error(f"{job.label}: {len(env.probe.cmds) - n_cmds} core commands "
                           f"(none expected)")
        reqs = [e for e in ks.log if e[0] >= start]
        if [e[1] for e in reqs] != [KEY_REQ_ACQUIRE]:
            env.loop.error(f"{job.label}: key requests {[e[1] for e in reqs]}, expected one "
                           f"ACQUIRE")
        check_keys(env, [job], job.label)
    if env.ctx.log:
        env.loop.error(f"{len(env.ctx.log)} context requests")

    # Mixed with HASH jobs on the other lane (SHA-256 pairs) and between 64-bit jobs.
    jobs = []
    for i in range(24):
        op, alg, slot, status = cases[i % len(cases)]
        job = mk(alg, env.rng.randrange(300), op=op, key_slot=slot,
                 label=f"mixed {i}: op {op} {alg} slot {slot}")
        job.exp_status = status
        jobs.append(job)
        jobs.append(mk(("sha256", "sha224", "sha512", "sha3_256")[i % 4],
                       env.rng.randrange(400)))
    await env.run(jobs, what="failing keys between HASH jobs")
    check_keys(env, jobs, "mixed")

    # Abort while the answer is due: ABORTED; an OK answer is released afterwards, no FETCH.
    ks.max_delay = 12
    for i in range(8):
        lane_alg = ("cshake128", "cshake256")[i % 2]
        job = mk(lane_alg, 64, op=OP_KMAC, key_slot=1, label=f"abort before the answer {i}")
        job.exp_status = ST_ABORTED
        start = env.loop.cycle

        def hook(cycle, lane, slot, status, env=env):
            env.abort(lane)
        ks.on_acquire = hook
        await env.run([job], what=job.label)
        ks.on_acquire = None
        ops = [e[1] for e in ks.log if e[0] >= start]
        if ops != [KEY_REQ_ACQUIRE, KEY_REQ_RELEASE]:
            env.loop.error(f"{job.label}: key requests {ops}, expected ACQUIRE, RELEASE")
    ks.max_delay = 5

    # Zeroize of the held slot once the job holds it: KEY_ZEROIZED, RELEASE, the slot cleared.
    for i in range(6):
        alg = ("cshake128", "cshake256", "cshake128")[i % 3]
        ks.load(6, env.rng.randbytes(24 + i), POL_ALL)
        gen = ks.slots[6].gen
        job = mk(alg, 100 + 50 * i, op=OP_KMAC, key_slot=6, s=b"S" * i,
                 label=f"zeroize while held {i}")
        job.exp_status = ST_KEY_ZEROIZED
        start = env.loop.cycle

        def zhook(cycle, lane, slot, status, env=env):
            env.keys.zeroize(slot)
        ks.on_acquire = zhook
        await env.run([job], what=job.label)
        ks.on_acquire = None
        ops = [e[1] for e in ks.log if e[0] >= start]
        if ops[0] != KEY_REQ_ACQUIRE or ops[-1] != KEY_REQ_RELEASE or \
                any(o not in (KEY_REQ_FETCH,) for o in ops[1:-1]):
            env.loop.error(f"{job.label}: key requests {ops}")
        if ks.slots[6].valid or ks.slots[6].gen == gen:
            env.loop.error(f"{job.label}: the slot was not cleared after the release")
    # Zeroize mid-block and during the HMAC outer pass (its opad FETCH): KEY_ZEROIZED, no DATA.
    for i, alg in enumerate(("sha256", "sha512", "sha224", "sha384")):
        ks.load(7, env.rng.randbytes(20 + 10 * i), POL_ALL)
        job = mk(alg, 1500 + 300 * i, op=OP_HMAC, key_slot=7, key=ks.slots[7].key,
                 label=f"HMAC zeroize {'in the outer pass' if i % 2 else 'mid-block'} {i}")
        job.exp_status = ST_KEY_ZEROIZED
        fetches = []

        def fhook(cycle, lane, slot, env=env, fetches=fetches, outer=i % 2):
            fetches.append(cycle)
            if outer and len(fetches) == 2:
                env.keys.zeroize(slot)
        ks.on_fetch = fhook
        env.submit([job])
        if not i % 2:
            await env.loop.wait_for(lambda job=job: job.accept_cycle is not None, 10_000,
                                    "HMAC accepted")
            await env.loop.cycles(400 + 50 * i)
            ks.zeroize(7)
        await env.loop.wait_for(env.all_done, 100_000, job.label)
        ks.on_fetch = None
        if i % 2 and len(fetches) != 2:
            env.loop.error(f"{job.label}: {len(fetches)} FETCHes, expected 2")
    # An uncorrectable key word (the FETCH beat with err): KEY_ECC, no DATA; the store has
    # invalidated the slot, so the next job on it ends KEY_EMPTY.
    for i, (op, alg) in enumerate(((OP_HMAC, "sha256"), (OP_KMAC, "cshake256"),
                                   (OP_HMAC, "sha512"))):
        ks.load(8, env.rng.randbytes(40), POL_ALL)
        ks.slots[8].ecc_word = i % 3
        job = mk(alg, 300, op=op, key_slot=8, label=f"key ECC in word {i % 3} {alg}")
        job.exp_status = ST_KEY_ECC
        await env.run([job], what=job.label)
        job2 = mk(alg, 50, op=op, key_slot=8, label=f"after key ECC {alg}")
        job2.exp_status = ST_KEY_EMPTY
        await env.run([job2], what=job2.label)
    check_keys(env, [], "end")
    env.summary("key status")
    env.finish()
