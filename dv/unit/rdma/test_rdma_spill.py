"""Spill reads held for their spill writes: every core's lane-0 stream gets three spill reads
(64 bytes, 64-byte aligned, sequence numbers of its core that wrap past 255) followed by one
plain read, while the lane-1 streams get plain reads only. The write DMA's per-core spill
count (spill_done_cnt_i, driven here) starts two below the first sequence number and stands
still until every lane-1 command has completed: no spill read may issue and no lane-0 output
may appear meanwhile (its plain read waits behind the held ones, in stream order), and the
other streams must not wait. Then the count of each core steps by one at random intervals:
each spill read's first AR comes after the count allows it (spill_seq_ok: (done - seq) mod 256
below 128), the spill reads of a stream are released in order, and every output beat matches
memory (the normal data path: class 0 IDs, reorder buffer, realignment).

test_rdma_spill_random mixes spill reads (random streams, sequence numbers up to the spill
bursts planned for their core, older entries too, counts starting at 0xF0 so they wrap) into
random plain reads on every stream, under AR backpressure, reordered and interleaved R beats
and output backpressure, while each core's count steps towards its planned total at random
times: the same AR rule for every spill read, and every beat checked."""

import cocotb

from tb_rdma import BB, NUM_CORES, NUM_STREAMS, RdmaEnv

SEQ0 = 0xFE  # first sequence number of every core: 0xFE, 0xFF, 0x00


def seq_ok(done, seq):
    return ((done - seq) & 0x80) == 0


@cocotb.test()
async def test_rdma_spill(dut):
    env = RdmaEnv(dut, seed=0x5EED_0008, ar_ready_p=0.9, lat=(5, 40), gap_p=0.1)
    await env.start()
    rng = env.rng
    done = [(SEQ0 - 1) & 0xFF for _ in range(NUM_CORES)]
    dut.spill_done_cnt_i.value = sum(d << (8 * c) for c, d in enumerate(done))
    base = env.mem.base + 0x2_0000
    held = []      # [core, stream, addr, seq, cycle the count allowed it]
    cmds = []
    for c in range(NUM_CORES):
        for k in range(3):
            addr = base + (c * 8 + k * 2) * 64
            seq = (SEQ0 + k) & 0xFF
            held.append([c, 2 * c, addr, seq, None])
            cmds.append((2 * c, addr, 64, 1, seq))
        cmds.append((2 * c, base + 0x1000 + c * 256 + rng.randrange(BB), rng.randint(1, 200)))
    others = [s for s in range(NUM_STREAMS) if s % 2 == 1]
    plain = env.random_layout(40 if NUM_CORES == 1 else 100, others,
                              lambda r: r.randint(1, 900))
    n_plain = len(plain)
    state = {"released": False, "next_step": 0, "ar_order": []}
    lane0 = [2 * c for c in range(NUM_CORES)]

    orig_new_burst = env.axi._new_burst

    def new_burst(now, axi_id, addr, length, size):
        for h in held:
            c, s, a, seq, t_ok = h
            if addr <= a < addr + (length + 1) * BB or a <= addr < a + 64:
                assert state["released"], f"spill read at {a:#x} issued while its count held"
                assert t_ok is not None and now > t_ok, (
                    f"spill read of core {c} seq {seq:#x} issued at {now}, count allowed it at "
                    f"{t_ok}")
                if a not in state["ar_order"]:
                    state["ar_order"].append(a)
        orig_new_burst(now, axi_id, addr, length, size)

    env.axi._new_burst = new_burst

    def on_cycle(e):
        if not state["released"]:
            assert all(e.stream_beats[s] == 0 for s in lane0), "lane-0 output while held"
            if e.sb.cmds_done >= n_plain and not e.drv.cmds:
                state["released"] = True
                state["next_step"] = e.cycle + 50
                dut._log.info("other streams done at cycle %d, spill reads still held",
                              e.cycle)
            assert e.cycle < 150_000, "other streams stuck behind the held spill reads"
            return
        if e.cycle >= state["next_step"]:
            c = rng.randrange(NUM_CORES)
            if done[c] != (SEQ0 + 2) & 0xFF:
                done[c] = (done[c] + 1) & 0xFF
                e.dut.spill_done_cnt_i.value = sum(d << (8 * k) for k, d in enumerate(done))
                for h in held:
                    if h[0] == c and h[4] is None and seq_ok(done[c], h[3]):
                        h[4] = e.cycle
            state["next_step"] = e.cycle + rng.randint(5, 120)

    await env.run(cmds + plain, max_cycles=300_000, on_cycle=on_cycle)
    assert state["released"]
    for c in range(NUM_CORES):
        mine = [h[2] for h in held if h[0] == c]
        order = [a for a in state["ar_order"] if a in mine]
        assert order == mine, f"core {c}: spill reads issued in order {order}, expected {mine}"
    dut._log.info("spill reads %d released in order; all done at cycle %d", len(held),
                  env.cycle)


