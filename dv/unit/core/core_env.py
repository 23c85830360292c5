"""Environment of the hce_core + hce_squeeze unit test: clock, reset, the core program
sequencer, the squeeze command source, the output scoreboard, the parity monitor, and builders
that turn a message into core steps and expected results from the reference model."""

import os
import random

import hce_hash_model as model
from core_sequencer import CoreSequencer
from hce_codes import (ALG_CODE, BLK_WORDS, CORE_BLOCK, CORE_CLEAR, CORE_DIGEST, CORE_INIT,
                       CORE_PERMUTE)
from parity_monitor import ParityMonitor
from ref_digest import library_digest
from sqz_scoreboard import SqzScoreboard
from tb_cycle_loop import CycleLoop
from tb_vr_source import VRSource

M32 = (1 << 32) - 1
M64 = (1 << 64) - 1


def lane_mask_of(lane):
    return 1 << lane


class CoreEnv:
    def __init__(self, dut, seed, ready_prob=1.0, sqz_gap=0.0, cmd_gap=0.0, bb_gap=0.0,
                 watchdog_cycles=400_000):
        self.dut = dut
        # Fixed seeds; HCE_SEED_OFFSET shifts every seed for extra regression runs.
        self.rng = random.Random(seed + int(os.environ.get("HCE_SEED_OFFSET", "0")))
        # The squeeze commands' fb bits draw from their own generator, so the stimulus of
        # every other draw stays that of the fixed seed.
        self.fb_rng = random.Random(seed + 1 + int(os.environ.get("HCE_SEED_OFFSET", "0")))
        self.loop = CycleLoop(dut, dut.clk_i, dut.rst_ni, watchdog_cycles=watchdog_cycles)
        self.seq = self.loop.add(CoreSequencer(self.loop, dut, self.rng, cmd_gap))
        self.sqz = self.loop.add(VRSource(
            self.loop, dut.sqz_cmd_valid_i, dut.sqz_cmd_ready_o,
            {
                "job_id": dut.sqz_cmd_job_id_i,
                "lane": dut.sqz_cmd_lane_i,
                "alg": dut.sqz_cmd_alg_i,
                "skip": dut.sqz_cmd_skip_i,
                "nbytes": dut.sqz_cmd_nbytes_i,
                "last": dut.sqz_cmd_last_i,
                "fb": dut.sqz_cmd_fb_i,
            }, self.rng, sqz_gap, "sqz"))
        self.sb = self.loop.add(SqzScoreboard(self.loop, dut, self.rng, ready_prob))
        self.par = self.loop.add(ParityMonitor(self.loop, dut))
        self.bb_gap = bb_gap
        self.blocks_issued = 0
        self.bb_shadow = [None] * BLK_WORDS  # None: unknown content
        self.log = self.loop.log

    # ---- bring-up -----------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        for sig in (dut.core_cmd_valid_i, dut.bb_wr_valid_i, dut.st_rd_en_i, dut.st_wr_en_i,
                    dut.abort_i, dut.par_inj_arm_i, dut.par_inj_dbl_i, dut.par_inj_bit_a_i,
                    dut.par_inj_bit_b_i, dut.sqz_cmd_valid_i, dut.out_ready_i,
                    dut.core_cmd_op_i, dut.core_cmd_lane_mask_i, dut.core_cmd_alg_i,
                    dut.bb_wr_idx_i, dut.bb_wr_half_mask_i, dut.bb_wr_data_i,
                    dut.st_rd_idx_i, dut.st_rd_bb_i, dut.st_rd_half_i, dut.st_chk_i,
                    dut.st_wr_idx_i, dut.st_wr_half_mask_i, dut.st_wr_data_i,
                    dut.sqz_cmd_job_id_i, dut.sqz_cmd_lane_i, dut.sqz_cmd_alg_i,
                    dut.sqz_cmd_skip_i, dut.sqz_cmd_nbytes_i, dut.sqz_cmd_last_i,
                    dut.core_cmd_mid_i, dut.st_wr_mid_i, dut.sqz_cmd_fb_i, dut.mid_inj_arm_i,
                    dut.mid_inj_dbl_i, dut.mid_inj_bit_a_i, dut.mid_inj_bit_b_i,
                    dut.core_cmd_masked_i, dut.bb_wr_data1_i, dut.seed_valid_i, dut.seed_i,
                    dut.reseed_perms_i, dut.shr_inj_arm_i, dut.shr_inj_dbl_i,
                    dut.shr_inj_bit_a_i, dut.shr_inj_bit_b_i):
            sig.value = 0
        dut.rst_ni.value = 0
        await self.loop.start()
        await self.reset()

    async def reset(self, cycles=5, mid_cycle=False):
        await self.loop.reset(cycles, mid_cycle)
        self.blocks_issued = 0
        self.bb_shadow = [None] * BLK_WORDS
        await self.loop.cycles(2)
        if int(self.dut.busy_o.value):
            self.loop.error("busy_o high after reset")
        if int(self.dut.out_valid_o.value):
            self.loop.error("out_valid_o high after reset")
        if int(self.dut.dig_valid_o.value):
            self.loop.error("dig_valid_o high after reset")

    async def drain(self, max_cycles=200_000, what="program and output"):
        await self.loop.wait_for(
            lambda: self.seq.idle() and self.sqz.idle() and self.sb.idle(), max_cycles, what)

    def finish(self):
        if self.seq.rd_done != self.seq.rd_issued:
            self.loop.error(f"{self.seq.rd_issued} save-port reads issued, "
                            f"{self.seq.rd_done} returned")
        self.loop.check()

    # ---- primitive steps ---------------------------------------------------------------------
    def cmd(self, op, mask, alg="sha256", mid=0):
        self.seq.add(("cmd", op, mask, ALG_CODE[alg], mid))

    def init(self, alg, mask, mid=0):
        self.cmd(CORE_INIT, mask, alg, mid)

    def clear(self):
        """CORE_CLEAR zeroes the block buffer too, so no block word is written before it has
        executed (the core is idle)."""
        self.cmd(CORE_CLEAR, 0b11)
        self.seq.add(("wait_idle",))
        self.bb_shadow = [0] * BLK_WORDS

    def permute(self):
        self.cmd(CORE_PERMUTE, 0b01, "shake128")

    def _bb(self, idx, mask, data):
        if self.bb_gap and self.rng.random() < self.bb_gap:
            self.seq.add(("delay", self.rng.randint(1, 3)))
        self.seq.add(("bb", idx, mask, data))
        if mask == 0b11:
            self.bb_shadow[idx] = data
        else:
            self.bb_shadow[idx] = None

    def block_words(self, alg, blocks):
        """Block-buffer words (idx, half_mask, data) for one block; blocks: lane -> bytes."""
        words = []
        if model.is_keccak(alg):
            blk = blocks[0]
            lanes = model.bytes_to_lanes(blk)
            for i, lane in enumerate(lanes):
                words.append((i, 0b11, lane))
            for i in range(len(lanes), BLK_WORDS):
                if self.bb_shadow[i] != 0:
                    words.append((i, 0b11, 0))
        elif model.sha2_word_bits(alg) == 64:
            blk = blocks[0]
            for i in range(16):
                words.append((i, 0b11, int.from_bytes(blk[8 * i:8 * i + 8], "big")))
        else:
            mask = sum(1 << lane for lane in blocks)
            for i in range(16):
                data = 0
                for lane, blk in blocks.items():
                    data |= int.from_bytes(blk[4 * i:4 * i + 4], "big") << (32 * lane)
                words.append((i, mask, data))
        return words

    def block(self, alg, blocks, mask=None):
        """Write one block (after the previous one was taken) and issue CORE_BLOCK."""
        if mask is None:
            mask = sum(1 << lane for lane in blocks) if model.sha2_word_bits(alg) == 32 \
                and not model.is_keccak(alg) else 0b01
        self.seq.add(("wait_taken", self.blocks_issued))
        for idx, hmask, data in self.block_words(alg, blocks):
            self._bb(idx, hmask, data)
        self.cmd(CORE_BLOCK, mask, alg)
        self.blocks_issued += 1

    def squeeze(self, label, job_id, lane, alg, skip, nbytes, last, expected, dig_check=None,
                fb=None):
        """Issue CORE_DIGEST and the matching squeeze command, in random order. fb: the
        command's feedback bit (random when None: the words are the same either way)."""
        job_id %= 16
        if fb is None:
            fb = int(self.fb_rng.random() < 0.25)
        item = {"job_id": job_id, "lane": lane, "alg": ALG_CODE[alg], "skip": skip,
                "nbytes": nbytes, "last": int(last), "fb": fb}
        push = ("call", lambda cycle, it=item: self.sqz.push(it))
        mask = 0b01 if model.is_keccak(alg) or model.sha2_word_bits(alg) == 64 else 1 << lane
        digest = ("cmd", CORE_DIGEST, mask, ALG_CODE[alg])
        if self.rng.random() < 0.5:
            self.seq.add(push)
            self.seq.add(digest)
        else:
            self.seq.add(digest)
            self.seq.add(push)
        self.sb.expect_dig(label, dig_check)
        self.sb.expect_chunk(label, job_id, expected, fb, lane)

    # ---- digest-copy checks ------------------------------------------------------------------
    @staticmethod
    def sha2_dig_check(alg, lane, state):
        def check(words):
            if model.sha2_word_bits(alg) == 64:
                got = words[:8]
            else:
                got = [(w >> (32 * lane)) & M32 for w in words[:8]]
            if got != list(state):
                return "H " + " ".join(f"{x:x}" for x in got) + " expected " + \
                    " ".join(f"{x:x}" for x in state)
            return None
        return check

    @staticmethod
    def keccak_dig_check(alg, state):
        nl = model.rate_bytes(alg) // 8

        def check(words):
            if words[:nl] != state[:nl]:
                bad = [i for i in range(nl) if words[i] != state[i]]
                return f"lanes {bad} differ, lane {bad[0]}: {words[bad[0]]:#x} " \
                       f"expected {state[bad[0]]:#x}"
            return None
        return check

    # ---- whole jobs --------------------------------------------------------------------------
    def sha2_job(self, alg, msg, job_id, lane=0, skip=0, nbytes=None, init=True, digest=True):
        """One SHA-2 message on one lane. Returns the expected output bytes."""
        mask = 1 << lane if model.sha2_word_bits(alg) == 32 else 0b01
        if init:
            self.init(alg, mask)
        blocks = model.sha2_pad(alg, msg)
        states = model.sha2_states(alg, msg)
        for blk in blocks:
            self.block(alg, {lane: blk} if model.sha2_word_bits(alg) == 32 else {0: blk})
        dig = model.sha2_finish(alg, states[-1])
        if dig != library_digest(alg, msg, len(dig)):
            raise AssertionError(f"{alg} len {len(msg)}: model and hashlib disagree")
        if nbytes is None:
            nbytes = len(dig) - skip
        exp = model.sha2_state_bytes(alg, states[-1])[skip:skip + nbytes]
        if digest:
            self.squeeze(f"{alg} lane {lane} len {len(msg)}", job_id, lane, alg, skip, nbytes,
                         True, exp, self.sha2_dig_check(alg, lane, states[-1]))
        return exp

    def keccak_job(self, alg, msg, job_id, out_len=None, n=b"", s=b"", skip=0, chunk=None):
        """One SHA-3 / SHAKE / cSHAKE message; XOF output over several rate blocks with
        CORE_PERMUTE between digest copies. skip: bytes of the first copy to drop; chunk:
        bytes per squeeze command (default the rest of the rate)."""
        rate = model.rate_bytes(alg)
        if out_len is None:
            out_len = model.digest_bytes(alg)
        self.init(alg, 0b01)
        blocks = model.keccak_blocks(alg, msg, n, s)
        state = [0] * 25
        for blk in blocks:
            self.block(alg, {0: blk})
            state = model.keccak_f(model.keccak_absorb_block(state, blk))
        full = model.keccak_squeeze(state, rate, max(skip + out_len, model.digest_bytes(alg)))
        if model.is_xof(alg):
            ref = library_digest(alg, msg, skip + out_len, n, s)
            ok = full[:skip + out_len] == ref
        else:
            ok = full[:model.digest_bytes(alg)] == library_digest(alg, msg,
                                                                   model.digest_bytes(alg))
        if not ok:
            raise AssertionError(f"{alg} len {len(msg)}: model and hashlib/pycryptodome "
                                 f"disagree")
        expected = full[skip:skip + out_len]
        pos = skip  # squeeze position inside the output stream
        done = 0
        while done < out_len:
            in_blk = pos % rate
            take = min(rate - in_blk, out_len - done)
            if chunk:
                take = min(take, chunk)
            last = done + take >= out_len
            self.squeeze(f"{alg} len {len(msg)} out {out_len} @{done}", job_id, 0, alg,
                         in_blk, take, last, expected[done:done + take],
                         self.keccak_dig_check(alg, state))
            done += take
            pos += take
            if not last and pos % rate == 0:
                self.permute()
                state = model.keccak_f(state)
        return expected

    def dual_job(self, alg0, msg0, alg1, msg1, job0, job1, digest_early=True):
        """Two SHA-224/256 messages in lockstep on lanes 0 and 1; the longer one continues alone.
        digest_early: the shorter lane's digest copy is taken between the other lane's blocks."""
        if alg0 == alg1 and self.rng.random() < 0.5:
            self.init(alg0, 0b11)
        else:
            self.init(alg0, 0b01)
            self.init(alg1, 0b10)
        b0 = model.sha2_pad(alg0, msg0)
        b1 = model.sha2_pad(alg1, msg1)
        s0 = model.sha2_states(alg0, msg0)
        s1 = model.sha2_states(alg1, msg1)
        exp0 = model.sha2_finish(alg0, s0[-1])
        exp1 = model.sha2_finish(alg1, s1[-1])
        if exp0 != library_digest(alg0, msg0, len(exp0)) or \
                exp1 != library_digest(alg1, msg1, len(exp1)):
            raise AssertionError("model and hashlib disagree")
        jobs = {0: (alg0, b0, s0, exp0, job0, len(msg0)), 1: (alg1, b1, s1, exp1, job1,
                                                              len(msg1))}
        done = set()
        for i in range(max(len(b0), len(b1))):
            blocks = {}
            if i < len(b0):
                blocks[0] = b0[i]
            if i < len(b1):
                blocks[1] = b1[i]
            self.block(alg0 if 0 in blocks else alg1, blocks)
            for lane in (0, 1):
                alg, blks, states, exp, job, mlen = jobs[lane]
                if digest_early and lane not in done and i == len(blks) - 1:
                    done.add(lane)
                    self.squeeze(f"dual {alg} lane {lane} len {mlen}", job, lane, alg, 0,
                                 len(exp), True, exp, self.sha2_dig_check(alg, lane, states[-1]))
        for lane in (0, 1):
            alg, blks, states, exp, job, mlen = jobs[lane]
            if lane not in done:
                self.squeeze(f"dual {alg} lane {lane} len {mlen}", job, lane, alg, 0, len(exp),
                             True, exp, self.sha2_dig_check(alg, lane, states[-1]))
        return exp0, exp1

    def lane_stream(self, lane_jobs, first_job_id=0, stall_prob=0.2):
        """SHA-224/256 messages queued per lane: each lane starts its next message (CORE_INIT
        of that lane only) as soon as its previous one is done, while the other lane keeps
        going (in-flight refill); a lane sometimes skips a block slot (waiting for data) so
        the lanes drift apart and rejoin. lane_jobs: lane -> list of (alg, msg)."""
        from collections import deque

        queues = {ln: deque(lane_jobs.get(ln, [])) for ln in (0, 1)}
        cur = {0: None, 1: None}
        msgs = {}
        job = first_job_id
        while True:
            for ln in (0, 1):
                if cur[ln] is None and queues[ln]:
                    alg, msg = queues[ln].popleft()
                    msgs[ln] = msg
                    self.init(alg, 1 << ln)
                    cur[ln] = [alg, model.sha2_pad(alg, msg), model.sha2_states(alg, msg), 0,
                               job % 16, len(msg)]
                    job += 1
            active = [ln for ln in (0, 1) if cur[ln] is not None]
            if not active:
                break
            lanes = list(active)
            if len(lanes) == 2 and self.rng.random() < stall_prob:
                lanes.remove(self.rng.choice(lanes))
            blocks = {ln: cur[ln][1][cur[ln][3]] for ln in lanes}
            self.block(cur[lanes[0]][0], blocks)
            for ln in lanes:
                cur[ln][3] += 1
                alg, blks, states, idx, job_id, mlen = cur[ln]
                if idx == len(blks):
                    dig = model.sha2_finish(alg, states[-1])
                    if dig != library_digest(alg, msgs[ln], len(dig)):
                        raise AssertionError("model and hashlib disagree")
                    skip = self.rng.choice((0, 0, 0, self.rng.randrange(len(dig))))
                    nbytes = self.rng.randrange(1, len(dig) - skip + 1) if skip else len(dig)
                    self.squeeze(f"stream {alg} lane {ln} len {mlen}", job_id, ln, alg, skip,
                                 nbytes, True, dig[skip:skip + nbytes],
                                 self.sha2_dig_check(alg, ln, states[-1]))
                    cur[ln] = None
        return job
