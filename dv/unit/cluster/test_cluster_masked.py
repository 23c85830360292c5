"""Masked Keccak jobs through the cluster (make MASKED=1; the masking page, "Wait" and "Entropy
input and registers"): the descriptor's masked flag reaches the core command of lane 0's job;
every output byte is checked against hashlib / pycryptodome and the independent model, as for
an unmasked job.
  equality     SHA3-224..512, SHAKE128/256 with outputs beyond a rate block, cSHAKE with N and
               S, KMAC128/256 and KMACXOF with keys of 1 to 64 bytes, random lengths 0 to 8 KiB,
               masked and unmasked jobs mixed with SHA-2 pairs on both lanes, a reseed every 3
               permutations
  perf         masked SHAKE256 and KMAC256 on 4 KiB messages, mean block-start interval
               against the option's target (<= 80 eclk per 1088-bit rate block), unmasked
               SHAKE256 in the same build (<= 28); results in cluster_perf_masked_w<W>.txt
  timeout      seeds withheld: a masked job waits (no output, no STATUS), a SHA-256 job on lane
               1 runs meanwhile; with the time-out set the job ends ST_ENTROPY_TIMEOUT with no
               DATA word and ent_tmo_o pulses once; the next masked job runs once seeds return
  masked_only  every key request carries the job's masked flag; an unmasked KMAC or HMAC job on
               a MASKED_ONLY slot ends KEY_POLICY without a core command, a masked one runs
Runs only in a MASKED_KECCAK build."""

import os

import cocotb

from cluster_env import ClusterEnv
from cluster_codes import ST_KEY_POLICY
from hce_codes import FLAG_FIRST, FLAG_LAST, FLAG_XOF, OP_HMAC, OP_KMAC
from key_store import POL_ALL, POL_MASKED_ONLY

ST_ENTROPY_TIMEOUT = 0x11
KECCAK = ("sha3_224", "sha3_256", "sha3_384", "sha3_512", "shake128", "shake256")


def need_masked(env):
    if not env.masked_build:
        env.loop.fatal("build without MASKED_KECCAK: run make MASKED=1")


def kmac_job(env, alg, length, slot, key, out_len=None, s=b"", xof=False, masked=1):
    flags = FLAG_FIRST | FLAG_LAST | (FLAG_XOF if xof else 0)
    return env.make_job(alg, length, out_len=out_len, op=OP_KMAC, key=key, key_slot=slot, s=s,
                        flags=flags, masked=masked,
                        label=f"{'masked ' if masked else ''}KMAC{'XOF' if xof else ''} {alg} "
                        f"len {length} key {len(key)} S {len(s)} out {out_len}")


@cocotb.test()
async def test_cluster_masked_equality(dut):
    env = ClusterEnv(dut, seed=5101, watchdog_cycles=6_000_000)
    need_masked(env)
    await env.start()
    dut.reseed_perms_i.value = 3
    rng = env.rng
    keys = {}
    for slot in range(8):
        keys[slot] = rng.randbytes((1, 8, 16, 31, 32, 33, 63, 64)[slot])
        env.keys.load(slot, keys[slot])
    jobs = []
    for i, alg in enumerate(KECCAK * 3):
        length = rng.choice((0, 1, 135, 136, 137, 168, rng.randrange(8193)))
        out_len = None
        if alg.startswith("shake"):
            out_len = rng.choice((1, 32, 200, 500))
        jobs.append(env.make_job(alg, length, out_len=out_len, masked=1,
                                 label=f"masked {alg} len {length} out {out_len}"))
    for i in range(6):
        alg = ("cshake128", "cshake256")[i % 2]
        n = rng.randbytes(rng.randrange(1, 20))
        s = rng.randbytes(rng.randrange(40))
        jobs.append(env.make_job(alg, rng.randrange(600), out_len=64, n=n, s=s, masked=1,
                                 label=f"masked {alg} N {len(n)} S {len(s)}"))
    for i in range(12):
        alg = ("cshake128", "cshake256")[i % 2]
        slot = i % 8
        jobs.append(kmac_job(env, alg, rng.randrange(2000), slot, keys[slot],
                             out_len=(None, 32, 300)[i % 3], s=rng.randbytes(i * 3),
                             xof=i % 4 == 3))
    # Unmasked Keccak and SHA-256 pairs in between.
    for i in range(10):
        jobs.insert(rng.randrange(len(jobs)), env.make_job(
            rng.choice(("sha256", "sha224", "sha3_256", "shake128")), rng.randrange(700)))
    await env.run(jobs, max_cycles=5_000_000, what="masked and unmasked jobs")
    env.log.info("masked equality: %d seed words, %d waiting cycles, %d repeated words",
                 env.seeds.sent, env.seeds.wait_cycles, env.seeds.rep_pulses)
    if env.seeds.sent < 26 * 3:
        env.loop.error(f"only {env.seeds.sent} seed words taken with a reseed every 3 "
                       f"permutations")
    env.summary("masked equality")
    env.finish()


