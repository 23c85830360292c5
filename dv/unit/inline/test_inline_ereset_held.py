"""A packet is classified in the cycle the port takes its first beat, from the profile and the
engine-reset state of that cycle, also when that beat waits inside the unit through an
engine-only reset or a profile change; s_axis_tready is high only while INL_CTRL.enable is set.

The packet table is filled with short SHA-256 APPEND packets, m_axis held low; the next packets
are offered one at a time until one is held on the port: those taken wait inside the unit.
Rounds:

* engine-only reset, the engine stand-in answering (the table's hashes done before it): in the
  cut window the profiles and INL_CTRL read 0, after it their reset values (0). The output comes
  back first, so the table drains and the waiting packets reach it before software sets the
  profile and INL_CTRL again. The waiting packets leave OK with their digests; the beat held on
  the port is not taken while INL_CTRL.enable is 0 and is hashed OK once it is set;
* the same with the engine stand-in held (no job taken before the reset), the table draining
  once CTRL.enable is set, before the profile and INL_CTRL are;
* the reset request rising in the cycle after packet a's first beat is taken, packet b's first
  beat offered back to back: a leaves OK with its digest, b, taken with the request high,
  unhashed ABORTED;
* no reset: the profile of the waiting packets is disabled and then enabled with another
  algorithm; the waiting packets are hashed per the profile of their take, the held one per
  the new profile.

Every packet's beats, TUSER status and digest (hashlib) and the error-log records are checked.
"""

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, RisingEdge

from tb_inline import APPEND, BB, PKTS, ST_ABORTED, ST_OK, InlineEnv, Profile

TID = 3
SHA256 = Profile(mode=APPEND, alg=1, queue=0)
SHA3_512 = Profile(mode=APPEND, alg=11, queue=0)
# The profile registers' reset value: every field 0 (a disabled profile).
REG_RESET = Profile(enable=0, alg=0, weight=0, max_len=0)


def now():
    return get_sim_time()  # simulator steps, as the bench's transfer log


def takes(env, pkt):
    """The s_axis transfers of one packet."""
    return [t for t in env.s_takes if t[1] == pkt.serial]


async def fill_table(env):
    """PKTS short packets fill the empty packet table (m_axis held low, so none leaves)."""
    dut = env.dut
    first = env.allocs
    for _ in range(PKTS):
        env.send(TID, env.rng.randint(1, 48))
    await env.wait_sent()
    for _ in range(10_000):
        if env.allocs - first == PKTS:
            break
        await RisingEdge(dut.clk_i)
    assert env.allocs - first == PKTS, f"{env.allocs - first} entries allocated"


def short_beats(env, n):
    """n beats with no null byte, the last one 1 to BB bytes (low bytes kept)."""
    beats = [(env.rng.getrandbits(8 * BB), (1 << BB) - 1) for _ in range(n - 1)]
    return beats + [(env.rng.getrandbits(8 * BB), (1 << env.rng.randint(1, BB)) - 1)]


async def offer_waiting_and_held(env, first_beats):
    """With the table full, packets are offered one at a time: those whose first beat the port
    takes wait inside the unit (waiting); the first one with a beat not taken is held on the
    port (held), normally at its first beat. The first packet has first_beats beats, the others
    one; no null bytes. With first_beats 1 the beat held is a first beat whatever the depth of
    the unit's input."""
    waiting = []
    for i in range(8):
        p = env.send(TID, beats=short_beats(env, first_beats if i == 0 else 1))
        await ClockCycles(env.dut.clk_i, 100)
        n = len(takes(env, p))
        if n:
            waiting.append(p)
        if n < len(p.beats):
            env.dut._log.info("packets %s wait inside (beats %s), packet %d held at beat %d",
                              [w.serial for w in waiting], [len(w.beats) for w in waiting],
                              p.serial, n)
            assert waiting, "no packet was taken with the packet table full"
            return waiting, p
    raise AssertionError("the port kept taking packets with the packet table full")


async def engine_only_reset(env, req_cycles=4, cut_cycles=26):
    """The unit's view of an engine-only reset (as hce_inline_erst gives it): eng_busy from the
    request, the cut window from the port guard's acknowledge (abort pulse) until three cycles
    after the release; the CSR and queue inputs read 0 in the window and come back at their
    reset values. Returns the times of the request and of the window's opening."""
    dut = env.dut
    env.engine_halt = True
    env.engine_reset()
    t_req = now()
    dut.eng_busy_i.value = 1
    await ClockCycles(dut.clk_i, req_cycles)
    t_cut = now()
    dut.eng_cut_i.value = 1
    dut.eng_abort_i.value = 1
    dut.prof_i.value = 0
    dut.enable_i.value = 0
    dut.q_halted_i.value = 0
    await RisingEdge(dut.clk_i)
    dut.eng_abort_i.value = 0
    await ClockCycles(dut.clk_i, cut_cycles - 1)
    dut.eng_cut_i.value = 0
    dut.eng_busy_i.value = 0
    # The registers' reset values: every profile 0, INL_CTRL 0.
    env.profiles = [REG_RESET for _ in range(16)]
    return t_req, t_cut


