"""Results DMA error stops while write responses are reordered across IDs (unit page, "Error
stop", "Write index and ordering"): the memory returns responses the most recently completed ID
first with latencies up to 320 bus cycles and answers SLVERR or DECERR on a random 15 % of the
correlation-map and snapshot rings' bursts, while the epoch ring runs clean. Each stop is
checked as the host sees it (env/dma/dma_stop.py): stopped on error, RING_WR at the run's first
failing burst in its own ring's order, the log naming that burst, RING_DROPPED grown by exactly
the records the run took and never exposed; the other rings still run; the ring is enabled
again. Every exposed record is matched bit for bit, the epoch ring loses nothing, and the error
events are one per stopped run. At least six stops must occur, and at least three error
responses must have overtaken an older burst of another ID."""

import pyuvm

from agents.axi_mem.axi_mem_cfg import profile
from env.regs import regmap as rm
from env.dma.dma_stop import RunTally, handle_stop, other_rings_running
from env.dma.dma_test_base import DmaTestBase

SIZES = {rm.RING_EPOCH: 5, rm.RING_MAP: 3, rm.RING_SNAP: 3}
ERROR_RINGS = (rm.RING_MAP, rm.RING_SNAP)


@pyuvm.test()
class DmaErrReorderTest(DmaTestBase):
    SEED = 2112
    MEM_CFG = profile("b_reorder").replace(name="error_reorder", write_error_rate=0.15,
                                           error_ids=ERROR_RINGS)
    WATCHDOG_CYCLES = 1_500_000

    async def handle_stops(self) -> None:
        for r in ERROR_RINGS:
            if self.sb.rings[r].stop_record is not None:
                await other_rings_running(self, r)
                await handle_stop(self, r, SIZES[r], self.tally[r])

    async def run_body(self):
        self.tally = {r: RunTally() for r in ERROR_RINGS}
        for r, size in SIZES.items():
            await self.enable_ring(r, size_code=size)
            self.sb.rd_lag[r] = 30
        self.epoch.gap = 12
        self.map.idle_prob = self.snap.idle_prob = 0.1
        for _ in range(8):
            self.send_epochs(20)
            for r in ERROR_RINGS:
                self.send_beat_records(r, 12, 1, 12)
            for _ in range(400):
                await self.handle_stops()
                if not self.inputs_busy() and not any(self.sb.outstanding):
                    break
                await self.sleep_cycles(50)
            await self.handle_stops()
            await self.drain(limit_cycles=100_000)
            await self.handle_stops()
        await self.check_idle()
        await self.final_checks()
        stops = sum(t.stops for t in self.tally.values())
        reordered = self.mem.stats["b_error_reordered"]
        epoch = self.sb.rings[rm.RING_EPOCH]
        assert epoch.stop_record is None and epoch.skipped == 0, "the epoch ring was disturbed"
        assert stops >= 6, f"only {stops} error stops"
        assert reordered >= 3, f"only {reordered} error responses overtook another ID's burst"
        self.report(f"error reorder: {stops} stops ({[t.stops for t in self.tally.values()]} "
                    f"map, snapshot), {reordered} error responses overtook another ID's burst, "
                    f"records lost and counted {[t.missing for t in self.tally.values()]}, "
                    f"epoch ring {epoch.consumed} records intact, "
                    f"{len(self.sb.error_events)} error events")
