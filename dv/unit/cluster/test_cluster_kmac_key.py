"""KMAC key beats and the customization-string read (cluster page, Key use: a KMAC lane's FETCH
waits for the padding unit's pad_key_due_o, so the key's beats do not wait while S is read;
padding page, Key-store port). A direct check of that rule, beside the MAC results:

KMAC128 and KMAC256 one-shot and XOF jobs with S of 0 to 300 bytes (around the bytepad block
of 168 and 136 bytes), keys of 1 to 64 bytes, the behavioural key store offering every beat in
the cycle after the previous one was taken (no gaps, so a beat waits only when the cluster does
not take it), the read stream with random gaps and, in the second half, long stalls (a slow
memory, so S arrives slowly); one job at a time, so each key stream is alone on the port.
Checked: no key beat offered on the key port waits (key_beat_valid_i high, key_beat_ready_o
low) while the job's read stream has not yet delivered every byte of S (the aux bytes come
first on the lane's stream); one FETCH per job; the MAC (pycryptodome). Waits after the last S
byte (the key words wait for the padding unit's key step: up to about 24 cycles with keys of
more than two beats) are printed per job as INFO, not checked. Runs with the KMAC function in
the build (make full)."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from cluster_codes import KEY_REQ_FETCH
from cluster_env import ClusterEnv
from cluster_job import FEAT_KMAC
from hce_codes import FLAG_FIRST, FLAG_LAST, FLAG_XOF, OP_KMAC

S_LENS = (0, 1, 40, 120, 131, 132, 136, 160, 163, 164, 168, 200, 250, 300)


class _BeatProbe:
    """Key-port cycles with a beat offered and not taken, each marked by whether the job's
    read stream had still not delivered all of S (the aux bytes come first on the lane's read
    stream, before the source)."""

    def __init__(self, dut):
        self.dut = dut
        self.waits = []          # (cycle, lane, during the S read) of every waiting beat cycle
        self.cycle = 0
        self.s_len = 0           # S bytes of the running job (set by the test)
        self.got = [0, 0]        # read bytes delivered per lane since the job started
        self.task = cocotb.start_soon(self.run())

    def new_job(self, s_len):
        self.s_len = s_len
        self.got = [0, 0]

    async def run(self):
        d = self.dut
        nb = (d.rd0_nbytes_i, d.rd1_nbytes_i)
        while True:
            await RisingEdge(d.clk_i)
            await ReadOnly()
            self.cycle += 1
            if int(d.key_beat_valid_i.value) and not int(d.key_beat_ready_o.value):
                lane = int(d.key_beat_lane_i.value)
                self.waits.append((self.cycle, lane, self.got[lane] < self.s_len))
            xfer = int(d.rd_valid_i.value) & int(d.rd_ready_o.value)
            for ln in (0, 1):
                if xfer >> ln & 1:
                    self.got[ln] += int(nb[ln].value)


@cocotb.test()
async def test_cluster_kmac_key(dut):
    env = ClusterEnv(dut, seed=3351, watchdog_cycles=3_000_000, probe=True)
    await env.start()
    feats = int(dut.features_o.value)
    if not feats & FEAT_KMAC:
        env.loop.fatal("build without KMAC: run make full")
    rng = env.rng
    ks = env.keys
    ks.beat_gap_prob = 0.0
    probe = _BeatProbe(dut)
    jobs = []
    per_job = []   # (phase, algorithm, S bytes, key bytes, waiting-beat cycles)
    for phase, stall_prob in enumerate((0.0, 0.02)):
        env.resp.stall_prob = stall_prob
        waits0 = len(probe.waits)
        for i, slen in enumerate(S_LENS * 2):
            slot = i % 8
            key = rng.randbytes(rng.randint(1, 64))
            ks.load(slot, key)
            alg = ("cshake128", "cshake256")[i % 2]
            xof = i % 3 == 2
            flags = FLAG_FIRST | FLAG_LAST | (FLAG_XOF if xof else 0)
            out_len = (None, 32, 200)[i % 3]
            jobs.append(env.make_job(alg, rng.randrange(300), out_len=out_len, op=OP_KMAC,
                                     key=key, key_slot=slot, s=rng.randbytes(slen), flags=flags,
                                     label=f"KMAC {alg} S {slen} key {len(key)}"))
            w0 = len(probe.waits)
            probe.new_job(slen)
            await env.run(jobs[-1:], what=f"KMAC, S of {slen} bytes")
            mine = probe.waits[w0:]
            per_job.append((phase, alg, slen, len(key), len(mine),
                            sum(1 for w in mine if w[2])))
        waits = probe.waits[waits0:]
        during = [w for w in waits if w[2]]
        if during:
            env.loop.error(f"phase {phase}: {len(during)} cycles with a key beat offered and not "
                           f"taken while S was read, first at {during[:4]}")
        dut._log.info("phase %d (stall_prob %.2f): key-port cycles with a waiting beat %d, of "
                      "them while S was read %d (INFO: the rest wait for the padding unit's "
                      "key step after S)", phase, stall_prob, len(waits), len(during))
    probe.task.kill()
    for row in per_job:
        dut._log.info("phase %d %s S %3d key %2d: waiting-beat cycles %d, during the S read "
                      "%d", *row)
    fetches = ks.requests(op=KEY_REQ_FETCH)
    if len(fetches) != len(jobs):
        env.loop.error(f"{len(fetches)} FETCHes for {len(jobs)} KMAC jobs")
    env.summary("kmac_key")
    env.finish()
