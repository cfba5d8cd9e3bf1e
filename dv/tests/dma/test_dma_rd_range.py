"""Results DMA host read index range (registers page, RING_RD; unit page, "Ring-full policy
and the host read index"): while a ring runs, a RING_RD write must lie within
RING_WR - 2^size .. RING_WR (modulo 2^32, RING_WR - value <= 2^size); any other value answers
SLVERR and leaves RING_RD unchanged, a value inside the range answers OKAY and is taken. The test
holds RING_WR still (ring full, nothing queued) and writes values just outside both ends, far
outside, at both ends and backwards inside the range; after more records it repeats the ends
at the new RING_WR; on a freshly enabled ring (RING_WR = 0) the range wraps below 0 modulo 2^32.
While the ring is idle any value is taken, and the next enable sets RING_RD to 0."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_test_base import DmaTestBase

SIZE_CODE = 3
SLOTS = 1 << SIZE_CODE
MASK = 0xFFFFFFFF


@pyuvm.test()
class DmaRdRangeTest(DmaTestBase):
    SEED = 2110

    async def rd_write(self, r: int, value: int, legal: bool, note: str) -> None:
        ring = self.sb.rings[r]
        before = await self.regs.ring_read(r, rm.RD)
        if legal:
            self.sb.set_rd(r, value)
        _, error = await self.regs.access(rm.reg(r, rm.RD), True, value & MASK)
        after = await self.regs.ring_read(r, rm.RD)
        what = f"{rm.RING_NAMES[r]} ring, RING_WR {ring.wr_seen}: RING_RD = {value & MASK:#x} " \
            f"({note})"
        if legal:
            assert not error, f"{what}: SLVERR for a value inside the range"
            assert after == value & MASK, f"{what}: RING_RD reads {after:#x}"
            ring.rd_acked = value
        else:
            assert error, f"{what}: accepted outside RING_WR - {SLOTS} .. RING_WR"
            assert after == before, f"{what}: refused, but RING_RD moved from {before:#x} " \
                f"to {after:#x}"
        self.checks += 1

    async def fill(self, r: int, count: int) -> None:
        """count more records, all exposed."""
        ring = self.sb.rings[r]
        want = ring.wr_seen + count
        self.send_epochs(count)
        await self.wait_exposed(r, want)
        await self.sleep_cycles(200)
        wr = await self.regs.ring_read(r, rm.WR)
        assert wr == want, f"RING_WR = {wr}, {want} records"

    async def run_body(self):
        self.checks = 0
        r = rm.RING_EPOCH
        ring = self.sb.rings[r]
        await self.enable_ring(r, size_code=SIZE_CODE)
        await self.hold_rd(r)
        self.epoch.gap = 30
        # ---- Full ring, RING_WR = 8 and nothing queued: the range is 0 .. 8 ---------------
        await self.fill(r, SLOTS)
        for value, note in ((SLOTS + 1, "one above RING_WR"), (-1, "one below RING_WR - size"),
                            (0x8000_0000, "far outside"), (SLOTS + 0x1_0000, "far above")):
            await self.rd_write(r, value, False, note)
        await self.rd_write(r, 0, True, "RING_WR - size")
        await self.rd_write(r, SLOTS, True, "RING_WR")
        await self.rd_write(r, 3, True, "backwards inside the range")
        await self.rd_write(r, SLOTS, True, "RING_WR again")
        # ---- More records: the range moves with RING_WR (13 - 8 .. 13) ---------------------
        await self.fill(r, 5)
        wr = SLOTS + 5
        await self.rd_write(r, wr - SLOTS - 1, False, "one below RING_WR - size")
        await self.rd_write(r, wr + 1, False, "one above RING_WR")
        await self.rd_write(r, wr - SLOTS, True, "RING_WR - size")
        await self.rd_write(r, wr, True, "RING_WR")
        # ---- Idle: any value is taken; the enable sets RING_RD to 0 ------------------------
        await self.disable_ring(r)
        await self.check_idle()
        _, error = await self.regs.access(rm.reg(r, rm.RD), True, 0x1234_5678)
        value = await self.regs.ring_read(r, rm.RD)
        assert not error and value == 0x1234_5678, f"idle ring: RING_RD write answered " \
            f"error {error}, reads {value:#x}"
        # ---- A fresh run, RING_WR = 0: the range wraps to 2^32 - 8 .. 0 --------------------
        await self.enable_ring(r, size_code=SIZE_CODE)
        await self.hold_rd(r)
        await self.rd_write(r, -SLOTS - 1, False, "2^32 - size - 1, below the range")
        await self.rd_write(r, 1, False, "one above RING_WR")
        await self.rd_write(r, -SLOTS, True, "2^32 - size, RING_WR - size modulo 2^32")
        await self.rd_write(r, 0, True, "RING_WR")
        self.sb.rd_mode[r] = "follow"
        await self.fill(r, 3)
        await self.drain()
        await self.check_idle()
        await self.final_checks()
        self.report(f"rd range: {self.checks} RING_RD writes answered as the range requires")
