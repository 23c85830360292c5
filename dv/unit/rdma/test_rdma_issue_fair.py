"""Issue order between two streams that both have bursts to issue (read DMA specification,
Issue: round robin among streams; the priority moves past a stream when its request is first
offered, so AR back-pressure does not keep the turn with one stream). Two 4 KiB commands on
two streams, long memory latency so that slots and the outstanding bound are not what orders
the issues: with ARREADY always high and with ARREADY high on a quarter of the cycles, no
stream issues more than two bursts in a row while the other still has bursts to issue (two:
a stream's turn may fall just before the other stream's offer). Data and order are checked by the
environment's scoreboard as in every test.
"""

import cocotb

from tb_rdma import RdmaEnv


def runs(seq):
    out = []
    for x in seq:
        if out and out[-1][0] == x:
            out[-1][1] += 1
        else:
            out.append([x, 1])
    return out


async def run_case(dut, ar_ready_p, seed):
    env = RdmaEnv(dut, seed=seed, ar_ready_p=ar_ready_p, lat=300, gap_p=0.0, interleave=False)
    await env.start()
    a = env.mem.base
    b = env.mem.base + 0x10000
    cmds = [(0, a, 4096), (1, b, 4096)]
    seq = []

    def on_cycle(e):
        s = getattr(e, "_s", None)
        if s is not None and s["ar_valid"] and s["ar_ready"]:
            seq.append(0 if s["ar_addr"] < b else 1)

    await env.run(cmds, max_cycles=40_000, on_cycle=on_cycle)
    # Only the issues while both streams had bursts count: from the first issue of the stream
    # whose command arrived second (the commands reach the read DMA one after the other) to
    # the last burst of either stream.
    first = seq.index(1 - seq[0]) if (1 - seq[0]) in seq else len(seq)
    left = [seq.count(0), seq.count(1)]
    for x in seq[:first]:
        left[x] -= 1
    both = []
    for x in seq[first:]:
        if left[0] == 0 or left[1] == 0:
            break
        both.append(x)
        left[x] -= 1
    longest = max(n for _, n in runs(both)) if both else 0
    dut._log.info("ARREADY probability %.2f: %d issues while both streams had bursts, "
                  "runs %s", ar_ready_p, len(both), runs(both)[:12])
    assert len(both) >= 8, "too few contested issues to judge the order"
    assert longest <= 2, f"one stream issued {longest} bursts in a row while the other waited"


@cocotb.test()
async def test_rdma_issue_fair(dut):
    await run_case(dut, 1.0, 0x1234)


@cocotb.test()
async def test_rdma_issue_fair_backpressure(dut):
    await run_case(dut, 0.25, 0x1234)
