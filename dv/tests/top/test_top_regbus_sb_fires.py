"""The register-bus scoreboard fires (acg_top): each of its checks is shown to catch a planted
difference between its copy of the register description and the block: a constant field with
another value (ID), a readable bit declared reserved (IRQ_ENABLE bit 0), a register removed from
the map (CFG0 then reads OKAY at an "unmapped" offset), a writable register declared read-only
(IRQ_ENABLE: its OKAY write must be flagged), and a configuration field whose recorded value is
wrong (IRQ_ENABLE written, the record changed). Every check must report its difference; the test
then clears them so that the scoreboard's own end-of-test check passes."""

import dataclasses

import pyuvm

from env.regs import regmap as rm
from env.regs.regs_test_base import RegsTestBase


@pyuvm.test()
class TopRegBusSbFiresTest(RegsTestBase):
    WATCHDOG_CYCLES = 500_000

    async def run_body(self):
        sb = self.env.reg_sb
        regs = self.env.regs
        cases = []

        async def expect(what, action):
            before = len(sb.errors)
            await action()
            got = sb.errors[before:]
            assert got, f"scoreboard did not fire on {what}"
            cases.append(f"{what}: {got[0]}")

        # A constant with another value.
        reg = sb.regs[rm.ID]
        sb.regs[rm.ID] = dataclasses.replace(reg, fields=tuple(
            dataclasses.replace(f, reset=f.reset ^ 1) for f in reg.fields))
        await expect("constant", lambda: regs.read(rm.ID))
        sb.regs[rm.ID] = reg
        # A readable bit declared reserved: IRQ_ENABLE without its field fe_error.
        reg = sb.regs[rm.IRQ_ENABLE]
        await regs.write(rm.IRQ_ENABLE, 1)
        sb.regs[rm.IRQ_ENABLE] = dataclasses.replace(
            reg, fields=tuple(f for f in reg.fields if f.name != "fe_error"))
        await expect("reserved bit", lambda: regs.read(rm.IRQ_ENABLE))
        sb.regs[rm.IRQ_ENABLE] = reg
        # A register removed from the map.
        reg = sb.regs.pop(rm.CFG0)
        await expect("unmapped offset", lambda: regs.read(rm.CFG0))
        sb.regs[rm.CFG0] = reg
        # A writable register declared read-only.
        reg = sb.regs[rm.IRQ_ENABLE]
        sb.regs[rm.IRQ_ENABLE] = dataclasses.replace(reg, fields=tuple(
            dataclasses.replace(f, sw="r") for f in reg.fields))
        await expect("write to read-only", lambda: regs.write(rm.IRQ_ENABLE, 0))
        sb.regs[rm.IRQ_ENABLE] = reg
        # A configuration field recorded with another value.
        await regs.write(rm.IRQ_ENABLE, 1)
        known, value = sb.shadow[rm.IRQ_ENABLE]
        assert known & 1 and value & 1, "IRQ_ENABLE.fe_error not recorded as written"
        sb.shadow[rm.IRQ_ENABLE] = (known, value ^ 1)
        await expect("configuration field", lambda: regs.read(rm.IRQ_ENABLE))
        sb.shadow[rm.IRQ_ENABLE] = (known, value)
        for text in cases:
            self.logger.info(f"scoreboard fired as planted: {text}")
        sb.errors.clear()
