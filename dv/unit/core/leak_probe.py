"""Sampling probe of the fixed-versus-random leakage test (doc/units/masking, Leakage test).
Watches the masked sequencer and, in the key block's permutation (the job's second), reads every
bit of both share banks, both block-buffer shares (the key path registers) and the compressed
outputs of the DOM registers at the named samples: K (the key block's start cycle), L1 (the
cycle after), N0 and N23 (the cycle after round 0's and round 23's N cycle), C0 and C23 (the
cycle after their C cycles); a register that holds between two samples is read once. Transitions (old xor new of each flop, the Hamming-distance model
of register power) are formed from K to L1 and from N23 to C23 for the banks."""

from tb_cycle_loop import reader

KEY_PERM = 1  # the job's permutations: 0 cSHAKE prefix block, 1 key block, 2.. message


class LeakProbe:
    def __init__(self, loop, dut):
        core = dut.u_core
        msk = core.gen_masked
        self.rd = {
            "b0": reader(core.u_bank.lane_q),
            "b1": reader(msk.u_bank1.lane_q),
            "bb0": reader(core.u_bbuf.words_q),
            "bb1": reader(msk.u_bbuf1.words_q),
            "q0": reader(msk.u_keccak_round_masked.q0),
            "q1": reader(msk.u_keccak_round_masked.q1),
        }
        self.lin = reader(msk.u_mctl.lin_o)
        self.dom = reader(msk.u_mctl.dom_en_o)
        self.bwe = reader(msk.u_mctl.bank_we_o)
        self.rnd = reader(msk.u_mctl.rnd_q)
        self.perm = -1
        self.pending = []  # sample names to take in the next cycle
        self.obs = {}

    def new_run(self):
        """Start a job: returns the observations of the previous one."""
        obs = self.obs
        self.obs = {}
        self.perm = -1
        self.pending = []
        return obs

    def reset(self):
        self.pending = []

    def drive(self, cycle):
        pass

    def _take(self, name, regs):
        for r in regs:
            self.obs[f"{name}_{r}"] = self.rd[r]()

    def sample(self, cycle):
        for name in self.pending:
            if name == "L1":
                # The block buffer holds the key block from K to L1 (taken once, at K).
                self._take("L1", ("b0", "b1"))
                self.obs["T_KL_b0"] = self.obs["K_b0"] ^ self.obs["L1_b0"]
                self.obs["T_KL_b1"] = self.obs["K_b1"] ^ self.obs["L1_b1"]
            elif name == "N0":
                # The banks hold from L1 to N0 (an N cycle does not write them).
                self._take(name, ("q0", "q1"))
            elif name == "N23":
                # The DOM outputs of round 23 are what C23 writes (iota adds a constant).
                self._take(name, ("b0", "b1"))
            elif name == "C0":
                self._take(name, ("b0", "b1"))
            elif name == "C23":
                self._take(name, ("b0", "b1"))
                self.obs["T_NC23_b0"] = self.obs["N23_b0"] ^ self.obs["C23_b0"]
                self.obs["T_NC23_b1"] = self.obs["N23_b1"] ^ self.obs["C23_b1"]
        self.pending = []
        if self.lin():
            self.perm += 1
            if self.perm == KEY_PERM:
                self._take("K", ("b0", "b1", "bb0", "bb1"))
                self.pending.append("L1")
            return
        if self.perm != KEY_PERM:
            return
        rnd = self.rnd()
        if rnd not in (0, 23):
            return
        if self.dom():
            self.pending.append(f"N{rnd}")
        elif self.bwe():
            self.pending.append(f"C{rnd}")
