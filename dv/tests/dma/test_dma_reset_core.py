"""Results DMA, core reset alone under traffic: the bus domain keeps running (the AXI4
interconnect is not reset), so the manager port must finish every burst it had started, with
all its beats and its B accepted, and start none until a new enable (see
env/dma/dma_reset_case.py); the ring registers read their reset values and the next round matches
the model."""

import pyuvm

from env.dma.dma_reset_case import reset_under_traffic
from env.dma.dma_test_base import DmaTestBase


@pyuvm.test()
class DmaResetCoreTest(DmaTestBase):
    SEED = 1313

    async def run_body(self):
        self.report("reset core: " + await reset_under_traffic(self, core=True, bus=False,
                                                               delay_cycles=1200))
