"""Engine-only reset: every packet whose job was taken and whose STATUS had not come leaves
without digest with ABORTED; packets that arrive while the engine is held in reset pass
unhashed with ABORTED; packets not yet taken are hashed once the engine is back. The cut
window (the engine's units in reset) lasts 30 cycles from the abort."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb_inline import APPEND, RECORD, ST_ABORTED, InlineEnv, Profile


@cocotb.test()
async def test_inline_abort(dut):
    env = InlineEnv(dut, seed=53, job_ready_prob=0.3, rd_ready_prob=0.3)
    env.job_delay = (100, 1500)
    await env.start()
    env.set_profile(0, Profile(mode=APPEND, alg=1))
    env.set_profile(1, Profile(mode=APPEND, alg=11))
    env.set_profile(2, Profile(mode=RECORD, alg=1))
    await ClockCycles(dut.clk_i, 3000)
    for _ in range(12):
        env.send(env.rng.randrange(3), env.rng.randint(100, 1500))
    # Every packet of the batch is in the table (the small table fills), some jobs in flight.
    await env.wait_sent()
    await ClockCycles(dut.clk_i, 300)
    env.engine_halt = True
    await ClockCycles(dut.clk_i, 3)
    dut._log.info("at the engine reset: taken %s delivered %s", sorted(env.taken),
                  sorted(env.delivered))
    for p in env.sent:
        if p.serial in env.taken and p.serial not in env.delivered and \
                p.expect_status == 0 and p.mode == APPEND:
            p.expect_status = ST_ABORTED
            p.expect_digest = None
    aborted = sum(p.expect_status == ST_ABORTED for p in env.sent)
    assert aborted > 0, "no job in flight at the engine reset"
    # Jobs taken whose STATUS had come keep their digest; RECORD packets have left already.
    env.engine_reset()
    dut.eng_busy_i.value = 1
    dut.eng_cut_i.value = 1
    dut.eng_abort_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.eng_abort_i.value = 0
    # The engine's units stay in reset for a while: no entry retires meanwhile.
    await ClockCycles(dut.clk_i, 30)
    dut.eng_cut_i.value = 0
    # Packets that start while the engine is in reset pass unhashed.
    await env.wait_sent()
    await ClockCycles(dut.clk_i, 20)
    for _ in range(3):
        p = env.send(0, 200)
        p.expect_status = ST_ABORTED
        p.expect_digest = None
    await env.wait_sent()
    await ClockCycles(dut.clk_i, 20)
    dut.eng_busy_i.value = 0
    env.engine_halt = False
    for _ in range(6):
        env.send(env.rng.randrange(3), env.rng.randint(0, 1500))
    await env.drain()
    await env.idle()
    env.check()
    got = [r[0] for r in env.err_records]
    assert got == env.expected_records(), f"error records {got} expected {env.expected_records()}"
    dut._log.info("packets %d, ended ABORTED by the engine reset %d", len(env.sent), aborted)
