"""Results DMA, reset under traffic: both resets (core and bus) asserted while every ring writes
under random back-pressure (see env/dma/dma_reset_case.py): every ring register back at its reset
value, idle, no burst until a new enable, and the next round matches the model."""

import pyuvm

from env.dma.dma_reset_case import reset_under_traffic
from env.dma.dma_test_base import DmaTestBase


@pyuvm.test()
class DmaResetTrafficTest(DmaTestBase):
    SEED = 1212

    async def run_body(self):
        self.report("reset traffic: " + await reset_under_traffic(self, core=True, bus=True,
                                                                  delay_cycles=1500))
