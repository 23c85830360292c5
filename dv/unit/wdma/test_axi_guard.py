"""AXI port guard (doc/axi.rst, Reset): an engine reset request while data and record writes are
outstanding, W beats are owed and the port stalls AW and W. The units' reset follows the
guard's acknowledge as in hce_reset. Checks, from the specification: from the cycle after the
request is seen no new AW is granted (at most the one granted before it, waiting in the skid
entry, is still offered); the acknowledge comes only when no accepted or offered AW owes a W
beat beyond the one the port may be offering; after the acknowledge no AW is offered until every
BRESP owed to an earlier write has been taken (and dropped), every such BRESP is taken, and the
acknowledge falls only after the request does; the AXI4 manager checker stays bound on the port
reset throughout. Three requests at random points of the traffic, one per test (fresh start).
"""

import cocotb

from tb_wdma import WdmaEnv, small_config


class GuardAgent:
    """Drives port_req_i and checks the port around it (one step per cycle with the env)."""

    def __init__(self, env, req_at, hold):
        self.env = env
        self.dut = env.dut
        self.req_at = req_at
        self.hold = hold
        self.req = 0
        self.req_cycle = None
        self.ack_cycle = None
        self.rel_cycle = None
        self.ack_fall = None
        self.aw_offers_after_stop = 0
        self.aw_prev = 0
        self.aw_hs_prev = 0
        self.b_owed_at_ack = None
        self.done = False

    def sample(self):
        d = self.dut
        if int(d.port_ack_o.value) and self.req_cycle is not None:
            # the units' reset follows the acknowledge at once: the write-path model, which
            # checks the units' outputs, stops with the sample that shows it
            self.env.frozen = True
        return {"ack": int(d.port_ack_o.value), "aw_valid": int(d.m_axi_awvalid_o.value),
                "aw_len": int(d.m_axi_awlen_o.value) if int(d.m_axi_awvalid_o.value) else 0,
                "w_valid": int(d.m_axi_wvalid_o.value)}

    def edge(self, s):
        env = self.env
        axi = env.axi
        cyc = env.cycle
        aw_hs = s["aw_valid"] and axi.aw_ready
        # a new AW offer: valid rising, or valid again right after a handshake
        new_offer = s["aw_valid"] and (not self.aw_prev or self.aw_hs_prev)
        if self.req_cycle is not None and cyc >= self.req_cycle + 3 and new_offer:
            self.aw_offers_after_stop += 1
            assert self.ack_cycle is None, f"cycle {cyc}: AW offered after the acknowledge"
            assert self.aw_offers_after_stop <= 1, \
                f"cycle {cyc}: a second AW offered after the request was seen"
        self.aw_prev = s["aw_valid"]
        self.aw_hs_prev = aw_hs
        if s["ack"] and self.ack_cycle is None and self.req_cycle is not None:
            self.ack_cycle = cyc
            owed = sum(b["len"] + 1 - b["beat"] for b in axi.aw_q)
            if s["aw_valid"] and not aw_hs:
                owed += s["aw_len"] + 1
            assert owed <= int(s["w_valid"]), \
                f"cycle {cyc}: acknowledge with {owed} W beats owed (W offered {s['w_valid']})"
            self.b_owed_at_ack = sum(len(q) for q in axi.b_q.values()) + len(axi.aw_q)
            env.frozen = True
            self.rel_cycle = cyc + self.hold
        if self.ack_cycle is not None and not s["ack"] and self.ack_fall is None:
            self.ack_fall = cyc
            assert self.req == 0, f"cycle {cyc}: acknowledge fell while the request is high"
        if self.ack_fall is not None:
            owed = sum(len(q) for q in axi.b_q.values()) + len(axi.aw_q)
            if owed == 0:
                self.done = True

    def drive(self):
        cyc = self.env.cycle
        if self.req_cycle is None and cyc >= self.req_at:
            self.req = 1
            self.req_cycle = cyc
        if self.rel_cycle is not None and cyc >= self.rel_cycle:
            self.req = 0
        self.dut.port_req_i.value = self.req


async def guard_round(dut, k):
    env = WdmaEnv(dut, seed=0x5EED_0109 + k, aw_ready_p=0.5, w_ready_p=0.4, lat=(30, 120))
    env.guard_mode = True
    await env.start()
    env.plan_jobs(30 if small_config() else 60, lambda r: r.randint(64, 2000))
    env.plan_direct(6)
    req_at = env.rng.randint(150, 900)
    g = GuardAgent(env, req_at, env.rng.randint(1, 20))
    cycles = 0
    while not g.done:
        await env.step(g)
        cycles += 1
        assert cycles < 20000, f"round {k}: guard sequence not finished (ack at " \
                               f"{g.ack_cycle}, ack fell at {g.ack_fall})"
    for _ in range(50):
        await env.step(g)
    dut._log.info("round %d: request at %d, acknowledge at %d (%d cycles), %d writes still owed"
                  " a BRESP then, all taken by cycle %d", k, g.req_cycle, g.ack_cycle,
                  g.ack_cycle - g.req_cycle, g.b_owed_at_ack, env.cycle)
    assert g.b_owed_at_ack > 0, "no write outstanding at the acknowledge: case not exercised"


@cocotb.test()
async def test_axi_guard(dut):
    await guard_round(dut, 0)


@cocotb.test()
async def test_axi_guard_late(dut):
    await guard_round(dut, 1)


@cocotb.test()
async def test_axi_guard_early(dut):
    await guard_round(dut, 2)
