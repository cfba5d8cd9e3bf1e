"""Results DMA, ring-full policy (formats page, "Rings and ring indices"; interfaces page,
RING_DROPPED): the host stops releasing records. The epoch ring fills its slots (RING_STATUS
full), holds further records in its queue and then drops the newest ones, counting them in
RING_DROPPED; no unread slot is overwritten; after
the release the queued records, which are the oldest ones, are written in input order and
traffic goes on. The correlation-map ring, full, back-pressures its input instead and loses
nothing."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_test_base import DmaTestBase


@pyuvm.test()
class DmaRingFullTest(DmaTestBase):
    SEED = 1010

    async def run_body(self):
        r = rm.RING_EPOCH
        ring = self.sb.rings[r]
        await self.enable_ring(r, size_code=2)
        await self.hold_rd(r)
        ring.drop_ok = True
        self.epoch.gap = 10
        offered = 4 + 30
        self.send_epochs(offered)
        await self.wait_for("inputs taken", lambda: not self.epoch.busy(), 20_000)
        await self.wait_for("idle", lambda: bool(int(self.dut.idle_o.value)) or
                            ring.wr_seen >= 4, 20_000)
        await self.sleep_cycles(2000)
        assert ring.wr_seen == 4, f"RING_WR = {ring.wr_seen} with RD = 0 and 4 slots"
        status = await self.regs.ring_read(r, rm.STATUS)
        assert status & rm.STATUS_FULL, f"RING_STATUS {status:#x}: full not set"
        assert status & rm.STATUS_RUNNING, f"RING_STATUS {status:#x}: not running while full"
        dropped = await self.regs.ring_read(r, rm.DROPPED) - ring.dropped_base
        assert 0 < dropped < offered - 4, f"RING_DROPPED = {dropped} of {offered - 4} records " \
            f"beyond the slots: the queue must hold some and drop the rest"
        queued = offered - 4 - dropped
        # Release: the queued records are the next ones in input order.
        await self.release_rd(r, 4)
        await self.wait_exposed(r, 4 + queued)
        await self.sleep_cycles(1000)
        assert ring.wr_seen == 4 + queued, f"RING_WR = {ring.wr_seen} after the release, " \
            f"{4 + queued} records were held"
        assert ring.skipped == 0, f"{ring.skipped} older records skipped: the newest must " \
            f"be the ones dropped"
        status = await self.regs.ring_read(r, rm.STATUS)
        assert not status & rm.STATUS_FULL, f"RING_STATUS {status:#x}: full after the release"
        await self.drain()
        await self.final_checks(expect_dropped={r: dropped})
        # Traffic after the full episode: with the cooperative memory nothing is lost at a
        # moderate rate; the adversarial memory's long response latencies may fill the four
        # slots again, and every record then dropped must be counted exactly.
        ring.drop_ok = self.mem.adversarial
        self.epoch.gap = 40
        self.send_epochs(20)
        await self.drain()
        await self.final_checks()
        # ---- The map ring back-pressures its input when full -------------------------------
        m = rm.RING_MAP
        cmap = self.sb.rings[m]
        await self.enable_ring(m, size_code=1)
        await self.hold_rd(m)
        self.send_beat_records(m, 12, 1, 8)
        await self.wait_exposed(m, 2)
        await self.sleep_cycles(3000)
        assert cmap.wr_seen == 2, f"map ring: RING_WR = {cmap.wr_seen} with 2 slots"
        assert self.map.busy(), "map ring full: the input was not back-pressured"
        await self.release_rd(m, 2)
        await self.drain(limit_cycles=100_000)
        assert cmap.consumed == 12, f"map ring: {cmap.consumed} of 12 records written"
        await self.final_checks(expect_dropped={r: ring.skipped, m: 0})
        self.report(f"ring full: epoch ring held {queued} records in its queue and dropped "
                    f"{dropped}; longest input wait {self.epoch.max_wait} cycles; map ring "
                    f"held its input, all 12 written")
