"""Silent state-bank fault (doc/units/verify.rst, Silent-fault injection), core built with
SILENT_INJ: armed before a job, the injection flips the chosen bit of the lane's next round
write (Keccak any lane, SHA-2 a, e and the new schedule word) together with its parity. The
job's digest is the model's wrong result for that flip (hce_hash_model sha2_compress_fault,
keccak_f_fault), no parity error is reported, par_inj_fired_o pulses once per arm, and the next
job without injection is correct."""

import cocotb

import hce_hash_model as model
from core_env import CoreEnv
from tb_cycle_loop import reader

R_A, R_E, R_W15 = 16, 20, 15


class Fired:
    def __init__(self, dut):
        self.r = reader(dut.par_inj_fired_o)
        self.cycles = []

    def reset(self):
        pass

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if self.r():
            self.cycles.append(cycle)


def keccak_fault_job(env, alg, msg, job_id, lane, bit, dbl):
    """A one-block SHA-3/SHAKE job with the silent fault armed before its block: the flip hits
    the lane's write of round 0 of the first permutation."""
    flip = (1 << bit) | ((1 << (bit ^ 32)) if dbl else 0)
    blocks = model.keccak_blocks(alg, msg)
    assert len(blocks) == 1
    env.init(alg, 0b01)
    env.seq.add(("sinj", 1, dbl, lane, bit))
    env.block(alg, {0: blocks[0]})
    state = model.keccak_f_fault(model.keccak_absorb_block([0] * 25, blocks[0]), 0, lane, flip)
    good = model.keccak_f(model.keccak_absorb_block([0] * 25, blocks[0]))
    out = model.digest_bytes(alg)
    exp = model.keccak_squeeze(state, model.rate_bytes(alg), out)
    assert exp != model.keccak_squeeze(good, model.rate_bytes(alg), out), "flip without effect"
    env.seq.add(("wait_idle",))
    env.seq.add(("sinj", 0, 0, 0, 0))
    env.squeeze(f"{alg} silent lane {lane} bit {bit}", job_id, 0, alg, 0, out, True, exp,
                env.keccak_dig_check(alg, state))


def sha2_fault_job(env, alg, msg, job_id, lane, var, bank_lane, bit):
    """A SHA-2 job whose first block takes the silent fault after round 0 (a, e) or in W16."""
    w = model.sha2_word_bits(alg)
    flip_word = 1 << (bit % w)
    mask = 1 << lane if w == 32 else 0b01
    blocks = model.sha2_pad(alg, msg)
    env.init(alg, mask)
    env.seq.add(("sinj", 1, 0, bank_lane, bit))
    state = model.sha2_iv(alg)
    for i, blk in enumerate(blocks):
        env.block(alg, {lane: blk} if w == 32 else {0: blk})
        if i == 0:
            env.seq.add(("wait_idle",))
            env.seq.add(("sinj", 0, 0, 0, 0))
            state = model.sha2_compress_fault(alg, state, blk, 0, var, flip_word)
        else:
            state = model.sha2_compress(alg, state, blk)
    exp = model.sha2_state_bytes(alg, state)[:model.digest_bytes(alg)]
    assert exp != model.sha2_finish(alg, model.sha2_states(alg, msg)[-1]), "flip without effect"
    env.squeeze(f"{alg} lane {lane} silent {var} bit {bit}", job_id, lane, alg, 0, len(exp),
                True, exp, env.sha2_dig_check(alg, lane, state))


@cocotb.test()
async def test_core_sinj(dut):
    env = CoreEnv(dut, seed=2020)
    fired = env.loop.add(Fired(dut))
    await env.start()
    rng = env.rng
    cases = 0

    keccak_fault_job(env, "sha3_256", rng.randbytes(60), 1, 7, 9, 0)
    keccak_fault_job(env, "shake256", rng.randbytes(100), 2, 0, 5, 1)
    keccak_fault_job(env, "sha3_512", rng.randbytes(20), 3, 24, 63, 0)
    cases += 3
    sha2_fault_job(env, "sha512", rng.randbytes(150), 4, 0, "a", R_A, 40)
    sha2_fault_job(env, "sha256", rng.randbytes(70), 5, 0, "e", R_E, 3)
    sha2_fault_job(env, "sha256", rng.randbytes(30), 6, 1, "a", R_A, 35)
    sha2_fault_job(env, "sha256", rng.randbytes(30), 7, 0, "w", R_W15, 17)
    cases += 4
    # Disarmed: clean jobs give correct digests.
    env.sha2_job("sha256", rng.randbytes(100), 8)
    env.keccak_job("sha3_256", rng.randbytes(100), 9)
    await env.drain()
    await env.loop.cycles(5)
    if len(fired.cycles) != cases:
        env.loop.error(f"par_inj_fired_o pulsed {len(fired.cycles)} times for {cases} arms")
    env.finish()
