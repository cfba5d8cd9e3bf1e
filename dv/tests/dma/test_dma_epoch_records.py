"""Results DMA, epoch records: random epoch inputs (every field of epoch_rec_in_t at random)
go through the epoch ring; each record in memory equals the reference model's packing bit for
bit when RING_WR exposes it and again at the end, records keep their input order, and the
ring's slots follow each other from the base."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_test_base import DmaTestBase


@pyuvm.test()
class DmaEpochRecordsTest(DmaTestBase):
    SEED = 101

    async def run_body(self):
        await self.enable_ring(rm.RING_EPOCH, size_code=7)
        self.epoch.gap = 24
        self.send_epochs(60)
        await self.drain()
        # A second group back to back.
        self.epoch.gap = 0
        self.send_epochs(60)
        await self.drain()
        await self.check_idle()
        ring = self.sb.rings[rm.RING_EPOCH]
        assert ring.consumed == 120, f"{ring.consumed} records exposed, 120 offered"
        await self.final_checks()
        self.report(f"epoch records: {ring.consumed} records matched, {len(self.sb.aw_log)} "
                    f"bursts, longest input wait {self.epoch.max_wait} core cycles")
