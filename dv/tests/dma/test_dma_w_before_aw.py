"""Results DMA against a memory that accepts every W beat of a burst before its AW (AMBA AXI
Protocol Specification, "Dependencies between channel handshake signals"; the unit page:
a subordinate that takes all beats before the address is served without deadlock). Every ring
and the read client run for three rounds, each within 20,000 core cycles of progress; every
record is matched bit for bit; the monitor's handshakes show every burst's last W beat
accepted before its AW."""

import pyuvm

from env.dma.dma_order_case import busy_rings, write_bursts
from env.dma.dma_test_base import DmaTestBase


@pyuvm.test()
class DmaWBeforeAwTest(DmaTestBase):
    SEED = 2102
    MEM_PROFILE = "w_before_aw"

    async def run_body(self):
        await busy_rings(self)
        bursts = write_bursts(self.sb)
        late = [(r, aw, w) for r, aw, _, w in bursts if aw <= w]
        assert bursts, "no write burst"
        assert not late, f"{len(late)} AW handshakes not after the last W beat of their burst " \
            f"(ring, AW cycle, last W cycle), first {late[0]}"
        self.report(f"w before aw: {len(bursts)} write bursts, all beats of each accepted before "
                    f"its AW; records per ring {[ring.consumed for ring in self.sb.rings]}")
