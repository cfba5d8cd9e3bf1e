"""Results DMA, bursts and packing. Every burst is checked by the scoreboard (INCR, 16-byte
beats, at most 16 beats, never across 4 KiB or the ring end, the next beat of the ring's slot
order, AXI attributes of the integration page). First, records at random intervals fill a
ring of two 4 KiB pages for several laps, so that bursts start at every slot and meet every
page boundary (the wearable's 96-byte slots straddle pages). Then, with the host holding
RING_RD, records wait in the ring's queue; once released they must leave in packed bursts:
every burst but the last as long as the 16-beat, 4 KiB and ring-end limits allow."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_test_base import DmaTestBase


@pyuvm.test()
class DmaBurstsTest(DmaTestBase):
    SEED = 202

    async def run_body(self):
        r = rm.RING_EPOCH
        ring = self.sb.rings[r]
        slots = 8192 // ring.slot_bytes
        size_code = slots.bit_length() - 1
        # ---- Bursts at every slot and page boundary -----------------------------------------
        await self.enable_ring(r, size_code=size_code)
        # Back to back, the input may outrun the bus: the queue may then drop the newest
        # records, which RING_DROPPED must count exactly (final_checks).
        ring.drop_ok = True
        for gap, count in ((40, 90), (5, 90), (0, 60), (120, 30)):
            self.epoch.gap = gap
            self.send_epochs(count)
            await self.drain()
        lap = (1 << size_code) * ring.slot_bytes
        page_ends = sum(1 for a, n, _ in self.bursts(r) if (a + 16 * n) % rm.PAGE_BYTES == 0)
        starts = {(a - ring.base) // ring.slot_bytes for a, n, _ in self.bursts(r)
                  if (a - ring.base) % ring.slot_bytes == 0}
        dropped = await self.regs.ring_read(r, rm.DROPPED) - ring.dropped_base
        assert ring.consumed + dropped == 270, f"{ring.consumed} records exposed and {dropped} " \
            f"dropped, 270 offered"
        assert dropped <= 60, f"{dropped} records dropped, more than the back-to-back group"
        assert ring.consumed * ring.slot_bytes > 3 * lap, "fewer than three laps"
        assert page_ends >= 3, f"only {page_ends} bursts ended at a 4 KiB boundary"
        self.report(f"bursts: {len(self.bursts(r))} bursts over "
                    f"{ring.consumed * ring.slot_bytes / lap:.1f} laps, {page_ends} ending at a "
                    f"4 KiB boundary, {len(starts)} distinct start slots")
        # ---- Packing of queued records --------------------------------------------------------
        await self.final_checks()
        await self.disable_ring(r)
        await self.check_idle()
        await self.enable_ring(r, size_code=3)
        await self.hold_rd(r)
        self.epoch.gap = 0
        queued = 6  # fits the queue of any design that holds a burst's worth of records
        self.send_epochs(8 + queued)
        await self.wait_exposed(r, 8)
        await self.wait_for("inputs taken", lambda: not self.epoch.busy(), 4_000)
        await self.sleep_cycles(400)
        assert ring.wr_seen == 8, f"RING_WR moved to {ring.wr_seen} with the ring full"
        first = len(self.sb.aw_log)
        await self.release_rd(r, 8)
        await self.drain()
        packed = self.bursts(r, first)
        limits = []
        for a, n, _ in packed:
            offset = a - ring.base
            to_page = (rm.PAGE_BYTES - a % rm.PAGE_BYTES) // 16
            to_end = ((1 << 3) * ring.slot_bytes - offset) // 16
            limits.append(min(rm.BURST_BEATS_MAX, to_page, to_end))
        short = [(hex(a), n, lim) for (a, n, _), lim in zip(packed[:-1], limits[:-1]) if n < lim]
        assert ring.consumed == 8 + queued, f"{ring.consumed - 8} of {queued} queued records " \
            f"written after the release"
        assert not short, f"bursts shorter than the limits allow (addr, beats, limit): {short}"
        self.report(f"packing: {queued} queued records left in {len(packed)} bursts "
                    f"{[n for _, n, _ in packed]}")
        await self.check_idle()
        await self.final_checks()
        await self.check_slots(r)
