"""Rejection-sampler unit test (hce_sampler).

Input at the core's cadence (one rate block per 28 cycles), output always ready: ML-KEM
SampleNTT (2-byte) is never refused a word; the ML-DSA RejNTTPoly (4-byte) figure is printed (it
needs 28 output words per SHAKE128 block, the output path's limit).
"""

import cocotb

import hce_sample_model as m
from sampler_env import new_env


@cocotb.test()
async def test_throughput(dut):
    """Input at the core's cadence (one rate block per 28 cycles), output always ready:
    ML-KEM SampleNTT (2-byte) is never refused a word; the ML-DSA RejNTTPoly (4-byte) figure is
    printed (it needs 28 output words per SHAKE128 block, the output path's limit)."""
    env = await new_env(dut, 5)
    rng = env.rng
    for n in (256, 1024):
        st = await env.check_job("shake128", rng.randbytes(34), 12, 12, m.ML_KEM_Q, n, 2,
                                 cadence=True)
        dut._log.info("SampleNTT N=%d: %d input stalls, %d cycles first word in to last out, "
                      "%d blocks", n, st["stalls"], st["cycles"], st["blocks"])
        assert st["stalls"] == 0, "sampler refused a squeeze word at the XOF cadence"
    for n in (256, 1024):
        st = await env.check_job("shake128", rng.randbytes(34), 24, 23, m.ML_DSA_Q, n, 4,
                                 cadence=True)
        dut._log.info("RejNTTPoly N=%d (4-byte): %d input stalls, %d cycles, %d blocks", n,
                      st["stalls"], st["cycles"], st["blocks"])