@cocotb.test()
async def test_cluster_masked_perf(dut):
    env = ClusterEnv(dut, seed=5102, out_ready_prob=1.0, rd_gap_prob=0.0, cmd_ready_prob=1.0,
                     job_gap_prob=0.0, early_prob=0.0, probe=True, watchdog_cycles=200_000)
    need_masked(env)
    await env.start()
    key = env.rng.randbytes(32)
    env.keys.load(0, key)
    w = env.beat_bytes * 8
    lines = []
    cases = [("masked shake256", env.make_job("shake256", 4096, masked=1), 80),
             ("masked kmac256", kmac_job(env, "cshake256", 4096, 0, key), 80),
             ("unmasked shake256", env.make_job("shake256", 4096), 28)]
    for name, job, target in cases:
        job.force_lane = 0
        first = len(env.probe.taken)
        await env.run([job], what=f"{name} 4 KiB")
        starts = env.probe.taken[first:]
        blocks = job.blocks()
        figure = None
        # The KMAC key block and prefix are blocks of their own, absorbed like message blocks.
        if len(starts) > 1:
            figure = (starts[-1] - starts[0]) / (len(starts) - 1)
        ok = figure is not None and figure <= target and len(starts) >= blocks
        lines.append(f"w{w} {name}: {len(starts)} block starts for {blocks} blocks, "
                     f"{'-' if figure is None else f'{figure:.2f}'} eclk per 1088-bit block "
                     f"(mean block-start interval), end-to-end "
                     f"{(job.status_cycle - job.accept_cycle) / blocks:.1f}, target <= "
                     f"{target}: {'met' if ok else 'MISSED'}")
        if not ok:
            env.loop.error(f"masked throughput: {lines[-1]}")
    for line in lines:
        env.log.info("perf %s", line)
    out_dir = os.environ.get("BUILD_DIR", ".")
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, f"cluster_perf_masked_w{w}.txt"), "w") as fh:
        fh.write("\n".join(lines) + "\n")
    env.finish()