@cocotb.test()
async def test_rdma_spill_random(dut):
    env = RdmaEnv(dut, seed=0x5EED_0009, ar_ready_p=0.8, lat=(4, 60), gap_p=0.2)
    await env.start()
    rng = env.rng
    env.out_ready_p = [0.7] * NUM_STREAMS
    done = [0xF0] * NUM_CORES
    planned = list(done)
    dut.spill_done_cnt_i.value = sum(d << (8 * c) for c, d in enumerate(done))
    plain = env.random_layout(60 if NUM_CORES == 1 else 160, list(range(NUM_STREAMS)),
                              lambda r: r.randint(1, 700))
    spill_base = env.mem.base + 0x3_8000  # above every plain command
    held = []      # [core, addr, seq, cycle the count allowed it]
    cmds = []
    k = 0
    for cmd in plain:
        cmds.append(cmd)
        if rng.random() < 0.5:
            s = rng.randrange(NUM_STREAMS)
            c = s >> 1
            planned[c] = (planned[c] + rng.randint(0, 2)) & 0xFF
            seq = (planned[c] - rng.randint(0, 3)) & 0xFF
            if not seq_ok(planned[c], seq) or seq_ok(done[c], seq):
                seq = planned[c]
            addr = spill_base + 64 * k
            k += 1
            t_ok = 0 if seq_ok(done[c], seq) else None
            held.append([c, addr, seq, t_ok])
            cmds.append((s, addr, 64, 1, seq))
    state = {"next": 0}

    orig_new_burst = env.axi._new_burst

    def new_burst(now, axi_id, addr, length, size):
        for c, a, seq, t_ok in held:
            if addr <= a < addr + (length + 1) * BB:
                assert t_ok is not None and now > t_ok, (
                    f"spill read of core {c} seq {seq:#x} issued at {now}, count allowed it at "
                    f"{t_ok} (count {done[c]:#x})")
        orig_new_burst(now, axi_id, addr, length, size)

    env.axi._new_burst = new_burst

    def on_cycle(e):
        if e.cycle < state["next"]:
            return
        state["next"] = e.cycle + rng.randint(1, 40)
        c = rng.randrange(NUM_CORES)
        if done[c] != planned[c]:
            done[c] = (done[c] + 1) & 0xFF
            e.dut.spill_done_cnt_i.value = sum(d << (8 * j) for j, d in enumerate(done))
            for h in held:
                if h[0] == c and h[3] is None and seq_ok(done[c], h[2]):
                    h[3] = e.cycle

    await env.run(cmds, max_cycles=400_000, on_cycle=on_cycle)
    n_wait = sum(1 for h in held if h[3])
    dut._log.info("spill reads %d (%d had to wait), plain %d, counts %s, cycles %d", len(held),
                  n_wait, len(plain), [hex(d) for d in done], env.cycle)
    assert n_wait > 10, "too few spill reads were held"
