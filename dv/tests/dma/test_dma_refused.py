"""Results DMA, refused ring set-up (interfaces page, ring registers): enabling a ring with a
base not aligned to 4 KiB, a base beyond 40 bits, a size code outside 1..16, or a size that
takes the ring's end beyond 2^40 is refused: RING_STATUS shows refused (W1C) and not running,
no burst of that ring and no error event follow, and the epoch ring running beside it keeps
every record. After the clear, a correct enable of the same ring works."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_test_base import DmaTestBase

# (what, low base bits set, BASE_HI bits set, size code, whole base or None for the ring's own)
BAD_SETUPS = (
    ("base bit 11 set", 0x800, 0, 4, None),
    ("base bit 4 set", 0x010, 0, 4, None),
    ("base beyond 40 bits", 0, 0x100, 4, None),
    ("base bit 63", 0, 0x8000_0000, 4, None),
    ("size code 0", 0, 0, 0, None),
    ("size code 17", 0, 0, 17, None),
    ("size code 31", 0, 0, 31, None),
    # The last 4 KiB page of the address space with the fewest slots that pass 2^40.
    ("ring end beyond 2^40", 0, 0, None, 0xFF_FFFF_F000),
)


@pyuvm.test()
class DmaRefusedTest(DmaTestBase):
    SEED = 1111

    async def run_body(self):
        await self.enable_ring(rm.RING_EPOCH, size_code=4)
        self.epoch.gap = 30
        for target in (rm.RING_MAP, rm.RING_SNAP):
            for what, lo_bits, hi, size_code, whole in BAD_SETUPS:
                self.send_epochs(8)
                base = self.ring_base(target) if whole is None else whole
                if size_code is None:
                    slot = rm.BEAT_BYTES * self.slot_beats[target]
                    size_code = next(k for k in range(1, 17) if (slot << k) > rm.PAGE_BYTES)
                aws = len(self.sb.aw_log)
                await self.regs.ring_write(target, rm.BASE_LO, (base & 0xFFFFF000) | lo_bits)
                await self.regs.ring_write(target, rm.BASE_HI, (base >> 32) | hi)
                await self.regs.ring_write(target, rm.CTRL, rm.ctrl_value(size_code & 0x1F))
                status = await self.regs.ring_read(target, rm.STATUS)
                name = f"{rm.RING_NAMES[target]} ring, {what}"
                assert status & rm.STATUS_REFUSED, f"{name}: RING_STATUS {status:#x}, not refused"
                assert not status & rm.STATUS_RUNNING, f"{name}: RING_STATUS {status:#x} running"
                await self.sleep_cycles(400)
                assert not [a for a in self.sb.aw_log[aws:] if a[0] == target], \
                    f"{name}: a burst of the refused ring"
                await self.regs.ring_write(target, rm.STATUS, rm.STATUS_REFUSED)
                status = await self.regs.ring_read(target, rm.STATUS)
                assert not status & rm.STATUS_REFUSED, f"{name}: refused bit not cleared " \
                    f"(RING_STATUS {status:#x})"
                await self.regs.ring_write(target, rm.CTRL, 0)
            assert not self.sb.error_events, "a refused enable raised the error event"
            # After the refusals a correct enable works.
            await self.enable_ring(target, size_code=2)
            self.send_beat_records(target, 5, 1, 6)
            await self.drain()
        await self.check_idle()
        await self.final_checks()
        self.report(f"refused: {2 * len(BAD_SETUPS)} bad enables refused, epoch ring kept "
                    f"{self.sb.rings[rm.RING_EPOCH].consumed} records")
