"""hce_wrr_arb (N 4, WEIGHT_W 3): grant against a weighted round-robin model written from the
specification (a turn lasts up to weight accepted grants, weight 0 counts as 1; a holder that
drops its request loses its turn), random requests, weights and accepts, and shares
proportional to the weights when every requester keeps requesting."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tb_common import start

N = 4
WEIGHT_W = 3


class WrrModel:
    def __init__(self, n):
        self.n = n
        self.last = n - 1
        self.owner = None  # requester whose turn is in progress
        self.used = 0  # accepted grants in the turn so far

    def grant(self, req):
        if self.owner is not None and (req >> self.owner) & 1:
            return self.owner
        for k in range(1, self.n + 1):
            i = (self.last + k) % self.n
            if (req >> i) & 1:
                return i
        return None

    def update(self, req, weights, accept):
        idx = self.grant(req)
        if self.owner is not None and not (req >> self.owner) & 1:
            self.owner = None  # dropped: the turn is lost
        if idx is None or not accept:
            return
        if self.owner is None:
            self.owner = idx
            self.last = idx
            self.used = 0
        self.used += 1
        if self.used >= max(1, weights[idx]):
            self.owner = None


def pack(weights):
    return sum(w << (WEIGHT_W * i) for i, w in enumerate(weights))


async def cycle(dut, model, req, weights, accept):
    await FallingEdge(dut.clk_i)
    dut.wrr_req_i.value = req
    dut.wrr_weight_i.value = pack(weights)
    dut.wrr_accept_i.value = accept
    await ReadOnly()
    exp = model.grant(req)
    exp_vec = 0 if exp is None else 1 << exp
    gnt = int(dut.wrr_gnt_o.value)
    assert gnt == exp_vec, f"req {req:04b}: gnt {gnt:04b}, expected {exp_vec:04b}"
    if exp is not None:
        assert int(dut.wrr_gnt_idx_o.value) == exp, "gnt_idx_o does not match gnt_o"
    model.update(req, weights, accept)
    return exp


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_wrr_arb(dut):
    rng = random.Random(0x3A3B)
    await start(dut)
    model = WrrModel(N)
    weights = [rng.randrange(1 << WEIGHT_W) for _ in range(N)]
    for i in range(6000):
        if i % 500 == 0:
            weights = [rng.randrange(1 << WEIGHT_W) for _ in range(N)]
        # Requests mostly held, sometimes dropped, so that turns run and are lost.
        req = 0
        for r in range(N):
            req |= int(rng.random() < 0.8) << r
        await cycle(dut, model, req, weights, int(rng.random() < 0.7))
    # Shares: all requesting, every grant used, weights 1, 2, 0 (= 1), 4.
    weights = [1, 2, 0, 4]
    effective = [max(1, w) for w in weights]
    rounds = 50
    counts = [0] * N
    # Finish any turn in progress, then count whole rounds.
    while model.owner is not None or model.last != N - 1:
        await cycle(dut, model, (1 << N) - 1, weights, 1)
    for _ in range(rounds * sum(effective)):
        counts[await cycle(dut, model, (1 << N) - 1, weights, 1)] += 1
    assert counts == [rounds * w for w in effective], f"shares {counts} for weights {weights}"
