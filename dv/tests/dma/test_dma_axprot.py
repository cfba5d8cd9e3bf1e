"""Results DMA manager attributes (integration page, "AXI4 manager attributes"): every write
burst of every ring and every read burst carries AxPROT = 0b010 (unprivileged, Non-secure, data)
and AxCACHE = 0b0011; writes also AWLOCK and AWQOS 0 (the scoreboard checks each handshake the
memory agent's monitor reports). The test counts the bursts of each kind seen, so the check is
shown to have run on all of them."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_test_base import DESC_OFFSET, DmaTestBase


@pyuvm.test()
class DmaAxprotTest(DmaTestBase):
    SEED = 2106

    async def run_body(self):
        for r, size in ((rm.RING_EPOCH, 4), (rm.RING_MAP, 2), (rm.RING_SNAP, 2)):
            await self.enable_ring(r, size_code=size)
        self.epoch.gap = 16
        self.send_epochs(20)
        for r in (rm.RING_MAP, rm.RING_SNAP):
            self.send_beat_records(r, 4, 1, 20)
        for k in range(4):
            self.reader.request(DESC_OFFSET + 0x100 * k, 4 + 8 * k)
        await self.drain()
        await self.check_idle()
        await self.final_checks()
        per_ring = [sum(1 for a in self.sb.aw_log if a[0] == r) for r in range(rm.NUM_RINGS)]
        ar_prot = {ar.prot for ar in self.sb.ar_log}
        assert all(n >= 2 for n in per_ring), f"write bursts per ring {per_ring}"
        assert ar_prot == {rm.AR_PROT}, f"ARPROT values {sorted(ar_prot)}"
        assert len(self.sb.ar_log) >= 4, f"{len(self.sb.ar_log)} read bursts"
        self.report(f"axprot: {per_ring} write bursts per ring and {len(self.sb.ar_log)} read "
                    f"bursts, all with AxPROT 0b010")
