"""MASKED_ONLY policy bit (policy bit 6, key page "Policy table"): in a build with MASKED_KECCAK
(MASKED=1) an ACQUIRE of a job that is not masked gets KEY_POLICY on a slot with the bit, after
the table's check, and a masked job still needs the table's bit; in a build without the option
the bit grants and refuses nothing, whatever the request's masked bit. Every answer is checked
against the model (status, len, gen, cycle) and a granted hold streams the key."""

import cocotb

from key_tb import (
    ALG_CSHAKE128,
    ALG_CSHAKE256,
    ALG_SHA256,
    MASKED,
    NUM_CORES,
    NUM_KEYS,
    OP_HMAC,
    OP_KMAC,
    POL_ALL,
    POL_KMAC128,
    POL_KMAC256,
    POL_MASKED_ONLY,
    ST_KEY_POLICY,
    ST_OK,
    KeyEnv,
)

CASES = [(OP_KMAC, ALG_CSHAKE128), (OP_KMAC, ALG_CSHAKE256), (OP_HMAC, ALG_SHA256)]


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_masked_only(dut):
    env = KeyEnv(dut, seed=131)
    await env.start()
    slot = NUM_KEYS - 1
    pols = [POL_ALL | POL_MASKED_ONLY, POL_KMAC256 | POL_MASKED_ONLY, POL_KMAC128, POL_ALL]
    expect = []
    for pol in pols:
        env.load(slot, length=32, policy=pol)
        await env.run_until_idle()
        for i, (jop, alg) in enumerate(CASES):
            for masked in (0, 1):
                port = (i + masked) % NUM_CORES
                lane = masked
                r = env.acquire(port, lane, slot, jop, alg, masked=masked)
                env.fetch(port, lane, slot)
                env.release(port, lane)
                await env.run_until_idle()
                table = ((pol & POL_KMAC128 and alg == ALG_CSHAKE128 and jop == OP_KMAC) or
                         (pol & POL_KMAC256 and alg == ALG_CSHAKE256 and jop == OP_KMAC) or
                         (pol & 4 and jop == OP_HMAC))
                refused = MASKED and (pol & POL_MASKED_ONLY) and not masked
                exp = ST_OK if table and not refused else ST_KEY_POLICY
                expect.append(exp)
                assert r.status == exp, (f"policy {pol:#x} op {jop} alg {alg} masked {masked}: "
                                         f"status {r.status:#x}, expected {exp:#x}")
    n_ok = sum(1 for st in expect if st == ST_OK)
    # With the option: POL_ALL | MASKED_ONLY grants the 3 masked requests, KMAC256 |
    # MASKED_ONLY the masked KMAC256 one, KMAC128 both KMAC128 requests, POL_ALL all 6; without
    # it every grant of the table stands (6, 2, 2, 6).
    assert n_ok == (3 + 1 + 2 + 6 if MASKED else 6 + 2 + 2 + 6), f"{n_ok} grants"
    env.finish()
