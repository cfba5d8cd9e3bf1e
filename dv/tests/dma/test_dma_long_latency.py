"""Results DMA against a memory with long pipelined latencies: every write response 200 to
600 bus cycles after its burst, every read 100 to 300 cycles with idle cycles between beats,
all orderings mixed. The epoch ring streams records back to back into 128 slots and the
correlation-map ring takes one-beat records (a burst each), so many bursts are in flight at
once. Every record is matched bit for bit; the monitor's counts of bursts between AW and B
must reach 16 for the epoch ring and never exceed Cfg.dma_ring_bursts (24 in both shipped
configurations, unit page "Bursts in flight and the response latency") per ring or 72 in
all; read bursts between AR and RLAST never exceed four (unit page, "Read path")."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_test_base import DESC_OFFSET, DmaTestBase

RING_BURSTS = 24
READS_IN_FLIGHT = 4


@pyuvm.test()
class DmaLongLatencyTest(DmaTestBase):
    SEED = 2104
    MEM_PROFILE = "long_latency"

    async def run_body(self):
        for r, size in ((rm.RING_EPOCH, 7), (rm.RING_MAP, 6), (rm.RING_SNAP, 3)):
            await self.enable_ring(r, size_code=size)
        self.epoch.gap = 0
        self.map.idle_prob = 0.0
        for rnd in range(3):
            self.send_epochs(80)
            self.send_beat_records(rm.RING_MAP, 40, 1, 1)
            self.send_beat_records(rm.RING_SNAP, 4, 8, 24)
            for k in range(6):
                self.reader.request(DESC_OFFSET + 0x2000 * rnd + 0x200 * k, 16 + 8 * k)
            await self.drain(limit_cycles=300_000)
        await self.check_idle()
        await self.final_checks()
        peak = self.sb.max_in_flight
        assert peak[rm.RING_EPOCH] >= 16, f"epoch ring: at most {peak[0]} bursts in flight, " \
            "the latency did not fill the pipeline"
        for r in range(rm.NUM_RINGS):
            assert peak[r] <= RING_BURSTS, f"{rm.RING_NAMES[r]} ring: {peak[r]} write bursts " \
                f"between AW and B, more than the {RING_BURSTS} a ring may have in flight"
        assert self.sb.max_in_flight_all <= 3 * RING_BURSTS
        reads = self.sb.max_reads_open
        assert 2 <= reads <= READS_IN_FLIGHT, f"{reads} read bursts between AR and RLAST at " \
            f"most, the read path keeps up to {READS_IN_FLIGHT} in flight"
        self.report(f"long latency: write bursts in flight per ring at most {peak[:3]} "
                    f"({self.sb.max_in_flight_all} in all), read bursts {reads}; records per "
                    f"ring {[ring.consumed for ring in self.sb.rings]}")
