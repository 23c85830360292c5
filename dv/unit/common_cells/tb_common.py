"""Clock, reset and cycle helpers shared by the common-cell tests (no test in this file).

Convention: inputs are driven at the falling edge; after ReadOnly() the combinational outputs
show what the next rising edge samples, so a valid && ready seen there is a transfer.
"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLK_PS = 2000
CLK2_PS = 2500

# Idle values of every harness input.
IDLE = {
    "fifo_in_valid_i": 0,
    "fifo_in_data_i": 0,
    "fifo_out_ready_i": 0,
    "skid_in_valid_i": 0,
    "skid_in_data_i": 0,
    "skid_out_ready_i": 0,
    "rr_req_i": 0,
    "rr_accept_i": 0,
    "wrr_req_i": 0,
    "wrr_weight_i": 0,
    "wrr_accept_i": 0,
    "cr_take_i": 0,
    "cr_give_i": 0,
    "ps_src_pulse_i": 0,
    "ra_src_valid_i": 0,
    "ra_src_data_i": 0,
    "ra_dst_ready_i": 0,
    "rs_arst_ni": 0,
    "s2_d_i": 0,
    "sc_enable_i": 0,
    "sc_interval_i": 0,
    "sc_rd_en_i": 0,
    "sc_rd_addr_i": 0,
    "sc_wr_en_i": 0,
    "sc_wr_addr_i": 0,
    "sc_wr_data_i": 0,
    "sc_inj_i": 0,
}


async def start(dut, clk2_ps=CLK2_PS):
    """Starts both clocks, drives every input idle and applies both resets."""
    for name, value in IDLE.items():
        getattr(dut, name).value = value
    dut.rst_ni.value = 0
    dut.rst2_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, CLK_PS, unit="ps").start())
    cocotb.start_soon(Clock(dut.clk2_i, clk2_ps, unit="ps").start())
    for _ in range(4):
        await RisingEdge(dut.clk_i)
        await RisingEdge(dut.clk2_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk2_i)
    dut.rst2_ni.value = 1
    await RisingEdge(dut.clk_i)


async def reset_main(dut, cycles=3):
    """Asserts rst_ni at once (asynchronously) and releases it at a falling edge."""
    dut.rst_ni.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def settle():
    await ReadOnly()


class Watchdog:
    """Counts cycles of a loop; fails past the limit."""

    def __init__(self, limit, what):
        self.limit = limit
        self.what = what
        self.cycles = 0

    def tick(self):
        self.cycles += 1
        assert self.cycles <= self.limit, f"watchdog: {self.what} exceeded {self.limit} cycles"
