"""Results DMA, ring wrap-around: an epoch ring of four slots and a correlation-map ring of two
slots run many laps while the host releases records with a random lag. Every record is matched
bit for bit when RING_WR exposes it; the write index counts records without wrapping to the slot
count (slot = index mod size); no burst ever writes a slot the host has not released; at the end
every slot holds the last record matched in it and RING_WR equals the number of records."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_test_base import DmaTestBase


@pyuvm.test()
class DmaRingWrapTest(DmaTestBase):
    SEED = 303

    async def run_body(self):
        epoch = self.sb.rings[rm.RING_EPOCH]
        cmap = self.sb.rings[rm.RING_MAP]
        await self.enable_ring(rm.RING_EPOCH, size_code=2)
        await self.enable_ring(rm.RING_MAP, size_code=1)
        self.sb.rd_lag[rm.RING_EPOCH] = 120
        self.sb.rd_lag[rm.RING_MAP] = 60
        # A four-slot ring with a lagging host may fill and drop records: the drops must be
        # the newest ones and RING_DROPPED must count them exactly (final_checks).
        epoch.drop_ok = True
        self.epoch.gap = 60
        self.map.idle_prob = 0.2
        n_epoch, n_map = 64, 24
        self.send_epochs(n_epoch)
        self.send_beat_records(rm.RING_MAP, n_map, 1, min(40, self.slot_beats[rm.RING_MAP]))
        await self.drain(limit_cycles=200_000)
        await self.check_idle()
        assert cmap.consumed == n_map, f"map ring: {cmap.consumed} of {n_map} exposed"
        wr = await self.regs.ring_read(rm.RING_MAP, rm.WR)
        assert wr == n_map, f"map ring: RING_WR = {wr} after {n_map} records"
        await self.final_checks()
        dropped = epoch.skipped
        wr = await self.regs.ring_read(rm.RING_EPOCH, rm.WR)
        assert wr == epoch.consumed == n_epoch - dropped, f"epoch ring: RING_WR = {wr}, " \
            f"{epoch.consumed} matched, {dropped} dropped of {n_epoch}"
        assert epoch.consumed >= 4 * epoch.size, f"epoch ring: only {epoch.consumed} records"
        laps = epoch.consumed // epoch.size
        await self.check_slots(rm.RING_EPOCH)
        await self.check_slots(rm.RING_MAP)
        self.report(f"ring wrap: epoch ring {laps} laps of {epoch.size} slots ({dropped} "
                    f"records dropped and counted), map ring "
                    f"{n_map // cmap.size} laps of {cmap.size} slots")
