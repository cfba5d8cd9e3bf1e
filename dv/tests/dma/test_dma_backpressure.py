"""Results DMA, random back-pressure: the memory pauses AW, W and B (and AR and R for the read
client), first at random per cycle, then in long bursty holds, while every ring and the read
client run. Every record is matched bit for bit, every rule of the scoreboard holds, and any
epoch record the queue had to drop under the longest holds is counted exactly in
RING_DROPPED; the longest wait of the epoch input is reported."""

import random

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_mem import pause_bursty, pause_random
from env.dma.dma_test_base import DESC_OFFSET, DmaTestBase


@pyuvm.test()
class DmaBackpressureTest(DmaTestBase):
    SEED = 707

    async def traffic(self, rounds):
        for rnd in range(rounds):
            self.send_epochs(24)
            self.send_beat_records(rm.RING_MAP, 5, 1, min(40, self.slot_beats[rm.RING_MAP]))
            self.send_beat_records(rm.RING_SNAP, 4, 1, min(40, self.slot_beats[rm.RING_SNAP]))
            for k in range(4):
                self.reader.request(DESC_OFFSET + 0x1000 * rnd + 64 * k, 4)
            await self.drain(limit_cycles=300_000)

    async def run_body(self):
        rng = random.Random(self.SEED)
        for r, size in ((rm.RING_EPOCH, 4), (rm.RING_MAP, 2), (rm.RING_SNAP, 2)):
            await self.enable_ring(r, size_code=size)
            self.sb.rd_lag[r] = 200
        self.sb.rings[rm.RING_EPOCH].drop_ok = True
        self.epoch.gap = 16
        self.map.idle_prob = self.snap.idle_prob = 0.2
        self.reader.busy_prob = 0.3
        # ---- Random pauses on every channel --------------------------------------------------
        self.mem.set_pause_all(lambda ch: pause_random(random.Random(rng.random()), 0.5))
        await self.traffic(3)
        # ---- Long holds: B and W held for up to 80 cycles ----------------------------------
        self.mem.set_pause_all(lambda ch: pause_bursty(random.Random(rng.random()),
                                                       0.6 if ch in ("w", "b") else 0.3, 80))
        await self.traffic(3)
        self.mem.set_pause_all(lambda ch: None)
        await self.check_idle()
        await self.final_checks()
        counts = [self.sb.rings[r].consumed for r in range(rm.NUM_RINGS)]
        self.report(f"backpressure: records per ring {counts}, epoch records dropped "
                    f"{self.sb.rings[rm.RING_EPOCH].skipped}, longest epoch input wait "
                    f"{self.epoch.max_wait} cycles, {self.reader.beats_checked} read beats")
