"""Results DMA epoch input under ordinary back-pressure (unit page, "When a record is dropped";
registers page, RING_DROPPED): the memory withholds W, AW and B and answers every write 100 to
300 bus cycles late (AWREADY does not wait for W here), while epoch records arrive back to back
faster than the bus drains them. The ring has 256 slots and the host releases records within a
few dozen cycles, so it always has a free slot: the DMA must hold the epoch input (epoch_ready
low) rather than drop, and RING_DROPPED must stay exactly 0 with every record exposed and
matched in input order. The test shows the scenario held: the input waited at least 50 core
cycles at a time, and RING_WR - RING_RD never reached the slot count (the ring was never
full). The correlation-map and snapshot rings, held the same way, lose nothing either."""

import pyuvm

from agents.axi_mem.axi_mem_cfg import profile
from agents.axi_mem.latency import Latency
from env.regs import regmap as rm
from env.dma.dma_test_base import DmaTestBase


@pyuvm.test()
class DmaHoldNoDropTest(DmaTestBase):
    SEED = 2108
    MEM_CFG = profile("adversarial").replace(
        name="back_pressure", aw_order="free", b_order="random",
        b_latency=Latency(100, 300), busy=(("w", 0.5), ("aw", 0.3), ("b", 0.2)))

    async def run_body(self):
        sizes = {rm.RING_EPOCH: 8, rm.RING_MAP: 4, rm.RING_SNAP: 3}
        for r, size in sizes.items():
            await self.enable_ring(r, size_code=size)
            self.sb.rd_lag[r] = 40
        self.epoch.gap = 0
        self.map.idle_prob = self.snap.idle_prob = 0.0
        for _ in range(3):
            self.send_epochs(120)
            self.send_beat_records(rm.RING_MAP, 10, 4, 33)
            self.send_beat_records(rm.RING_SNAP, 4, 16, 64)
            await self.drain(limit_cycles=400_000)
        await self.check_idle()
        await self.final_checks(expect_dropped={r: 0 for r in sizes})
        fill = self.sb.rings[rm.RING_EPOCH].max_unread
        assert fill < 1 << sizes[rm.RING_EPOCH], f"the epoch ring held {fill} unread records: " \
            f"full, the case without a free slot"
        assert self.epoch.max_wait >= 50, f"the epoch input waited at most " \
            f"{self.epoch.max_wait} core cycles: the back-pressure never reached it"
        counts = [ring.consumed for ring in self.sb.rings]
        self.report(f"hold no drop: records per ring {counts}, none dropped; the epoch input "
                    f"waited up to {self.epoch.max_wait} core cycles, at most {fill} unread "
                    f"records in {1 << sizes[rm.RING_EPOCH]} slots")
