"""Results DMA, SLVERR: the epoch ring's sixth write burst answers SLVERR while the map and
snapshot rings carry traffic (see env/dma/dma_error_case.py for every check): the epoch ring stops
at the failing record with the address and response logged and one error event, the other rings
keep every record, and the epoch ring runs again after the clear and a new enable."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_error_case import error_stop
from env.dma.dma_test_base import DmaTestBase


@pyuvm.test()
class DmaSlverrTest(DmaTestBase):
    SEED = 808

    async def run_body(self):
        self.report("slverr: " + await error_stop(self, rm.RING_EPOCH, rm.RESP_SLVERR, skip=5))
