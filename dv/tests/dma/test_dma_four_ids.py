"""Results DMA, the four AXI IDs (integration page, "AXI4 manager attributes"): the epoch,
correlation-map and snapshot rings and the descriptor read client run at once. Every write
burst carries its ring's ID 0..2 and its ring's addresses (the scoreboard follows each ring by
ID), every read burst ID 3; writes of different rings interleave on AW; every record of every
ring and every read beat is checked against memory; read requests that cross a 4 KiB page are
split into bursts that do not."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_test_base import DESC_OFFSET, DmaTestBase


@pyuvm.test()
class DmaFourIdsTest(DmaTestBase):
    SEED = 606

    async def run_body(self):
        for r, size in ((rm.RING_EPOCH, 5), (rm.RING_MAP, 3), (rm.RING_SNAP, 3)):
            await self.enable_ring(r, size_code=size)
        # With every ring sharing the bus the epoch queue may fill: drops are counted exactly.
        self.sb.rings[rm.RING_EPOCH].drop_ok = True
        self.epoch.gap = 24
        self.map.idle_prob = 0.1
        self.snap.idle_prob = 0.1
        self.reader.busy_prob = 0.2
        for rnd in range(3):
            self.send_epochs(30)
            self.send_beat_records(rm.RING_MAP, 8, 1, min(48, self.slot_beats[rm.RING_MAP]))
            self.send_beat_records(rm.RING_SNAP, 6, 1, min(64, self.slot_beats[rm.RING_SNAP]))
            for k in range(8):
                self.reader.request(DESC_OFFSET + 0x1000 * rnd + 64 * k, 4)
            # Longer reads, one across a page boundary.
            self.reader.request(DESC_OFFSET + 0x4000 + 0x1000 * rnd - 0x100, 40)
            self.reader.request(DESC_OFFSET + 0x8000 + 0x2000 * rnd, 1)
            await self.drain(limit_cycles=200_000)
        await self.check_idle()
        ids = {bid for bid, _, _, _ in self.sb.aw_log}
        assert ids == {0, 1, 2}, f"write IDs used: {sorted(ids)}"
        read_ids = {ar.id for ar in self.sb.ar_log}
        assert read_ids == {rm.READ_ID}, f"read IDs used: {sorted(read_ids)}"
        switches = sum(1 for a, b in zip(self.sb.aw_log, self.sb.aw_log[1:]) if a[0] != b[0])
        assert switches >= 10, f"only {switches} changes of ID between successive AW bursts"
        await self.final_checks()
        counts = [self.sb.rings[r].consumed for r in range(rm.NUM_RINGS)]
        self.report(f"four ids: records per ring {counts}, {len(self.sb.aw_log)} write bursts "
                    f"with {switches} ID changes, {len(self.sb.ar_log)} read bursts, "
                    f"{self.reader.beats_checked} read beats checked")
