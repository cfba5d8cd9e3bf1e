"""Proves that the harness's output protocol checker fires: with the map sink holding ready
low, the test plants a map valid at the checker's input (the harness's chk_plant_valid_i) for
one cycle, so that valid falls without a transfer. acg_tb_acq_checker must stop the simulation
with its assertion acq_map_valid_held (the runner checks the message); the simulator's stop is
the expected outcome."""

import pyuvm
from cocotb.regression import SimFailure
from cocotb.triggers import ClockCycles, FallingEdge

from env.acq.acq_test_base import AcqTestBase


@pyuvm.test(expect_error=SimFailure)
class AcqCheckerFiresTest(AcqTestBase):
    SEED = 6020

    async def run_body(self):
        self.sb.min_jobs = 0
        self.sink.set_stall(100)
        await ClockCycles(self.dut.clk_o, 4)
        await FallingEdge(self.dut.clk_o)
        self.dut.chk_plant_valid_i.value = 1
        await FallingEdge(self.dut.clk_o)
        self.dut.chk_plant_valid_i.value = 0
        await ClockCycles(self.dut.clk_o, 8)
        raise AssertionError("the checker did not stop the simulation")
