"""Reorder-buffer SECDED: single-bit errors injected into written beats are corrected (data
intact, one corrected event each); double-bit errors poison the beat's output and the rest of the
command with bus_err clear (uncorrectable event each).
"""

import cocotb

from tb_rdma import AXI_DATA_W, BB, NUM_STREAMS, RdmaEnv, small_config

# Code-word width of the buffer word (data plus the stored bus-error bit) under Hsiao SECDED.
DATA_BITS = AXI_DATA_W + 1
CHECK_BITS = next(r for r in range(2, 12) if (1 << (r - 1)) >= DATA_BITS + r)
CODE_W = DATA_BITS + CHECK_BITS


def length_sampler(rng):
    return rng.randint(1, 1500) if rng.random() < 0.8 else rng.randint(1, 2 * BB)


@cocotb.test()
async def test_rdma_ecc(dut):
    env = RdmaEnv(dut, seed=0x5EED_0003, ar_ready_p=0.9, lat=(3, 40), gap_p=0.1)
    await env.start()
    env.out_ready_p = [0.8] * NUM_STREAMS
    n = 60 if small_config() else 120
    cmds = env.random_layout(n, list(range(NUM_STREAMS)), length_sampler)
    plan = {"sgl": 0, "dbl": 0, "wait": 40}

    def on_cycle(e):
        if e.inj is not None or e.drv is None or not e.drv.accepted:
            return
        plan["wait"] -= 1
        if plan["wait"] > 0:
            return
        plan["wait"] = e.rng.randint(20, 120)
        if e.rng.random() < 0.5:
            e.arm(0, e.rng.randrange(CODE_W))
            plan["sgl"] += 1
        else:
            a, b = e.rng.sample(range(CODE_W), 2)
            e.arm(1, a, b)
            plan["dbl"] += 1

    await env.run(cmds, max_cycles=300_000, on_cycle=on_cycle)
    dbl = len(env.sb.ecc_dbl_beats)
    dut._log.info("commands %d, beats %d, injections fired %d (single %d, double %d), corrected "
                  "events %d, uncorrectable events %d, poisoned beats %d", len(cmds),
                  env.sb.beats, env.inj_fired, env.inj_fired_sgl, dbl, env.corr_events,
                  env.uncorr_events, env.sb.poisoned)
    assert env.inj_fired_sgl > 0 and dbl > 0, "both error kinds must be exercised"
    assert env.corr_events == env.inj_fired_sgl, "one corrected event per single-bit error"
    assert env.uncorr_events == dbl, "one uncorrectable event per double-bit error"
