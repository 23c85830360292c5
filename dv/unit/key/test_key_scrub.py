"""Scrubbing of the key store: with scrub on (interval 1) a single-bit error in a valid slot is
found, counted once (corr event) and written back (a later FETCH sees no error); a double-bit
error in a valid slot is held without a report on every pass (the report rule's model checks
scrub_valid_o in every cycle) and left in place, and reported once when the slot's zeroize
rewrites it; a slot without a key (zeroized with a double-bit word) is skipped: no event, no
report; a FETCH of a held word drops the find (test_scrub_fetch_drops); loads and FETCHes under
scrubbing return the right data."""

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
    # The double-bit word of the valid slot is held, not reported, while no FETCH reads it.
    assert env.scrub_reports == [], env.scrub_reports
    assert env.scrub_rule.held == a2, f"held find {env.scrub_rule.held}"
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
    # The zeroize's WRITE of the held word ends its content unread: one report (the no-job
    # record), and nothing afterwards.
    assert [a for _, a in env.scrub_reports] == [a2], env.scrub_reports
    n_rep = len(env.scrub_reports)
    n_evt = len(env.events)
    await env.drain(3 * DEPTH)
    assert len(env.scrub_reports) == n_rep, "report of an invalid slot"
    assert len(env.events) == n_evt, "event of an invalid slot"
    await env.step(scrub=scrub_word(0, 1))
    env.finish()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_scrub_fetch_drops(dut):
    """A double-bit word that the scrub holds and a FETCH then reads: the FETCH ends KEY_ECC
    (its job's record) and invalidates the slot; the held find is dropped, never reported."""
    env = KeyEnv(dut, seed=402)
    await env.start()
    s2 = NUM_KEYS - 1
    await load_injected(env, s2, 1, 4, 40)
    await env.step(scrub=scrub_word(1, 1))
    await env.drain(2 * DEPTH)
    a2 = s2 * SLOT_WORDS
    assert env.scrub_rule.held == a2 and env.scrub_reports == []
    env.acquire(0, 0, s2)
    env.fetch(0, 0, s2)
    env.release(0, 0)
    await env.run_until_idle()
    assert env.scrub_rule.dropped == 1 and env.scrub_rule.held is None
    await env.drain(2 * DEPTH)
    assert env.scrub_reports == [], env.scrub_reports
    await env.step(scrub=scrub_word(0, 1))
    env.finish()
