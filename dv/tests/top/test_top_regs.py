"""acg_top registers over AXI4-Lite: identification and configuration registers against the
configuration, reset values, read-back of RW registers, and the refusals of doc/registers.rst
(partial strobe, unmapped offset, an instance beyond this configuration, a write to RO), none of
which may change a register."""

import pyuvm

from env.regs import regmap as rm
from env.top.top_test_base import TopTestBase


@pyuvm.test()
class TopRegsTest(TopTestBase):
    """Register map smoke test of both configurations."""

    WATCHDOG_CYCLES = 400_000

    async def run_body(self):
        regs = self.env.regs
        await self.check_identification()
        assert await regs.read(rm.VERSION) == rm.VERSION_VALUE
        ports, bands = self.cfg["num_ports"], self.cfg["num_bands"]
        # Reset values.
        for p in range(ports):
            assert await regs.read(rm.fe_reg(p, rm.FE_CFG)) == rm.FE_CFG_RESET
            assert await regs.read(rm.fe_reg(p, rm.FE_STATUS)) == 0
        for b in range(bands):
            assert await regs.read(rm.band_reg(b, rm.BAND_CTRL)) == 0
            assert await regs.read(rm.band_reg(b, rm.BAND_STATUS)) == 0
        assert await regs.read(rm.IRQ_ENABLE) == 0
        assert await regs.read(rm.IRQ_STATUS) == 0
        # RW read-back, every port's FE_CFG with a distinct legal value.
        written = {}
        for p in range(ports):
            value = rm.fe_cfg(fmt=int(self.cfg["port_sample_bits"] == 4 and p % 2),
                              decim=(p + 2) % 7, shift=(5 + p) % 16, blank_thr=p + 1,
                              blank_win=17 * (p + 1), hist_win=p)
            await regs.write(rm.fe_reg(p, rm.FE_CFG), value)
            written[p] = value
        await regs.write(rm.IRQ_ENABLE, 0x0101_071F)
        for p, value in written.items():
            got = await regs.read(rm.fe_reg(p, rm.FE_CFG))
            assert got == value, f"FE_CFG[{p}] reads {got:#x}, wrote {value:#x}"
        assert await regs.read(rm.IRQ_ENABLE) == 0x0101_071F
        # Refusals: SLVERR and nothing changes.
        await regs.write_bytes(rm.fe_reg(0, rm.FE_CFG), b"\x00", expect_error=True)
        await regs.write_bytes(rm.fe_reg(0, rm.FE_CFG) + 2, b"\x00\x00", expect_error=True)
        await regs.write(rm.ID, 0, expect_error=True)
        await regs.write(0x0F000, 1, expect_error=True)
        await regs.read(0x0F000, expect_error=True)
        if ports < 4:
            await regs.write(rm.fe_reg(ports, rm.FE_CFG), 0x80, expect_error=True)
            await regs.read(rm.fe_reg(ports, rm.FE_CFG), expect_error=True)
        if bands < 2:
            await regs.write(rm.band_reg(bands, rm.BAND_CTRL), 1, expect_error=True)
        assert await regs.read(rm.ID) == rm.ID_VALUE
        assert await regs.read(rm.fe_reg(0, rm.FE_CFG)) == written[0]
