"""Reorder-buffer scrubbing (scrub read every cycle the release stage leaves the read port
free): random traffic without injection gives no event and no scrub report (words never
written are not reported) and the same data; with single- and double-bit injections every beat
still matches the memory (single-bit words corrected, by the scrubber's write-back or on the
release read, at least one corrected event each), double-bit beats poison with bus_err clear,
and the scrubber reports uncorrectable words only after a double-bit flip was written. Every
report follows the scrub controller's report rule (model in dv/model, on the controller's
RAM-side signals): a word the release stage reads after the scrub found it is the stream's
poisoned beat and gives no report, so no double-bit word gives both.
"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from hce_scrub_rule import ScrubRuleModel
from tb_rdma import AXI_DATA_W, BB, NUM_STREAMS, RdmaEnv, small_config

DATA_BITS = AXI_DATA_W + 1
CHECK_BITS = next(r for r in range(2, 12) if (1 << (r - 1)) >= DATA_BITS + r)
CODE_W = DATA_BITS + CHECK_BITS


def length_sampler(rng):
    return rng.randint(1, 1500) if rng.random() < 0.8 else rng.randint(1, 2 * BB)


class ScrubWatch:
    def __init__(self, dut):
        self.dut = dut
        self.reports = 0
        self.rule = ScrubRuleModel()
        self.errors = []
        cocotb.start_soon(self.run())

    async def run(self):
        # One sample per cycle, in the second half of the cycle (the bench drives at the
        # falling edge, before this ReadOnly).
        scr = self.dut.u_dut.u_scrub
        while True:
            await FallingEdge(self.dut.clk_i)
            await ReadOnly()
            rep = int(self.dut.scrub_uncorr_o.value)
            self.reports += rep
            err = self.rule.step_dut(scr)
            if err and len(self.errors) < 5:
                self.errors.append(err)
            if rep != int(scr.uncorr_o.value):
                self.errors.append("scrub_uncorr_o is not the scrub controller's report")


@cocotb.test()
async def test_rdma_scrub(dut):
    env = RdmaEnv(dut, seed=0x5EED_0009, ar_ready_p=0.9, lat=(3, 40), gap_p=0.1)
    await env.start()
    dut.scrub_en_i.value = 1
    dut.scrub_interval_i.value = 1
    watch = ScrubWatch(dut)
    env.out_ready_p = [0.7] * NUM_STREAMS
    n = 40 if small_config() else 80
    await env.run(env.random_layout(n, list(range(NUM_STREAMS)), length_sampler), 300_000)
    assert (env.corr_events, env.uncorr_events, watch.reports) == (0, 0, 0), \
        "events or scrub reports without an injection"
    plan = {"wait": 40}

    def on_cycle(e):
        if e.inj is not None or e.drv is None or not e.drv.accepted:
            return
        plan["wait"] -= 1
        if plan["wait"] > 0:
            return
        plan["wait"] = e.rng.randint(20, 120)
        if e.rng.random() < 0.6:
            e.arm(0, e.rng.randrange(CODE_W))
        else:
            a, b = e.rng.sample(range(CODE_W), 2)
            e.arm(1, a, b)

    env.sb.cmds_done = 0  # the run counts the commands of its own list
    cmds = env.random_layout(2 * n, list(range(NUM_STREAMS)), length_sampler)
    await env.run(cmds, max_cycles=env.cycle + 600_000, on_cycle=on_cycle)
    dbl = len(env.sb.ecc_dbl_beats)
    dut._log.info("injections fired %d (single %d, double %d), corrected events %d, "
                  "uncorrectable events %d, scrub reports %d, poisoned beats %d",
                  env.inj_fired, env.inj_fired_sgl, dbl, env.corr_events, env.uncorr_events,
                  watch.reports, env.sb.poisoned)
    assert env.inj_fired_sgl > 0 and dbl > 0, "both error kinds must be exercised"
    assert env.corr_events >= env.inj_fired_sgl, "a single-bit error was not corrected"
    assert env.uncorr_events >= dbl, "a double-bit error was not detected"
    assert watch.reports <= env.uncorr_events, "scrub report without an uncorrectable read"
    assert not watch.errors, f"scrub report rule: {watch.errors}"
    dut._log.info("report rule: held finds dropped by a release read %d, finds left %d",
                  watch.rule.dropped, watch.rule.left)
