"""Results DMA, write-data utilization (requirements target: at least 80 % when coalesced):
epoch records offered a little faster than the bus can take them, with interrupt coalescing
(count 16), a large ring and a host that releases records promptly, no memory back-pressure
(env/dma/dma_stream_case.py). Utilization is the fraction of bus cycles with a W handshake between
the first and the last W beat of the measured stream; it is printed and must reach the target.
Records the queue drops when the input outruns the bus are counted exactly in RING_DROPPED."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_stream_case import coalesced_stream
from env.dma.dma_test_base import DmaTestBase

TARGET = 0.80
RECORDS = 240


@pyuvm.test()
class DmaUtilizationTest(DmaTestBase):
    SEED = 1616

    async def run_body(self):
        ring = self.sb.rings[rm.RING_EPOCH]
        res = await coalesced_stream(self, RECORDS, 200_000)
        util = res.util / 100
        self.report(f"utilization: {res.beats} W beats in {res.span} bus cycles = "
                    f"{100 * util:.1f} % (target {100 * TARGET:.0f} %), {res.bursts} bursts of "
                    f"{res.mean_beats:.1f} beats on average, {ring.consumed} records written, "
                    f"{ring.skipped} dropped")
        assert util >= TARGET, f"write-data utilization {100 * util:.1f} % below the " \
            f"{100 * TARGET:.0f} % target"
