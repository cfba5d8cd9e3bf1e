"""Proves that the ordering check of the DMA scoreboard fires: the test delays the B responses
of the epoch ring on their way from the monitor to the scoreboard by 3,000 core cycles, so that
the scoreboard believes the records unacknowledged when RING_WR exposes them; it must report
"exposes record N, whose data have not all been acknowledged" (the runner checks the
message) and the test fails as expected."""

import cocotb
import pyuvm
from cocotb.triggers import Timer

from env.regs import regmap as rm
from env.dma.dma_test_base import DmaTestBase


@pyuvm.test(expect_fail=True)
class DmaOrderingFiresTest(DmaTestBase):
    SEED = 1515

    def connect_phase(self):
        super().connect_phase()
        on_b = self.sb.on_b
        core_ps = self.core_ps

        async def later(bid, resp, cycle):
            await Timer(3000 * core_ps, "ps")
            on_b(bid, resp, cycle)

        def delayed(bid, resp, cycle):
            if bid == rm.RING_EPOCH:
                cocotb.start_soon(later(bid, resp, cycle))
            else:
                on_b(bid, resp, cycle)

        self.sb.on_b = delayed

    async def run_body(self):
        await self.enable_ring(rm.RING_EPOCH, size_code=4)
        # Only the ordering check may fire: the event check would see the late B too.
        self.sb.rings[rm.RING_EPOCH].event_check = False
        self.epoch.gap = 20
        self.send_epochs(20)
        await self.drain()
        await self.final_checks()