@cocotb.test()
async def test_cluster_masked_timeout(dut):
    env = ClusterEnv(dut, seed=5103, watchdog_cycles=2_000_000, stall_limit=50_000)
    need_masked(env)
    await env.start()
    tmo_pulses = []

    class TmoProbe:
        def reset(self):
            pass

        def drive(self, cycle):
            pass

        def sample(self, cycle):
            if int(dut.ent_tmo_o.value):
                tmo_pulses.append(cycle)

    env.loop.add(TmoProbe())
    # No seed yet and no time-out: the masked job waits, an unmasked pair job on lane 1 cannot
    # run beside a Keccak job, so a SHA-256 job waits behind it in the window; nothing is
    # written by the masked job.
    env.seeds.starve = True
    job = env.make_job("sha3_256", 300, masked=1, label="masked sha3_256 starved")
    env.submit([job])
    await env.loop.cycles(3000)
    if job.status is not None or job.out:
        env.loop.error(f"starved masked job ended {job.status} with {len(job.out)} bytes")
    if env.seeds.wait_cycles < 2000:
        env.loop.error(f"rnd_wait_o high for {env.seeds.wait_cycles} of 3000 starved cycles")
    # Seeds return: the waiting job finishes with the right digest.
    env.seeds.starve = False
    await env.loop.wait_for(env.all_done, 100_000, "masked job after seeds returned")
    if job.status != 0:
        env.loop.error(f"masked job after starvation ended {job.status}")

    # Time-out: a reseed due after every permutation and seeds withheld again.
    dut.reseed_perms_i.value = 1
    dut.ent_timeout_i.value = 500
    env.seeds.starve = True
    job = env.make_job("shake256", 1000, out_len=64, masked=1, label="masked shake256 timeout")
    job.exp_status = ST_ENTROPY_TIMEOUT
    job.expected = b""
    job.layout = []
    other = env.make_job("sha256", 2000, label="sha256 beside the starved job")
    await env.run([job, other], max_cycles=200_000, what="entropy time-out")
    if job.status != ST_ENTROPY_TIMEOUT:
        env.loop.error(f"starved masked job ended {job.status:#x}, expected "
                       f"ENTROPY_TIMEOUT")
    if len(tmo_pulses) != 1:
        env.loop.error(f"ent_tmo_o pulsed {len(tmo_pulses)} times, expected once")
    # Seeds back, time-out kept: masked jobs run again.
    env.seeds.starve = False
    dut.reseed_perms_i.value = 0
    jobs = [env.make_job("shake128", 500, out_len=300, masked=1),
            env.make_job("sha3_512", 200, masked=1)]
    await env.run(jobs, what="masked jobs after the time-out")
    env.summary("masked timeout")
    env.finish()


@cocotb.test()
async def test_cluster_masked_only(dut):
    """MASKED_ONLY (key page, Policy table): every key request of a job carries the job's masked
    flag; the key-store model refuses an unmasked job on a MASKED_ONLY slot with KEY_POLICY (no
    core command, no output) and grants the masked job, whose MAC is checked."""
    env = ClusterEnv(dut, seed=5107, watchdog_cycles=2_000_000, probe=True)
    need_masked(env)
    await env.start()
    ks = env.keys
    ks.load(3, env.rng.randbytes(32), POL_ALL | POL_MASKED_ONLY)
    ks.load(5, env.rng.randbytes(17), POL_ALL)
    cases = [(3, "cshake256", 1, 0), (3, "cshake256", 0, ST_KEY_POLICY),
             (3, "cshake128", 0, ST_KEY_POLICY), (3, "cshake128", 1, 0),
             (5, "cshake256", 0, 0), (5, "cshake128", 1, 0)]
    for slot, alg, masked, status in cases:
        job = kmac_job(env, alg, env.rng.randrange(400), slot, ks.slots[slot].key,
                       out_len=32, s=b"mo", masked=masked)
        if status:
            job.exp_status = status
        start = env.loop.cycle
        n_cmds = len(env.probe.cmds)
        await env.run([job], what=job.label)
        reqs = [e for e in ks.masked_log if e[0] >= start]
        if not reqs or any(e[3] != masked for e in reqs):
            env.loop.error(f"{job.label}: request masked bits {[e[3] for e in reqs]}, "
                           f"expected {masked}")
        if status and len(env.probe.cmds) != n_cmds:
            env.loop.error(f"{job.label}: {len(env.probe.cmds) - n_cmds} core commands "
                           f"after KEY_POLICY")
        if job.status != status:
            env.loop.error(f"{job.label}: status {job.status:#x}, expected {status:#x}")
    # Without a masked job in the window the HMAC of the slot is refused too.
    job = env.make_job("sha256", 100, op=OP_HMAC, key_slot=3, label="HMAC on a MASKED_ONLY slot")
    job.exp_status = ST_KEY_POLICY
    await env.run([job], what=job.label)
    if job.status != ST_KEY_POLICY:
        env.loop.error(f"{job.label}: status {job.status:#x}, expected KEY_POLICY")
    env.summary("masked only")
