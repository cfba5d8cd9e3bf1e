"""Results DMA, record-before-index ordering (requirements invariant; formats page, "Rings and
ring indices"): the memory holds B responses back in long bursts while AW and W flow, so that
many records are written but not yet acknowledged; the harness polls RING_WR of every ring
continuously and the scoreboard checks each value read: it may expose a record only when every
beat of it came back OKAY on B, and the record read from memory at that moment must already
equal the model's. The test counts the polls that saw records written but not acknowledged, so
that the check demonstrably had something to catch."""

import random

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_mem import pause_bursty
from env.dma.dma_test_base import DmaTestBase


@pyuvm.test()
class DmaOrderingTest(DmaTestBase):
    SEED = 1414

    async def run_body(self):
        rng = random.Random(self.SEED)
        for r, size in ((rm.RING_EPOCH, 5), (rm.RING_MAP, 3), (rm.RING_SNAP, 3)):
            await self.enable_ring(r, size_code=size)
        self.sb.rings[rm.RING_EPOCH].drop_ok = True
        self.mem.set_pause("b", pause_bursty(random.Random(rng.random()), 0.7, 120))
        self.mem.set_pause("aw", pause_bursty(random.Random(rng.random()), 0.1, 4))
        # Polls that saw a record whose beats were all on W but not all acknowledged.
        window = {"polls": 0}
        observe = self.sb._observe

        def counting(ring, value, where):
            written = sum(1 for b in ring.bursts if b.gen == ring.gen)
            if written and ring.acked_prefix < max(k for b in ring.bursts if b.gen == ring.gen
                                                   for k in b.records):
                window["polls"] += 1
            observe(ring, value, where)

        self.sb._observe = counting
        self.epoch.gap = 10
        for _ in range(5):
            self.send_epochs(40)
            self.send_beat_records(rm.RING_MAP, 8, 1, min(32, self.slot_beats[rm.RING_MAP]))
            self.send_beat_records(rm.RING_SNAP, 8, 1, min(32, self.slot_beats[rm.RING_SNAP]))
            await self.drain(limit_cycles=300_000)
        self.mem.set_pause_all(lambda ch: None)
        await self.check_idle()
        await self.final_checks()
        checks = len(self.sb.wr_log)
        assert window["polls"] >= 20, f"only {window['polls']} RING_WR reads with written but " \
            f"unacknowledged records: the B holds did not open the window"
        self.report(f"ordering: {checks} RING_WR values checked, {window['polls']} of them "
                    f"with written records not yet acknowledged")
