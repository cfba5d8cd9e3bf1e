"""acg_fifo_async: a one-sided reset at a random phase never shows a valid flag with a torn word."""

import random

import pyuvm
from cocotb.triggers import RisingEdge

from sim.torn_word_checker import TornWordChecker
from test_fifo_async_reset import FifoAsyncResetTest


@pyuvm.test()
class FifoAsyncResetTornTest(FifoAsyncResetTest):
    """The resets under traffic of FifoAsyncResetTest, with a consumer flop's view checked.

    Besides the scoreboard (no spurious, lost or duplicated word across a reset), a consumer
    flop of the destination domain whose reset is not asserted must never be able to capture
    dst_valid_o with a dst_data_o that was not presented whole: when the source side is reset,
    the destination outputs change only at destination clock edges, or valid falls with the
    word held (TornWordChecker). The source is reset more often, with more resets per phase and
    the output mostly stalled, so that the FIFO holds words at most of the assertions.
    """

    PHASES = [
        (400, 0.0, 0.2),
        (400, 0.3, 0.5),
        (400, 0.0, 0.1),
        (400, 0.1, 0.9),
    ]
    RESETS_PER_PHASE = 12

    def start_checks(self):
        super().start_checks()
        self.torn = TornWordChecker(self.dst_if.clk, self.dst_if.valid, self.dst_if.data,
                                    self.dst_if.rst_n, "fifo destination").start()

    async def traffic_hook(self, phase_index):
        for _ in range(self.RESETS_PER_PHASE):
            for _ in range(random.randrange(20, 80)):
                await RisingEdge(self.src_if.clk)
            side = self.src_if if random.random() < 0.75 else self.dst_if
            await self.pulse_reset(side)

    def check_phase(self):
        super().check_phase()
        self.logger.info(f"output changes between destination edges: "
                         f"{self.torn.changes_between_edges}")
