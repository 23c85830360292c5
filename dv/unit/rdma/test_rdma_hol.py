"""No head-of-line blocking: one stream's output is stalled while it holds large commands; every
other stream's commands complete meanwhile; then the stalled stream drains correctly.
"""

import cocotb

from tb_rdma import BB, CMD_DEPTH, NUM_STREAMS, RdmaEnv, small_config


@cocotb.test()
async def test_rdma_hol(dut):
    env = RdmaEnv(dut, seed=0x5EED_0004, ar_ready_p=0.9, lat=(5, 40), gap_p=0.1)
    await env.start()
    stalled = 0
    others = list(range(1, NUM_STREAMS))
    # The stalled stream gets as many 4 KiB commands as its command FIFO holds, so the shared
    # command port never waits behind it (commands of one port are taken in order).
    big = env.random_layout(CMD_DEPTH, [stalled], lambda r: 4096 + r.randrange(BB))
    small = env.random_layout(40 if small_config() else 120, others,
                              lambda r: r.randint(1, 900))
    env.out_ready_p[stalled] = 0.0
    state = {"released": False, "others_done_at": None}
    n_small = len(small)

    def on_cycle(e):
        done_small = sum(e.stream_beats[s] for s in others)
        if not state["released"] and e.sb.cmds_done >= n_small and e.drv and not e.drv.cmds:
            # every other command finished while the stalled stream had no output taken
            assert e.stream_beats[stalled] == 0
            state["others_done_at"] = e.cycle
            state["released"] = True
            e.out_ready_p[stalled] = 0.7
        if not state["released"]:
            assert e.cycle < 150_000, f"others stuck behind the stalled stream ({done_small} beats)"

    await env.run(big + small, max_cycles=300_000, on_cycle=on_cycle)
    dut._log.info("other streams done at cycle %s with stream %d stalled; all done at %d",
                  state["others_done_at"], stalled, env.cycle)
    assert state["released"]
