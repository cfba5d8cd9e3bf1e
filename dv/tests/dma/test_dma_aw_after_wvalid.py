"""Results DMA against a memory that raises AWREADY only after it has seen WVALID of the burst
(AMBA AXI Protocol Specification, "Dependencies between channel handshake signals": a
subordinate may wait for WVALID before AWREADY; the unit page, "Write issue and the AXI4 write
channels": W does not wait for AWREADY). Every ring and the read client run for three rounds;
each round must expose every record within 20,000 core cycles of the last one offered, or the
test fails as stuck with the number of records the DMA holds. Every record is matched bit for
bit and every scoreboard rule holds; the monitor's handshakes show every AW accepted after the
first W beat of its burst (the scenario really happened)."""

import pyuvm

from env.dma.dma_order_case import busy_rings, write_bursts
from env.dma.dma_test_base import DmaTestBase


@pyuvm.test()
class DmaAwAfterWvalidTest(DmaTestBase):
    SEED = 2101
    MEM_PROFILE = "aw_after_wvalid"

    async def run_body(self):
        await busy_rings(self)
        bursts = write_bursts(self.sb)
        early = [(r, aw, w) for r, aw, w, _ in bursts if aw <= w]
        assert bursts, "no write burst"
        assert not early, f"{len(early)} AW handshakes not after the first W beat of their " \
            f"burst (ring, AW cycle, first W cycle), first {early[0]}"
        self.report(f"aw after wvalid: {len(bursts)} write bursts, each AW accepted after the "
                    f"first W beat of its burst; records per ring "
                    f"{[ring.consumed for ring in self.sb.rings]}")
