"""test_vfy_latency: test_latency's measurement (64-byte SHA-256 job, idle engine, fixed 20-cycle
memory, doorbell write handshake to the completion record's BRESP, worst of three runs) with
queue 0's VERIFY policy set (QREG_CTRL[2]): the job runs as a primary and a copy on two cores
and its digest leaves through a compare channel. Target <= 330 aclk (the recompute option's
figure, doc/units/verify.rst); a miss prints MISS and fails the test. Runs only in the
datacenter_rot_verify configuration. With the read DMA's one-read-stream pairing not built yet,
the copy reads the source a second time, so the figure includes that second read."""

import pyuvm

import hce_tlm as tlm
from test_latency import test_latency

QCTRL_VERIFY = 1 << 2


@pyuvm.test()
class test_vfy_latency(test_latency):
    SEED = 607
    LIMIT = 330
    PERF_NAME = "latency_vfy_sha256_64B_aclk"

    async def setup_latency_queue(self):
        env = self.env
        if not env.cfg.verify_built:
            env.sb.error(f"test_vfy_latency needs the VERIFY build, not {env.cfg.name}")
        await super().setup_latency_queue()
        # enable, CONTINUE, weight 1, VERIFY policy
        await env.driver.csr.qwrite(0, tlm.QREG_CTRL, 1 | QCTRL_VERIFY | (1 << 8))
