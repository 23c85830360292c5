"""hce_rr_arb (N 5): grant against a round-robin model written from the specification (first
requester after the last accepted grant, wrapping; unused grants do not move the priority),
random requests and accepts, and equal shares when every requester keeps requesting."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tb_common import start

N = 5


class RrModel:
    def __init__(self, n):
        self.n = n
        self.last = n - 1  # after reset the search starts at requester 0

    def grant(self, req):
        for k in range(1, self.n + 1):
            i = (self.last + k) % self.n
            if (req >> i) & 1:
                return i
        return None

    def accept(self, idx):
        self.last = idx


async def cycle(dut, model, req, accept):
    await FallingEdge(dut.clk_i)
    dut.rr_req_i.value = req
    dut.rr_accept_i.value = accept
    await ReadOnly()
    exp = model.grant(req)
    gnt = int(dut.rr_gnt_o.value)
    exp_vec = 0 if exp is None else 1 << exp
    assert gnt == exp_vec, f"req {req:05b}: gnt {gnt:05b}, expected {exp_vec:05b}"
    if exp is not None:
        assert int(dut.rr_gnt_idx_o.value) == exp, "gnt_idx_o does not match gnt_o"
        if accept:
            model.accept(exp)
    return exp


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rr_arb(dut):
    rng = random.Random(0x0AB0)
    await start(dut)
    model = RrModel(N)
    for _ in range(3000):
        await cycle(dut, model, rng.getrandbits(N), int(rng.random() < 0.6))
    # Fairness: all requesting, every grant used: equal shares in rotating order.
    counts = [0] * N
    prev = None
    for _ in range(N * 100):
        idx = await cycle(dut, model, (1 << N) - 1, 1)
        counts[idx] += 1
        if prev is not None:
            assert idx == (prev + 1) % N, "grant did not rotate"
        prev = idx
    assert counts == [100] * N, f"unequal shares {counts}"
