"""Proves that the harness's output protocol checker fires: with the record sink holding ready
low, the test plants a record valid at the checker's input (the harness's chk_plant_rec_i) for
one cycle, so that valid falls without a transfer. acg_tb_loop_checker must stop the simulation
with its assertion loop_rec_valid_held (the runner checks the message); the simulator's stop is
the expected outcome."""

import pyuvm
from cocotb.regression import SimFailure
from cocotb.triggers import ClockCycles, FallingEdge

from loop_test_base import LoopTestBase


@pyuvm.test(expect_error=SimFailure)
class LoopCheckerFiresTest(LoopTestBase):
    REC_STALL_PCT = 100

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        await ClockCycles(self.dut.clk, 4)
        await FallingEdge(self.dut.clk)
        self.dut.chk_plant_rec_i.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.chk_plant_rec_i.value = 0
        await ClockCycles(self.dut.clk, 8)
        self.drop_objection()
        raise AssertionError("the checker did not stop the simulation")
