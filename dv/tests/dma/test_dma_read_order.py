"""Results DMA read path against a memory that answers reads late (up to 250 bus cycles), with
idle cycles between beats and RVALID withheld at random, interleaving read data across IDs where
it can: requests of 1 to 255 beats, across 4 KiB pages, while the rings write. Every beat reaches
the read client with the memory's response and, when OKAY, the memory's data, and `last` on the
final beat of its request; the AR bursts cover the requested beats in order, never cross
4 KiB, have at most 16 beats and ID 3 (so read data of this manager cannot interleave: the
subordinate's interleaving has one ID to work with, which the test reports); at most four
read bursts are between AR and RLAST, and at least three are, under these latencies."""

import pyuvm

from agents.axi_mem.axi_mem_cfg import profile
from agents.axi_mem.latency import Latency
from env.regs import regmap as rm
from env.dma.dma_test_base import DESC_OFFSET, DmaTestBase


@pyuvm.test()
class DmaReadOrderTest(DmaTestBase):
    SEED = 2105
    MEM_CFG = profile("adversarial").replace(
        name="read_order", r_latency=Latency(20, 120, tail_prob=0.2, tail_lo=150, tail_hi=250),
        r_gap=Latency(0, 4), busy=(("r", 0.3), ("ar", 0.2), ("w", 0.1)))

    async def run_body(self):
        for r, size in ((rm.RING_EPOCH, 5), (rm.RING_MAP, 3)):
            await self.enable_ring(r, size_code=size)
        self.epoch.gap = 20
        self.reader.busy_prob = 0.3
        lengths = (1, 2, 15, 16, 17, 40, 100, 255)
        for rnd in range(2):
            self.send_epochs(20)
            self.send_beat_records(rm.RING_MAP, 6, 1, 16)
            for k, beats in enumerate(lengths):
                # Starts near the end of a page, so that requests cross 4 KiB.
                self.reader.request(DESC_OFFSET + 0x4000 * rnd + 0x1000 * k - 0x30 * k, beats)
            await self.drain(limit_cycles=300_000)
        await self.check_idle()
        await self.final_checks()
        ids = {ar.id for ar in self.sb.ar_log}
        assert ids == {rm.READ_ID}, f"read IDs {sorted(ids)}"
        reads = self.sb.max_reads_open
        assert 3 <= reads <= 4, f"{reads} read bursts between AR and RLAST at most"
        self.report(f"read order: {len(self.sb.ar_log)} read bursts, {self.reader.beats_checked} "
                    f"beats checked, up to {reads} in flight, one read ID: "
                    f"{self.mem.stats['r_interleaved']} interleavings")
