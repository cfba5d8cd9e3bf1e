"""Results DMA against a memory that returns write responses out of order across AXI IDs,
the most recently completed ID first, with latencies up to 320 bus cycles (AMBA AXI Protocol
Specification, "Transaction ordering": only responses of one ID keep their order). Every ring
and the read client run; the scoreboard pairs each B with the oldest burst of its ID and checks
every RING_WR value against the OKAY responses of its ring only; every record is matched bit
for bit. The monitor's handshakes must show at least 20 responses that overtook an older burst
of another ID."""

import pyuvm

from env.dma.dma_order_case import busy_rings
from env.dma.dma_test_base import DmaTestBase


def overtakes(sb) -> int:
    """B responses that came while an older write burst of another ID was still open."""
    order = {}
    for n, (bid, addr, _, _) in enumerate(sb.aw_log):
        order.setdefault(bid, []).append(n)
    taken = {bid: 0 for bid in order}
    open_bursts = set(range(len(sb.aw_log)))
    count = 0
    for bid, _, _, _ in sb.b_log:
        n = order[bid][taken[bid]]
        taken[bid] += 1
        if any(m < n for m in open_bursts if sb.aw_log[m][0] != bid):
            count += 1
        open_bursts.discard(n)
    return count


@pyuvm.test()
class DmaBReorderTest(DmaTestBase):
    SEED = 2103
    MEM_PROFILE = "b_reorder"

    async def run_body(self):
        await busy_rings(self, rounds=4, epochs=30, beat_records=8)
        count = overtakes(self.sb)
        assert count >= 20, f"only {count} write responses overtook an older burst of another ID"
        self.report(f"b reorder: {count} of {len(self.sb.b_log)} write responses overtook an "
                    f"older burst of another ID; records per ring "
                    f"{[ring.consumed for ring in self.sb.rings]}")