async def software_restart(env, engine_first=10):
    """CTRL.enable, then, engine_first cycles later, the profile and INL_CTRL set again.
    Returns the time INL_CTRL was set."""
    dut = env.dut
    env.engine_halt = False
    await ClockCycles(dut.clk_i, engine_first)
    env.set_profile(TID, SHA256)
    await ClockCycles(dut.clk_i, 10)
    t_en = now()
    dut.enable_i.value = 1
    return t_en


async def reset_round(env, engine_answers):
    dut = env.dut
    env.m_ready_prob = 0.0
    env.engine_halt = not engine_answers
    first = env.serial
    await fill_table(env)
    if engine_answers:
        for _ in range(20_000):
            if set(range(first, first + PKTS)) <= env.delivered and not env.dg_jobs:
                break
            await RisingEdge(dut.clk_i)
        assert set(range(first, first + PKTS)) <= env.delivered, "table's hashes not done"
    waiting, held = await offer_waiting_and_held(env, 2 if engine_answers else 1)
    t_req, t_cut = await engine_only_reset(env)
    assert all(t[0] < t_req for p in waiting for t in takes(env, p))
    # The output comes back first, INL_CTRL still 0. Engine answering: the table drains and
    # the waiting packets enter it before software sets anything. Engine held: so they do once
    # CTRL.enable is set, before the profile and INL_CTRL are. The held beat stays on the port.
    await ClockCycles(dut.clk_i, 200)
    env.m_ready_prob = 0.8
    await ClockCycles(dut.clk_i, 800)
    t_en = await software_restart(env, engine_first=10 if engine_answers else 1500)
    await env.drain()
    await env.idle()
    # INL_CTRL.enable is seen one cycle later: no transfer from two edges after it fell (the
    # window's opening) to the edge after it rose.
    clk = env.clk_steps
    late = [t for t in env.s_takes if t_cut + 2 * clk <= t[0] <= t_en + clk]
    if late:
        env.errors.append(f"s_axis transfers (step, packet, beat, eng_busy, enable) while "
                          f"INL_CTRL.enable was 0: {late}")
    assert all(p.expect_status == ST_OK for p in waiting + [held])
    env.check()
    dut._log.info("reset round (engine %s): packets %d to %d",
                  "answering" if engine_answers else "held", first, env.serial - 1)


async def boundary_round(env):
    """The reset request rises in the cycle after packet a's first beat is taken; packet b's
    first beat is offered back to back."""
    dut = env.dut
    env.m_ready_prob = 0.0
    env.engine_halt = True
    a = env.send(TID, beats=short_beats(env, 1))
    b = env.send(TID, beats=short_beats(env, 1))
    for _ in range(1000):
        await RisingEdge(dut.clk_i)
        if takes(env, a):
            break
    # This edge is a's transfer; the request is sampled from the next one on.
    assert takes(env, a)[0][0] == now(), "packet a's transfer not seen at its edge"
    t_req, _ = await engine_only_reset(env)
    # b's first beat is taken with the request high (ABORTED), at the first edge that samples
    # it when the port takes beats back to back; one not taken by the window's end is taken
    # once INL_CTRL.enable is set again (hashed).
    tb = takes(env, b)
    dut._log.info("packet a taken at step %d, the request from %d, packet b's transfers %s",
                  takes(env, a)[0][0], t_req + env.clk_steps, tb)
    if tb:
        assert tb[0][3] == 1, f"packet b taken before the request: {tb}"
        b.expect_status = ST_ABORTED
        b.expect_digest = None
    await ClockCycles(dut.clk_i, 100)
    env.m_ready_prob = 0.8
    await ClockCycles(dut.clk_i, 100)
    await software_restart(env)
    await env.drain()
    await env.idle()
    assert a.expect_status == ST_OK
    env.check()


async def profile_round(env):
    """No reset: the waiting packets' profile is disabled, then enabled with another algorithm,
    before their first beat reaches the packet table."""
    dut = env.dut
    env.m_ready_prob = 0.0
    env.engine_halt = False
    await fill_table(env)
    waiting, held = await offer_waiting_and_held(env, 2)
    env.set_profile(TID, REG_RESET)
    await ClockCycles(dut.clk_i, 50)
    env.set_profile(TID, SHA3_512)
    t_new = now()
    # A first beat held on the port is taken once the table has room, under the new profile.
    if held not in waiting:
        env.expect(held, SHA3_512)
    await ClockCycles(dut.clk_i, 50)
    env.m_ready_prob = 0.8
    await env.drain()
    await env.idle()
    assert held in waiting or takes(env, held)[0][0] > t_new + env.clk_steps
    for p in waiting:
        assert p.expect_status == ST_OK
    env.check()


@cocotb.test()
async def test_inline_ereset_held(dut):
    env = InlineEnv(dut, seed=71, s_valid_prob=1.0)
    await env.start()
    env.set_profile(TID, SHA256)
    await ClockCycles(dut.clk_i, 3000)
    await reset_round(env, engine_answers=True)
    await reset_round(env, engine_answers=False)
    await boundary_round(env)
    env.set_profile(TID, SHA256)
    await profile_round(env)
    got = [r[0] for r in env.err_records]
    assert got == env.expected_records(), f"error records {got} expected {env.expected_records()}"
    dut._log.info("packets %d", len(env.sent))
