"""Scrub in an idle store: a single-bit error injected into a saved word is found and repaired
(one corr event for it over two full passes, then a restore reads it clean); a double-bit
error gives an uncorr event on every pass, is left in place, does not invalidate the slot and
is held without a report (the report rule's model checks scrub_uncorr_o in every cycle), and
the next restore reads it uncorrectable, invalidates the slot and drops the held find; a held
word that a WRITE replaces is reported once, and a held word whose slot is invalidated is
reported at its next scrub read. The
scrub is off after reset: no event while idle. Only valid slots are scrubbed (the result of a
scrub read of a slot that is not valid is dropped), so every test here makes its slots valid
with a set_valid WRITE first. User traffic while the scrub runs keeps its full rate
(test_ctx_perf) and its data (test_ctx_random)."""

import cocotb

from ctx_tb import (
    DEPTH,
    NUM_CONTEXTS,
    OP_READ,
    OP_WRITE,
    SLOT_WORDS,
    CtxEnv,
    Req,
    addr_of,
    inj_word,
    scrub_word,
)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_scrub_repair(dut):
    env = CtxEnv(dut, seed=51)
    await env.start()
    slot = 2 % NUM_CONTEXTS
    env.save(0, slot)
    await env.run_until_idle()
    env.inject_next_write(0, 33)
    env.push(0, Req(OP_WRITE, slot, 5, 0, 0xFEED_F00D))
    await env.run_until_idle()
    env.inject_next_write(1, 2, 70)
    env.push(0, Req(OP_WRITE, slot, 7, 0, 0xBAD))
    await env.run_until_idle()
    a5, a7 = addr_of(slot, 5), addr_of(slot, 7)
    assert [a for _, a in env.inj_hits] == [a5, a7]
    # Scrub off: nothing happens.
    await env.drain(2 * DEPTH // 8 + 20)
    assert not env.scrub_evts
    # Two full passes at interval 1 (DEPTH reads each, every cycle free).
    await env.step(scrub=scrub_word(1, 1))
    await env.drain(2 * DEPTH + 20)
    await env.step(scrub=0)
    await env.drain(10)
    env.scrub_on = False
    corr = [a for _, a, c, u in env.scrub_evts if c]
    unc = [a for _, a, c, u in env.scrub_evts if u]
    assert corr == [a5], f"corrected scrub events {corr}"
    assert unc == [a7, a7], f"uncorrectable scrub events {unc}"
    # The double-bit word of a valid slot is held, not reported, while no restore reads it.
    assert env.scrub_unc_seen == [], f"scrub reports {env.scrub_unc_seen}"
    assert env.scrub_rule.held == a7, f"held find {env.scrub_rule.held}"
    assert env.valid[slot] == 1 and not env.inval_pulses, "the scrub invalidated the slot"
    # The model takes the repair as done: a restore must read word 5 clean. Its READ of word 7
    # drops the held find: the job's CTX_ECC is the word's one record.
    env.mem[a5] = (env.mem[a5][0], 0)
    env.restore(0, slot, words=[5, 6, 7, 0])
    await env.run_until_idle()
    assert env.valid[slot] == 0 and [s for _, s in env.inval_pulses] == [slot]
    assert env.scrub_rule.dropped == 1 and env.scrub_rule.held is None
    # Another pass: the slot is not valid, so nothing is reported.
    env.scrub_on = True
    await env.step(scrub=scrub_word(1, 1))
    await env.drain(DEPTH + 20)
    await env.step(scrub=0)
    await env.drain(10)
    env.scrub_on = False
    assert env.scrub_unc_seen == [], f"scrub reports {env.scrub_unc_seen}"
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_scrub_held_rewritten(dut):
    """A double-bit word that the scrub holds and a save then overwrites is reported once (the
    no-job record) when the WRITE replaces it; a second double-bit word found while it is held
    is left and held on the next pass; after its slot is invalidated by the register, the next
    scrub read finds it dead and reports it."""
    env = CtxEnv(dut, seed=54)
    await env.start()
    slot = 1 % NUM_CONTEXTS
    slot2 = (slot + 1) % NUM_CONTEXTS
    env.save(0, slot)
    env.save(0, slot2)
    await env.run_until_idle()
    env.inject_next_write(1, 3, 9)
    env.push(0, Req(OP_WRITE, slot, 9, 0, 0x9999))
    await env.run_until_idle()
    env.inject_next_write(1, 4, 10)
    env.push(0, Req(OP_WRITE, slot2, 11, 0, 0xBBBB))
    await env.run_until_idle()
    a9, b11 = addr_of(slot, 9), addr_of(slot2, 11)
    await env.step(scrub=scrub_word(1, 1))
    await env.drain(DEPTH + 20)
    assert env.scrub_rule.held == a9 and env.scrub_rule.left >= 1, "first find not held"
    assert env.scrub_unc_seen == []
    # Overwrite the held word: one report of it.
    env.push(0, Req(OP_WRITE, slot, 9, 0, 0x1234))
    await env.run_until_idle()
    await env.drain(DEPTH + 20)
    assert env.scrub_unc_seen == [a9], f"scrub reports {env.scrub_unc_seen}"
    assert env.scrub_rule.held == b11, f"held find {env.scrub_rule.held}"
    # Invalidate the second slot by the register: the next scrub read of the word reports it.
    await env.step(csr_slot=slot2)
    await env.drain(DEPTH + 20)
    await env.step(scrub=0)
    await env.drain(10)
    env.scrub_on = False
    assert env.scrub_unc_seen == [a9, b11], f"scrub reports {env.scrub_unc_seen}"
    assert env.scrub_rule.held is None
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_scrub_interval(dut):
    """At interval 4 a pass over the RAM takes 4 x DEPTH cycles: the injected error is found
    in the pass window and not before its address comes up."""
    env = CtxEnv(dut, seed=52)
    await env.start()
    slot = NUM_CONTEXTS - 1
    env.push(0, Req(OP_WRITE, slot, 0, 1, 0x1))
    await env.run_until_idle()
    env.inject_next_write(0, 1)
    env.push(0, Req(OP_WRITE, slot, 63, 0, 0x77))
    await env.run_until_idle()
    a = addr_of(slot, 63)
    t0 = env.cycle
    await env.step(scrub=scrub_word(1, 4))
    while not env.scrub_evts:
        await env.step()
        assert env.cycle - t0 < 4 * DEPTH + 50, "scrub did not reach the word"
    t = env.scrub_evts[0][0] - t0
    assert env.scrub_evts[0][1] == a
    assert 4 * (a - 8) <= t <= 4 * a + 16, f"word {a} scrubbed after {t} cycles"
    await env.step(scrub=0)
    await env.drain(10)
    env.scrub_on = False
    env.mem[a] = (env.mem[a][0], 0)
    env.restore(0, slot, words=[63])
    await env.run_until_idle()
    env.finish()


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_scrub_under_traffic(dut):
    """Scrub at interval 1 while every port reads and writes the words the scrub is about to
    reach, a third of the writes with a single-bit injection: corrected scrub results meet user
    writes of their word (the write-back must be dropped) and user reads in the write-back's
    cycle. The scrub position (u_scrub.rd_ptr_q) only steers the traffic; every check is on the
    ports and the model."""
    env = CtxEnv(dut, seed=53)
    rng = env.rng
    await env.start()
    for slot in range(NUM_CONTEXTS):
        env.push(slot % env.n, Req(OP_WRITE, slot, 0, 1, slot))
    await env.run_until_idle()
    await env.step(scrub=scrub_word(1, 1))
    stale = 0
    writes_at = {}
    for n in range(12000 if DEPTH > 1024 else 6000):
        ptr = int(dut.u_scrub.rd_ptr_q.value)
        for p in range(env.n):
            if env.cur[p] is None and not env.queues[p] and rng.random() < 0.6:
                a = (ptr + rng.randint(-2, 5)) % DEPTH
                slot, w = divmod(a, SLOT_WORDS)
                if rng.random() < 0.5:
                    if env.inj_plan is None and rng.random() < 0.35:
                        env.inject_next_write(0, rng.randrange(72))
                    env.push(p, Req(OP_WRITE, slot, w, 0, rng.getrandbits(64)))
                else:
                    env.push(p, Req(OP_READ, slot, w))
        await env.step()
        for a in env.taken_writes.get(env.cycle - 1, []):
            writes_at.setdefault(a, []).append(env.cycle - 1)
    await env.run_until_idle()
    await env.step(scrub=0)
    await env.drain(10)
    for t, a, c, u in env.scrub_evts:
        if c and any(t - 2 <= w <= t + 3 for w in writes_at.get(a, [])):
            stale += 1
    dut._log.info(
        f"scrub events {len(env.scrub_evts)}, near a user write {stale}, injections "
        f"{len(env.inj_hits)}, repaired seen {env.repaired}"
    )
    assert stale > 5, "too few corrected scrub results next to a user write"
    # Every word the test wrote reads back right (a word whose error the scrub may have
    # repaired is accepted with or without corr: the scrub flag of the model stays set).
    touched = sorted(writes_at)
    for i, a in enumerate(touched):
        slot, w = divmod(a, SLOT_WORDS)
        env.push(i % env.n, Req(OP_READ, slot, w))
    await env.run_until_idle()
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_inj_not_on_writeback(dut):
    """An arm held while the scrub writes a corrected word back (and during the
    initialization) flips nothing until the next cluster WRITE, which takes it."""
    env = CtxEnv(dut, seed=54)
    dut.inj_i.value = inj_word(1, 0, 3)
    env.inj_kind = 1
    await env.start()
    assert not env.inj_hits, "injection fired on an initialization write"
    dut.inj_i.value = 0
    await env.drain(2)
    slot = 0
    env.push(0, Req(OP_WRITE, slot, 0, 1, 0x41))
    await env.run_until_idle()
    env.inject_next_write(0, 11)
    env.push(0, Req(OP_WRITE, slot, 1, 0, 0x42))
    await env.run_until_idle()
    a = addr_of(slot, 1)
    # Arm held from now on; the scrub repairs word 1 with a write-back.
    env.inj_kind = 1
    await env.step(inj=inj_word(1, 0, 20), scrub=scrub_word(1, 1))
    n = 0
    while not any(e[1] == a and e[2] for e in env.scrub_evts):
        await env.step()
        n += 1
        assert n < 2 * DEPTH, "scrub did not reach the word"
    await env.drain(10)
    assert len(env.inj_hits) == 1, "injection fired on a scrub write-back"
    env.mem[a] = (env.mem[a][0], 0)
    # The next cluster WRITE takes the held arm.
    env.push(0, Req(OP_WRITE, slot, 2, 0, 0x43))
    await env.run_until_idle()
    assert [x for _, x in env.inj_hits] == [a, addr_of(slot, 2)]
    await env.step(inj=0, scrub=0)
    await env.drain(10)
    env.scrub_on = False
    env.mem[addr_of(slot, 2)] = (0x43, 1)
    env.restore(0, slot, words=[1, 2])
    await env.run_until_idle()
    assert env.user_evts == 1
    env.finish()
