"""Records every par_err_o pulse of the core; a pulse while no injection is expected is an
error."""


class ParityMonitor:
    def __init__(self, loop, dut):
        self.loop = loop
        self.dut = dut
        self.allow = False
        self.events = []  # (cycle, par_err, par_grp)

    def reset(self):
        pass

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        err = int(self.dut.par_err_o.value)
        if err:
            grp = int(self.dut.par_grp_o.value)
            self.events.append((cycle, err, grp))
            if not self.allow:
                self.loop.error(f"par_err_o={err:#b} par_grp_o={grp:#06b} without injection")
