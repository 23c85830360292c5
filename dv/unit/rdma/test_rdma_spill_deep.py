"""A held spill read with the most commands a tree lane can queue behind it: the tree
sequencer keeps up to LEAF_AHEAD (4) leaf reads beyond its pushes and may issue all of them
after its fill, so a stream can hold one spill read waiting for its spill write and four plain
reads behind it. Every core's lane-0 stream gets that (one spill read whose count is one short,
then four leaf-sized plain reads); the lane-1 streams get plain reads only. While the counts
stand still, no lane-0 output may appear (stream order) and every lane-1 command must complete:
the shared command input must not wait for the lane-0 streams. Then the counts step to the
spill reads' numbers and everything completes and is checked against memory."""

import cocotb

from tb_rdma import NUM_CORES, NUM_STREAMS, RdmaEnv

SEQ = 0x41


@cocotb.test()
async def test_rdma_spill_deep(dut):
    env = RdmaEnv(dut, seed=0x5EED_000A, ar_ready_p=0.9, lat=(5, 40), gap_p=0.05)
    await env.start()
    rng = env.rng
    done = [(SEQ - 1) & 0xFF for _ in range(NUM_CORES)]
    dut.spill_done_cnt_i.value = sum(d << (8 * c) for c, d in enumerate(done))
    base = env.mem.base + 0x2_0000
    cmds = []
    for c in range(NUM_CORES):
        cmds.append((2 * c, base + c * 0x800, 64, 1, SEQ))
        for k in range(4):
            cmds.append((2 * c, base + c * 0x800 + 0x100 + k * 0x80 + rng.randrange(8), 32))
    others = [s for s in range(NUM_STREAMS) if s % 2 == 1]
    plain = env.random_layout(20 if NUM_CORES == 1 else 60, others, lambda r: r.randint(1, 300))
    n_plain = len(plain)
    state = {"released": False}
    lane0 = [2 * c for c in range(NUM_CORES)]

    def on_cycle(e):
        if state["released"]:
            return
        assert all(e.stream_beats[s] == 0 for s in lane0), "lane-0 output while held"
        if e.sb.cmds_done >= n_plain and not e.drv.cmds:
            state["released"] = True
            dut._log.info("lane-1 streams done at cycle %d, spill reads still held", e.cycle)
            e.dut.spill_done_cnt_i.value = sum(SEQ << (8 * k) for k in range(NUM_CORES))
            return
        assert e.cycle < 60_000, (
            f"lane-1 streams stuck behind the held spill reads: {e.sb.cmds_done} of {n_plain} "
            f"plain commands done, {len(e.drv.cmds)} commands not taken")

    await env.run(cmds + plain, max_cycles=200_000, on_cycle=on_cycle)
    assert state["released"]
    dut._log.info("all done at cycle %d", env.cycle)
