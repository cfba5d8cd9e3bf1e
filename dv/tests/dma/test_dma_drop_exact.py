"""Results DMA epoch drops counted exactly when the ring is full (unit page, "Rings": the
epoch ring's input queue of 64 beats holds eight handset or ten wearable records; "When a record
is dropped", case 1): the host holds RING_RD at 0 on a ring of four slots while 30 records are
offered far apart. The first four are written and exposed, the next Q (eight or ten) wait in
the queue, every later one is taken at once and dropped: RING_DROPPED = 30 - 4 - Q exactly,
RING_STATUS full, and those records do not wait at the input. When the host releases the ring,
the Q queued records are written next, in input order; nothing else is."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_test_base import DmaTestBase

OFFERED = 30
SLOTS = 4
QUEUE_RECORDS = {8: 8, 4: 10}   # num_fingers -> records the 64-beat queue holds
# "Taken and dropped at once": the record register frees within a record's beats.
DROP_WAIT = 16


@pyuvm.test()
class DmaDropExactTest(DmaTestBase):
    SEED = 2109
    MEM_PROFILE = "plain"

    async def run_body(self):
        r = rm.RING_EPOCH
        ring = self.sb.rings[r]
        queued = QUEUE_RECORDS[self.cfg["num_fingers"]]
        await self.enable_ring(r, size_code=2)
        await self.hold_rd(r)
        ring.drop_ok = True
        self.epoch.gap = 100
        self.epoch.min_gap = 100
        waits = []
        for k in range(OFFERED):
            self.send_epochs(1)
            start = len(self.epoch.accept_cycles)
            await self.wait_for(f"record {k} taken", lambda: len(self.epoch.accept_cycles) > start,
                                2_000, step=4)
            waits.append(self.epoch.max_wait)
            self.epoch.max_wait = 0
            await self.sleep_cycles(80)
        await self.sleep_cycles(2000)
        assert ring.wr_seen == SLOTS, f"RING_WR = {ring.wr_seen} with RD = 0 and {SLOTS} slots"
        status = await self.regs.ring_read(r, rm.STATUS)
        assert status & rm.STATUS_FULL and status & rm.STATUS_RUNNING, \
            f"RING_STATUS {status:#x}: full and running expected"
        dropped = await self.regs.ring_read(r, rm.DROPPED) - ring.dropped_base
        want = OFFERED - SLOTS - queued
        assert dropped == want, f"RING_DROPPED = {dropped}: {OFFERED} offered, {SLOTS} slots " \
            f"and {queued} records in the queue leave {want} dropped"
        late = [(k, w) for k, w in enumerate(waits) if k >= SLOTS + queued and w > DROP_WAIT]
        assert not late, f"records offered with the ring full and the queue full waited " \
            f"(record, core cycles): {late}"
        # ---- Release: the queued records, oldest first, and nothing else -------------------
        await self.release_rd(r, SLOTS)
        await self.wait_exposed(r, SLOTS + queued)
        await self.sleep_cycles(2000)
        assert ring.wr_seen == SLOTS + queued, f"RING_WR = {ring.wr_seen} after the release, " \
            f"{queued} records were queued"
        assert ring.skipped == 0, f"{ring.skipped} older records skipped: the newest must be " \
            f"the ones dropped"
        await self.check_idle()
        await self.final_checks(expect_dropped={r: want})
        self.report(f"drop exact: {SLOTS} written, {queued} queued then written, {dropped} "
                    f"dropped of {OFFERED}; longest wait of a dropped record "
                    f"{max(waits[SLOTS + queued:])} core cycles")
