"""Packet count (pkt_cnt_o, INL_STATUS [15:8] "packets in the table") across wraps of the packet
table's pointers. One SHA-256 APPEND profile; m_axis_tready is low except while a chosen number
of whole packets is let out. Each round offers 1 to min(8, INLINE_PKTS) packets of 17 to 200
bytes (never more than the free entries), waits until every beat is taken, waits 40 cycles and
reads the count; then lets a random number of whole packets out (TLAST beat taken), waits 40
cycles and reads it again. The rounds run the pointers past 2 * INLINE_PKTS packets (where they
wrap) several times.

Check at every read: the count equals the packets received (first beat taken on s_axis) less the
packets out (TLAST beat taken on m_axis). The head entry retires once the egress has issued all
its words and its TLAST beat has left the read pipeline, the offer register has passed it and
its job has sent its STATUS word. Every packet out has met that by its TLAST take, so 40 cycles
later it is no longer counted. The specification does not say that the TLAST beat must have
been taken on m_axis, nor how many beats wait between the read pipeline and the port, so the
oldest packet not out may already have retired once its STATUS word has come (its digest known,
all its beats read out ahead while m_axis_tready is low): there, and only there, the count may
be one less. Two less is not allowed: entries retire in order, and the specification names no
output buffer after the read pipeline (only that m_axis_tvalid comes from a flop). The packets
that leave are checked by the scoreboard (payload, digest, status against hashlib); no
error-log record is expected. At the end every packet is out and the count is 0. The test fails
with "case not exercised" if no read saw more than 2 * INLINE_PKTS packets received with
packets in the table."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from tb_inline import APPEND, CFG, PKTS, InlineEnv, Profile

TID = 3
SETTLE = 40                  # cycles from the last transfer to a read of the count
ROUNDS = {"dc": 16, "small": 30, "w64": 30}[CFG]


@cocotb.test()
async def test_inline_pkt_count(dut):
    env = InlineEnv(dut, seed=59)
    env.out_limit = 0            # m_axis_tready low until whole packets are let out
    await env.start()
    env.set_profile(TID, Profile(mode=APPEND, alg=1))
    await ClockCycles(dut.clk_i, 3000)  # buffer init sweep
    rng = env.rng
    bad = []
    reads = 0
    exercised = 0
    straddle = 0                 # reads with a multiple of 2 * INLINE_PKTS in (out, received]
    retired_early = 0

    async def read(rnd, point):
        nonlocal reads, exercised, straddle, retired_early
        await ClockCycles(dut.clk_i, SETTLE)
        await ReadOnly()
        received = sum(1 for t in env.s_takes if t[2] == 0)
        want = received - env.out_idx
        got = int(dut.pkt_cnt_o.value)
        # The oldest packet not out may have retired early once its STATUS word has come.
        oldest = env.sent[env.out_idx] if env.out_idx < len(env.sent) else None
        early = oldest is not None and oldest.serial in env.delivered
        reads += 1
        if received > 2 * PKTS and want > 0:
            exercised += 1
        if received // (2 * PKTS) > env.out_idx // (2 * PKTS):
            straddle += 1
        ok = got == want or (early and got == want - 1)
        note = "" if ok else f" (expected {want})"
        if ok and got != want:
            retired_early += 1
            note = f" (packet {oldest.serial}, {len(oldest.beats)} data beats, retired before " \
                   f"its TLAST take)"
        dut._log.info("round %d %s: received %d, out %d, pkt_cnt_o %d%s", rnd, point, received,
                      env.out_idx, got, note)
        if not ok:
            bad.append(f"round {rnd} {point}: pkt_cnt_o {got}, expected {want} "
                       f"({received} received, {env.out_idx} out)")
        await RisingEdge(dut.clk_i)

    for rnd in range(ROUNDS):
        in_table = len(env.sent) - env.out_idx
        for _ in range(rng.randint(1, min(8, PKTS - in_table))):
            env.send(TID, rng.randint(17, 200))
        await env.wait_sent()
        await read(rnd, "after input")
        in_table = len(env.sent) - env.out_idx
        # Keep at least one entry free for the next round's input.
        n_out = rng.randint(1 if in_table == PKTS else 0, in_table)
        env.out_limit = env.out_idx + n_out
        for _ in range(50_000):
            if env.out_idx >= env.out_limit:
                break
            await RisingEdge(dut.clk_i)
        else:
            env.dump()
            raise AssertionError(f"watchdog: round {rnd}: {env.out_idx} of {env.out_limit} "
                                 f"packets left")
        await read(rnd, f"after {n_out} out")

    env.out_limit = None
    await env.drain()
    await read(ROUNDS, "at the end")
    dut._log.info("%d packets, %d reads: %d past 2 * INLINE_PKTS packets with packets in the "
                  "table, %d with a multiple of 2 * INLINE_PKTS between the packets out and in, "
                  "%d one less (oldest packet retired before its TLAST take)", len(env.sent),
                  reads, exercised, straddle, retired_early)
    assert exercised, "case not exercised: no read past 2 * INLINE_PKTS packets with packets in " \
                      "the table"
    assert not bad, f"{len(bad)} of {reads} count reads wrong:\n" + "\n".join(bad[:12])
    env.check()
    assert env.out_idx == len(env.sent), f"{env.out_idx} of {len(env.sent)} packets out"
    got = [r[0] for r in env.err_records]
    assert got == env.expected_records(), f"error records {got} expected {env.expected_records()}"
