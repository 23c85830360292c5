"""hce_qm descriptor-buffer ECC: with injection armed, the next descriptor beat written takes
the flip and inj_fired_o pulses once, also when arm is released only some cycles later. A single
flip (data or check bit) is corrected: the job is launched with the unchanged descriptor and a
corrected event is reported. A double flip makes that descriptor complete DESC_ECC with its
buffer slot (queue * 4 + slot) as detail, an uncorrectable event is reported, and the following
descriptors are unaffected."""

import cocotb

import qm_model as m
from qm_config import PARAMS
from qm_tb import INJ, QmTb, enable_all, valid_descs

CODE_W = {16: 137, 8: 72}


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_qm_ecc(dut):
    tb = QmTb(dut, 0xB0_0007, **PARAMS)
    tb.p_doorbell = 0.0
    await tb.start()
    enable_all(tb, sq_log2=4)
    code_w = CODE_W[tb.beat_bytes]
    fetched = [0] * tb.nq
    for rnd in range(16):
        q = tb.rng.randrange(tb.nq)
        dbl = rnd % 2
        bit_a = tb.rng.randrange(code_w)
        bit_b = (bit_a + tb.rng.randrange(1, code_w)) % code_w
        tb.inj = INJ.pack(arm=1, dbl=dbl, bit_a=bit_a, bit_b=bit_b)
        fired, corr, uncorr = tb.inj_fired, tb.evt_corr, tb.evt_uncorr
        await tb.run(5)
        slot = q * 4 + fetched[q] % 4
        status = m.ST_DESC_ECC if dbl else m.ST_OK
        descs = valid_descs(tb, 3, q << 16)
        tb.submit(q, descs, ecc={0: status})
        if dbl:
            tb.queues[q].subs[-3]["detail"] = slot
        fetched[q] += 3
        await tb.run_until(tb.all_done, 5000, f"injection round {rnd}")
        assert tb.inj_fired == fired + 1, "inj_fired_o did not pulse exactly once"
        if dbl:
            assert tb.evt_uncorr > uncorr, "no uncorrectable event"
        else:
            assert tb.evt_corr > corr, "no corrected event"
            assert tb.evt_uncorr == uncorr, "uncorrectable event for a single flip"
    tb.check_all_done()
