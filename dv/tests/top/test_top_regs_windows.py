"""acg_top forwarded register windows.

Ring registers (0x08000, decoded by the results DMA; registers page, "Results DMA rings"), for
each of the three rings: an enable with a base not 4 KiB aligned, a base with a bit above bit
39, a size code of 0 or above 16, or a ring that would end beyond 2^40 is refused
(RING_STATUS = enable refused only, RING_CTRL.enable reads 0, no burst on the AXI4 manager, no
DMA error interrupt, the other rings untouched); a ring that ends exactly at 2^40 is accepted and
runs with RING_WR = RING_RD = 0; an enable while running changes only the coalescing count; RING_RD
written within RING_WR - 2^size .. RING_WR reads back and RING_STATUS.full is set exactly at
RING_WR - RING_RD = 2^size; a disable of a ring with no record returns it to idle; the refused
bit clears by W1C.

Loop window (0x0A000, decoded by the tracking-loop engine; its unit page, "Register window"):
a WRITE of every parameter group to the last channel, the staging registers overwritten, then a
READ of that channel brings the written values back into the staging registers.
"""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from acg_model import loop as lm
from env.regs import dma_regmap as dr
from env.regs import regmap as rm
from env.regs import regs_spec as rs
from env.regs.regs_bus import OKAY
from env.regs.regs_test_base import RegsTestBase

TOP = 1 << dr.ADDR_BITS


