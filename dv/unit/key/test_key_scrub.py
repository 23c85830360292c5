"""Scrubbing of the key store: with scrub on (interval 1) a single-bit error in a valid slot is
found, counted once (corr event) and written back (a later FETCH sees no error); a double-bit
error in a valid slot is reported on scrub_valid_o with its word address on every pass and
left in place; a slot without a key (zeroized with a double-bit word) is skipped: no event, no
report; loads and FETCHes under scrubbing return the right data."""

import cocotb

from key_tb import DEPTH, NUM_KEYS, SLOT_WORDS, KeyEnv, inj_word, scrub_word
from test_key_ecc import load_injected


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_scrub(dut):
    env = KeyEnv(dut, seed=401)
    await env.start()
    s1, s2 = 0, NUM_KEYS - 1
    await load_injected(env, s1, 0, 9)
    await load_injected(env, s2, 1, 4, 40)
    await env.step(scrub=scrub_word(1, 1))
    await env.drain(3 * DEPTH)
    a1, a2 = s1 * SLOT_WORDS, s2 * SLOT_WORDS
    corr = [e for e in env.events if e[1]]
    assert [e[3] for e in corr] == [a1], f"corrected events {corr}"
    reports = [a for _, a in env.scrub_reports]
    assert reports and set(reports) == {a2} and len(reports) >= 2, reports
    # The repaired word reads clean; the bad word stays bad.
    env.ram_err[a1] = 0
    env.acquire(0, 0, s1)
    env.fetch(0, 0, s1)
    env.release(0, 0)
    await env.run_until_idle()
    # Zeroize s2 with a double-bit flip in its first word: the slot holds no key, so its words
    # are skipped.
    env.inj_kind = 2
    env.zeroize(s2)
    while env.loads:
        await env.step(inj=inj_word(1, 1, 6, 7))
    await env.step(inj=0)
    await env.drain(3)
    n_rep = len(env.scrub_reports)
    n_evt = len(env.events)
    await env.drain(3 * DEPTH)
    assert len(env.scrub_reports) == n_rep, "report of an invalid slot"
    assert len(env.events) == n_evt, "event of an invalid slot"
    await env.step(scrub=scrub_word(0, 1))
    env.finish()
