"""acg_fifo_async: reset of either side under traffic and on an idle FIFO."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from pyuvm import ConfigDB

from fifo_async_test_base import FifoAsyncTestBase
from sim.crossing_reset_window import CrossingResetWindow
from sim.reset_tracker import ResetTracker


@pyuvm.test()
class FifoAsyncResetTest(FifoAsyncTestBase):
    """Resets one side at a time, at random instants, while the FIFO moves random traffic.

    A reset of either side empties the whole FIFO: the scoreboard drops every word accepted
    before the assertion and not yet delivered, and any later word must be one accepted after
    it, in order (no spurious, lost or duplicated word). A transfer sampled before an assertion
    that comes before the next clock edge is not counted. Half of the resets come while the
    source is idle; after them the output must stay empty and the input must take words again.
    """

    THROUGHPUT_WORDS = 32
    PHASES = [
        (400, 0.3, 0.6),
        (400, 0.0, 0.3),
        (400, 0.6, 1.0),
        (400, 0.1, 0.9),
    ]

    def configure(self):
        self.tracker = ResetTracker([self.src_if.rst_n, self.dst_if.rst_n])
        ConfigDB().set(None, "*", "tracker", self.tracker)
        # Stages of the clear handshake: the plusarg where the harness takes one, else the
        # cells' default of 2.
        stages = int(cocotb.plusargs.get("stages", 2))
        self.window = CrossingResetWindow(self.src_if, self.dst_if, stages, None)
        ConfigDB().set(None, "*", "reset_window", self.window)
        self.resets = {"input": 0, "output": 0}

    async def reset(self):
        self.tracker.start()
        self.window.start()
        await super().reset()

    async def traffic_hook(self, phase_index):
        for _ in range(3):
            for _ in range(random.randrange(30, 200)):
                await RisingEdge(self.src_if.clk)
            side = random.choice([self.src_if, self.dst_if])
            if random.random() < 0.5:
                await self.pulse_reset(side)
            else:
                await self.idle_reset(side)

    async def pulse_reset(self, side):
        """Asserts and releases the reset of one side at random points of its clock period."""
        period = self.src_ps if side is self.src_if else self.dst_ps
        await RisingEdge(side.clk)
        await Timer(random.randrange(1, period), "ps")
        side.rst_n.value = 0
        self.resets[side.name] += 1
        for _ in range(random.randrange(1, 8)):
            await RisingEdge(side.clk)
        await Timer(random.randrange(1, period), "ps")
        side.rst_n.value = 1

    async def idle_reset(self, side):
        """Resets with the source idle, then checks that both sides are empty and usable."""
        env = self.env
        env.driver.paused = True
        while not env.driver.idle:
            await RisingEdge(self.src_if.clk)
        await self.pulse_reset(side)
        # Long enough for the reset and pointer synchronizers of both halves to settle.
        for _ in range(16):
            await RisingEdge(self.src_if.clk)
            await RisingEdge(self.dst_if.clk)
        for _ in range(30):
            await RisingEdge(self.dst_if.clk)
            await ReadOnly()
            assert not int(self.dst_if.valid.value), "dst_valid_o high after a reset of an idle FIFO"
        await RisingEdge(self.src_if.clk)
        await ReadOnly()
        assert int(self.src_if.ready.value), "src_ready_o low after a reset of an idle FIFO"
        assert not self.env.scoreboard.expected, "words expected after the reset"
        await RisingEdge(self.src_if.clk)
        env.driver.paused = False

    def check_phase(self):
        super().check_phase()
        assert self.resets["input"] and self.resets["output"], f"resets applied: {self.resets}"
        self.logger.info(f"resets: {self.resets}, words dropped by resets: "
                         f"{self.env.scoreboard.flushed}")