@pyuvm.test()
class TopRegsWindowsTest(RegsTestBase):
    """Ring enable checks and the loop window's command path."""

    WATCHDOG_CYCLES = 3_000_000

    async def run_body(self):
        self.aw_seen = 0
        cocotb.start_soon(self.watch_aw())
        for ring in range(dr.NUM_RINGS):
            await self.check_ring(ring)
        raw = await self.expect_read(rm.IRQ_RAW, OKAY, "IRQ_RAW")
        assert not raw & rm.IRQ_DMA_ERROR, f"IRQ_RAW {raw:#x}: a refusal raised the DMA error"
        assert self.aw_seen == 0, f"{self.aw_seen} write bursts issued with no record"
        await self.check_loop_window()

    async def watch_aw(self):
        while True:
            await RisingEdge(self.dut.clk_bus_o)
            if int(self.dut.m_axi_awvalid_o.value):
                self.aw_seen += 1

    # ---- Ring registers ------------------------------------------------------------------------
    def slot_bytes(self, ring: int) -> int:
        return dr.slot_beats(ring, self.cfg) * dr.BEAT_BYTES

    async def ring_status(self, ring: int) -> int:
        return await self.expect_read(dr.reg(ring, dr.STATUS), OKAY, f"RING_STATUS[{ring}]")

    async def enable(self, ring: int, base: int, base_hi: int, size: int, count: int = 0):
        await self.expect_write(dr.reg(ring, dr.BASE_LO), base & rs.MASK32, OKAY, "BASE_LO")
        await self.expect_write(dr.reg(ring, dr.BASE_HI), base_hi, OKAY, "BASE_HI")
        await self.expect_write(dr.reg(ring, dr.CTRL), dr.ctrl_value(size, count), OKAY, "CTRL")

    async def others(self, ring: int) -> dict:
        out = {}
        for r in range(dr.NUM_RINGS):
            if r != ring:
                out[r] = await self.ring_status(r)
        return out

    async def expect_refused(self, ring: int, what: str, base: int, base_hi: int, size: int):
        before = await self.others(ring)
        await self.enable(ring, base, base_hi, size)
        status = await self.ring_status(ring)
        assert status == dr.STATUS_REFUSED, f"ring {ring} {what}: RING_STATUS {status:#x}, " \
            f"expected enable refused only"
        ctrl = await self.expect_read(dr.reg(ring, dr.CTRL), OKAY, "CTRL")
        assert not ctrl & dr.CTRL_ENABLE, f"ring {ring} {what}: RING_CTRL {ctrl:#x} enabled"
        assert await self.others(ring) == before, f"ring {ring} {what}: another ring changed"
        # Clear the refusal (W1C) for the next case.
        await self.expect_write(dr.reg(ring, dr.STATUS), dr.STATUS_REFUSED, OKAY, "STATUS W1C")
        status = await self.ring_status(ring)
        assert status == 0, f"ring {ring}: RING_STATUS {status:#x} after the W1C of bit 2"

    def exact_fit(self, ring: int) -> tuple[int, int]:
        """The smallest size code whose ring is a whole number of 4 KiB pages, and the base
        at which that ring ends exactly at 2^40."""
        slot = self.slot_bytes(ring)
        for size in range(dr.SIZE_CODE_MIN, dr.SIZE_CODE_MAX + 1):
            if (slot << size) % dr.BASE_ALIGN == 0:
                return size, TOP - (slot << size)
        raise AssertionError(f"ring {ring}: no size code fits whole pages")

    async def check_ring(self, ring: int):
        size, base = self.exact_fit(ring)
        lo, hi = base & rs.MASK32, base >> 32
        # Refusals.
        await self.expect_refused(ring, "base [11:0] = 0x100", 0x0010_0100, 0, 4)
        await self.expect_refused(ring, "base [11:0] = 0x010", 0x0010_0010, 0, 4)
        await self.expect_refused(ring, "base bit 40", 0x0010_0000, 0x100, 4)
        await self.expect_refused(ring, "base bit 63", 0x0010_0000, 0x8000_0000, 4)
        await self.expect_refused(ring, "size code 0", 0x0010_0000, 0, 0)
        await self.expect_refused(ring, "size code 17", 0x0010_0000, 0, 17)
        await self.expect_refused(ring, "size code 31", 0x0010_0000, 0, 31)
        over = base + dr.BASE_ALIGN
        await self.expect_refused(ring, "one page beyond 2^40", over & rs.MASK32, over >> 32,
                                  size)
        # The exact-fit ring is at least one page, so twice its size passes 2^40 from the top
        # page.
        await self.expect_refused(ring, "top page, twice the ring", (TOP - 4096) & rs.MASK32,
                                  (TOP - 4096) >> 32, size + 1)
        # Exact fit: accepted; the indices restart at 0 even if RING_RD was written.
        await self.expect_write(dr.reg(ring, dr.RD), 0x55, OKAY, "RD")
        before = await self.others(ring)
        await self.enable(ring, lo, hi, size, count=3)
        await self.core_cycles(4)
        status = await self.ring_status(ring)
        assert status == dr.STATUS_RUNNING, f"ring {ring}: RING_STATUS {status:#x} after an " \
            f"enable ending at 2^40 (base {base:#x}, size code {size})"
        for name, off in (("WR", dr.WR), ("RD", dr.RD)):
            got = await self.expect_read(dr.reg(ring, off), OKAY, name)
            assert got == 0, f"ring {ring}: RING_{name} = {got:#x} after the enable"
        ctrl = await self.expect_read(dr.reg(ring, dr.CTRL), OKAY, "CTRL")
        want = dr.ctrl_value(size, 3)
        assert ctrl == want, f"ring {ring}: RING_CTRL {ctrl:#x}, expected {want:#x}"
        assert await self.others(ring) == before, f"ring {ring}: an enable changed another ring"
        # Enable while running: only the coalescing count changes.
        new_size = dr.SIZE_CODE_MIN if size != dr.SIZE_CODE_MIN else size + 1
        await self.expect_write(dr.reg(ring, dr.CTRL), dr.ctrl_value(new_size, 0x1234), OKAY,
                                "CTRL while running")
        ctrl = await self.expect_read(dr.reg(ring, dr.CTRL), OKAY, "CTRL")
        want = dr.ctrl_value(size, 0x1234)
        assert ctrl == want, f"ring {ring}: RING_CTRL {ctrl:#x} after an enable while " \
            f"running, expected {want:#x} (only the count changes)"
        assert await self.ring_status(ring) == dr.STATUS_RUNNING
        # RING_RD within RING_WR - 2^size .. RING_WR reads back; full exactly when
        # RING_WR - RING_RD = 2^size.
        for k, full in ((1, False), ((1 << size) - 1, False), (1 << size, True), (0, False)):
            rd = (0 - k) & rs.MASK32
            await self.expect_write(dr.reg(ring, dr.RD), rd, OKAY, "RD")
            got = await self.expect_read(dr.reg(ring, dr.RD), OKAY, "RD")
            assert got == rd, f"ring {ring}: RING_RD reads {got:#x}, wrote {rd:#x}"
            status = await self.ring_status(ring)
            want = dr.STATUS_RUNNING | (dr.STATUS_FULL if full else 0)
            assert status == want, f"ring {ring}: RING_STATUS {status:#x} with RING_WR 0, " \
                f"RING_RD {rd:#x}, size code {size}: expected {want:#x}"
        # Disable: idle (no burst was ever issued).
        await self.expect_write(dr.reg(ring, dr.CTRL), dr.ctrl_value(size, 0x1234, False), OKAY,
                                "CTRL disable")
        await self.core_cycles(8)
        status = await self.ring_status(ring)
        assert status == 0, f"ring {ring}: RING_STATUS {status:#x} after the disable"
        ctrl = await self.expect_read(dr.reg(ring, dr.CTRL), OKAY, "CTRL")
        assert not ctrl & dr.CTRL_ENABLE, f"ring {ring}: RING_CTRL {ctrl:#x} after the disable"
        self.report(f"ring {ring}: refusals, exact fit at 2^40 (size code {size}), running "
                    f"enable and disable as specified")

    # ---- Loop window ---------------------------------------------------------------------------
    def random_params(self) -> dict:
        rng = self.rng
        nf = self.cfg["num_fingers"]
        return {"enable": rng.getrandbits(1), "override": rng.getrandbits(1),
                "pilot": rng.getrandbits(1), "band": rng.getrandbits(1),
                "fe": rng.randrange(nf), "fp": rng.randrange(nf), "fl": rng.randrange(nf),
                "lock_sel": rng.getrandbits(1),
                "set_pull": rng.randrange(4 * self.cfg["num_bands"]),
                "set_track": rng.randrange(4 * self.cfg["num_bands"]),
                "set_long": rng.randrange(4 * self.cfg["num_bands"]), "ratio": rng.getrandbits(20),
                "carr_aid": rng.getrandbits(32), "code_aid": rng.getrandbits(32),
                "carr_ovr": rng.getrandbits(32), "code_ovr": rng.getrandbits(32)}

    async def loop_command(self, word: int) -> int:
        base = lm.LOOP_WINDOW
        await self.expect_write(base + lm.REG_LOOP_CMD, word, OKAY, f"LOOP_CMD {word:#x}")
        status = await self.env.regs.poll(base + lm.REG_LOOP_CMD_STATUS, lm.STATUS_BUSY, 0,
                                          20_000, 20)
        assert status == lm.STATUS_DONE, f"LOOP_CMD {word:#x}: LOOP_CMD_STATUS {status:#x}"
        return status

    async def check_loop_window(self):
        base = lm.LOOP_WINDOW
        chan = self.cfg["num_channels"] - 1
        prm = self.random_params()
        words = lm.staging_words(prm)
        for off, word in words.items():
            await self.expect_write(base + off, word, OKAY, f"staging {off:#x}")
        await self.loop_command(lm.cmd_word(lm.CMD_WRITE, chan, sorted(lm.GROUP_FIELDS)))
        for off in words:
            await self.expect_write(base + off, self.rng.getrandbits(32), OKAY, "overwrite")
        await self.loop_command(lm.cmd_word(lm.CMD_READ, chan))
        for off, word in words.items():
            got = await self.expect_read(base + off, OKAY, f"staging {off:#x}")
            want = word & lm.STAGING_MASKS.get(off, 0xFFFF_FFFF)
            assert got == want, f"loop staging {off:#05x} after READ of channel {chan}: " \
                f"{got:#x}, WRITE stored {want:#x}"
        self.report(f"loop window: WRITE then READ of channel {chan} returned every group")
