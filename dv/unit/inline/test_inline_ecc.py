"""Packet-buffer SECDED: a single-bit error is corrected and counted and the packet is intact;
a double-bit error poisons its beat, the packet ends DATA_ECC without digest (APPEND and
RECORD) and one error-log record is written; scrubbing runs beside the traffic."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb_inline import APPEND, BB, RECORD, ST_DATA_ECC, InlineEnv, Profile, make_beats


async def inject(env, dbl, bit_a, bit_b=0):
    dut = env.dut
    dut.inj_i.value = (1 << 17) | (dbl << 16) | (bit_a << 8) | bit_b
    for _ in range(100_000):
        await RisingEdge(dut.clk_i)
        if int(dut.inj_fired_o.value):
            break
    else:
        raise AssertionError("injection never fired")
    dut.inj_i.value = 0


@cocotb.test()
async def test_inline_ecc(dut):
    env = InlineEnv(dut, seed=31)
    await env.start()
    env.set_profile(0, Profile(mode=APPEND, alg=1))
    env.set_profile(1, Profile(mode=RECORD, alg=9))
    await ClockCycles(dut.clk_i, 3000)
    dut.scrub_i.value = (1 << 16) | 3
    for dbl, tid in ((0, 0), (1, 0), (1, 1), (0, 1)):
        await env.idle()
        corr0, unc0 = env.ecc_corr, env.ecc_uncorr
        # The first write after arming is the packet's first beat (no digest write pending).
        beats = make_beats(200, null_prob=0.1, null_beat_prob=0.0, rng=env.rng)
        inj = cocotb.start_soon(inject(env, dbl, 5, 77))
        await ClockCycles(dut.clk_i, 2)
        pkt = env.send(tid, beats=beats)
        if dbl:
            pkt.poison_beats = {0}
            pkt.expect_status = ST_DATA_ECC
            pkt.expect_digest = None
        await inj
        await env.drain()
        await env.idle()
        if dbl:
            assert env.ecc_uncorr > unc0, "no uncorrectable event"
        else:
            assert env.ecc_corr > corr0, "no correctable event"
    env.check()
    got = [r[0] for r in env.err_records]
    assert got == env.expected_records(), f"error records {got} expected {env.expected_records()}"
    # Traffic with scrubbing on.
    for _ in range(20):
        env.send(env.rng.randrange(2), env.rng.randint(0, 2000))
    await env.drain()
    await env.idle()
    env.check()
