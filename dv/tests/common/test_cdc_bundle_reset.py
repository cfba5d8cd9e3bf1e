"""acg_cdc_bundle: one-sided resets at random phases under traffic; no torn or spurious word."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from pyuvm import ConfigDB

from sim.crossing_reset_window import CrossingResetWindow
from sim.reset_tracker import ResetTracker
from sim.torn_word_checker import TornWordChecker
from test_cdc_bundle_random import CdcBundleRandomTest


@pyuvm.test()
class CdcBundleResetTest(CdcBundleRandomTest):
    """Resets the source or the destination side at random instants of its clock period while
    random words cross.

    A reset of either side empties the crossing: a word in flight is lost, none is created or
    duplicated, later words arrive once and in order (the scoreboard drops the words accepted
    before each assertion). dst_valid_o is a one-cycle pulse. A consumer flop of the
    destination domain whose reset is not asserted never sees dst_valid_o with a word that was
    not sent whole: across a source-side reset, dst_valid_o and dst_data_o change only at
    destination clock edges, or valid falls with the word held (TornWordChecker). After each
    reset the source takes words again within a bounded time. Most resets hit the source side,
    the side whose assertion reaches the destination outputs.
    """

    PHASES = [
        (300, 0.0, 1.0),
        (300, 0.5, 1.0),
        (300, 0.0, 1.0),
    ]
    RESETS_PER_PHASE = 40

    def configure(self):
        self.tracker = ResetTracker([self.src_if.rst_n, self.dst_if.rst_n])
        ConfigDB().set(None, "*", "tracker", self.tracker)
        # Stages of the clear handshake: the plusarg where the harness takes one, else the
        # cells' default of 2.
        stages = int(cocotb.plusargs.get("stages", 2))
        self.window = CrossingResetWindow(self.src_if, self.dst_if, stages, None)
        ConfigDB().set(None, "*", "reset_window", self.window)
        self.resets = {"input": 0, "output": 0}
        self.src_ps = int(cocotb.plusargs["src_clk_period_ps"])
        self.dst_ps = int(cocotb.plusargs["dst_clk_period_ps"])

    async def reset(self):
        self.tracker.start()
        self.window.start()
        await super().reset()

    def start_checks(self):
        self.torn = TornWordChecker(self.dst_if.clk, self.dst_if.valid, self.dst_if.data,
                                    self.dst_if.rst_n, "cdc bundle destination").start()
        cocotb.start_soon(self.check_pulse())

    async def check_pulse(self):
        last_valid = False
        while True:
            await RisingEdge(self.dst_if.clk)
            await ReadOnly()
            valid = bool(int(self.dst_if.valid.value))
            assert not (valid and last_valid), "dst_valid_o high in two consecutive cycles"
            last_valid = valid

    async def traffic_hook(self, phase_index):
        for _ in range(self.RESETS_PER_PHASE):
            for _ in range(random.randrange(5, 40)):
                await RisingEdge(self.src_if.clk)
            side = self.src_if if random.random() < 0.75 else self.dst_if
            await self.pulse_reset(side)

    async def pulse_reset(self, side):
        """Asserts and releases the reset of one side at random points of its clock period."""
        period = self.src_ps if side is self.src_if else self.dst_ps
        await RisingEdge(side.clk)
        await Timer(random.randrange(1, period), "ps")
        side.rst_n.value = 0
        self.resets[side.name] += 1
        for _ in range(random.randrange(1, 6)):
            await RisingEdge(side.clk)
        await Timer(random.randrange(1, period), "ps")
        side.rst_n.value = 1

    def check_phase(self):
        super().check_phase()
        assert self.resets["input"] and self.resets["output"], f"resets applied: {self.resets}"
        self.logger.info(f"resets: {self.resets}, words dropped by resets: "
                         f"{self.env.scoreboard.flushed}, output changes between edges: "
                         f"{self.torn.changes_between_edges}")
