"""acg_top against the register description rtl/regs/acg_regs.rdl (its generated map,
dv/ral/acg_regs_map.py, of this configuration), every register it lists:

* after reset: every register answers OKAY; every field with a reset value reads it, reserved
  bits and write-only fields read 0 (fields without one are learnt on this read and must then
  stay constant: nothing in the block runs);
* a register with no software-writable field answers a write with SLVERR and keeps its value;
* writable registers (commands excepted): ones into every bit (reserved bits, W1C fields, the
  stored fields other than those the walk keeps 0) read back as the stored fields only, W1C
  fields reading 0 with nothing pending; then distinct random values into every stored field of
  every register, all read back after all were written (two registers sharing an address, or
  a field decoded at another address, show here);
* a partial or empty strobe on every register and a misaligned address in every region
  answer SLVERR, unmapped offsets of every region and regions the description does not list
  answer SLVERR with read data 0 to reads and writes; after them every register still reads
  its expected value.

With +rdl_fault=<path>.<field> the test flips that field's documented reset value in its copy
of the map (the description then disagrees with the RTL) and must fail on it.
"""

from __future__ import annotations

import dataclasses

import cocotb
import pyuvm

from env.regs.regs_bus import OKAY, SLVERR
from env.regs.regs_test_base import RegsTestBase
from ral import rdl_map

PARTIAL_STROBES = (0x0, 0x1, 0x2, 0x3, 0x4, 0x6, 0x7, 0x8, 0x9, 0xC, 0xE)


def plusarg(name: str) -> str | None:
    value = cocotb.plusargs.get(name)
    return None if value is None else str(value)


def with_reset_fault(regs: list[rdl_map.Reg], spec: str) -> list[rdl_map.Reg]:
    """The map with the reset value of field spec ("<register path>.<field>") inverted."""
    path, name = spec.rsplit(".", 1)
    out = []
    hit = False
    for reg in regs:
        if reg.path == path:
            fields = []
            for f in reg.fields:
                if f.name == name:
                    assert f.reset is not None, f"{spec} has no reset value to change"
                    f = dataclasses.replace(f, reset=f.reset ^ ((1 << f.width) - 1))
                    hit = True
                fields.append(f)
            reg = dataclasses.replace(reg, fields=tuple(fields))
        out.append(reg)
    assert hit, f"no field {spec} in the map"
    return out


@pyuvm.test()
class TopRegsRdlTest(RegsTestBase):
    """Every register of the description: reset values, access types, refusals."""

    WATCHDOG_CYCLES = 8_000_000
    SOFT = True

    async def run_body(self):
        regs = rdl_map.regs(self.cfg_name)
        fault = plusarg("rdl_fault")
        if fault:
            regs = with_reset_fault(regs, fault)
            self.report(f"map changed: reset value of {fault} inverted")
        self.regs = regs
        self.expected: dict[int, int] = {}
        await self.check_reset()
        await self.check_read_only()
        await self.check_ones()
        await self.check_distinct()
        await self.check_strobes()
        await self.check_unmapped()
        await self.check_all_expected("at the end")
        self.report(f"{len(regs)} registers of the description walked, "
                    f"{self.env.regs.accesses} accesses")

    # ---- Steps ---------------------------------------------------------------------------------
    async def check_reset(self):
        for reg in self.regs:
            got = await self.expect_read(reg.addr, OKAY, f"reset: {reg.path}")
            want = reg.reset_value
            known = reg.reset_mask | (rdl_map.MASK32 & ~reg.read_mask)
            if (got ^ want) & known:
                self.fail(f"reset: {reg.path} ({reg.addr:#07x}) reads {got:#010x}, the "
                          f"description gives {want:#010x} in the bits {known:#010x}")
            self.expected[reg.addr] = (got & ~known) | (want & known)
        self.report(f"{len(self.regs)} registers read after reset")

    async def check_read_only(self):
        count = 0
        for reg in self.regs:
            if reg.writable:
                continue
            await self.expect_write(reg.addr, self.rng.getrandbits(32), SLVERR,
                                    f"write to read-only {reg.path}")
            await self.check_reg(reg, f"after a write to read-only {reg.path}")
            count += 1
        self.report(f"{count} read-only registers refused a write")

    def walkable(self):
        return [r for r in self.regs if r.writable and not r.command]

    def written(self, reg: rdl_map.Reg, value: int) -> None:
        """Expected value after an accepted whole-word write: stored fields take the value,
        W1C fields read 0 (nothing pending), other readable bits keep theirs."""
        keep = reg.hw_mask & ~reg.w1c_mask
        old = self.expected[reg.addr]
        self.expected[reg.addr] = (value & reg.stored_mask) | (old & keep)

    def walk_value(self, reg: rdl_map.Reg, stored: int) -> int:
        """A word with stored in the walkable fields, ones in the reserved bits and W1C fields,
        0 in the fields the walk keeps 0."""
        zero = reg.mask(lambda f: f.walk_zero)
        reserved = rdl_map.MASK32 & ~reg.mask(lambda f: True)
        return (stored & reg.walk_mask) | reserved | (reg.w1c_mask & ~zero)

    async def check_ones(self):
        regs = self.walkable()
        for reg in regs:
            value = self.walk_value(reg, rdl_map.MASK32)
            await self.expect_write(reg.addr, value, OKAY, f"ones into {reg.path}")
            self.written(reg, value)
            await self.check_reg(reg, f"ones written into {reg.path}")
        self.report(f"{len(regs)} writable registers written with ones and read back")

    async def check_distinct(self):
        regs = self.walkable()
        seen = set()
        for reg in regs:
            for _ in range(64):
                stored = self.rng.getrandbits(32) & reg.walk_mask
                if stored not in seen:
                    break
            seen.add(stored)
            value = self.walk_value(reg, stored)
            await self.expect_write(reg.addr, value, OKAY, f"write {reg.path}")
            self.written(reg, value)
        await self.check_all_expected("every writable register written with a distinct value")
        self.report(f"{len(regs)} registers written with distinct values and read back")

    async def check_strobes(self):
        for reg in self.regs:
            strb = self.rng.choice(PARTIAL_STROBES)
            await self.expect_raw_write(reg.addr, self.rng.getrandbits(32), strb, SLVERR,
                                        f"partial strobe on {reg.path}")
        for base in rdl_map.regions(self.regs):
            reg = next(r for r in self.regs if r.addr & ~0xFFF == base)
            for off in (1, 2, 3):
                await self.expect_raw_read(reg.addr + off, SLVERR, f"misaligned {reg.path}")
                await self.expect_raw_write(reg.addr + off, self.rng.getrandbits(32), 0xF,
                                            SLVERR, f"misaligned write {reg.path}")
        await self.check_all_expected("after the partial and misaligned accesses")
        self.report(f"{len(self.regs)} partial-strobe writes refused")

    async def check_unmapped(self):
        probes = rdl_map.unmapped_probes(self.regs, self.rng)
        for addr in probes:
            await self.expect_read(addr, SLVERR, f"unmapped {addr:#07x}")
            await self.expect_write(addr, self.rng.getrandbits(32), SLVERR, f"unmapped {addr:#07x}")
        self.report(f"{len(probes)} unmapped addresses answered SLVERR")

    # ---- Checks --------------------------------------------------------------------------------
    async def check_reg(self, reg: rdl_map.Reg, when: str) -> None:
        got = await self.expect_read(reg.addr, OKAY, f"{when}: {reg.path}")
        want = self.expected[reg.addr]
        if reg.volatile:
            # A free-running counter: its reserved bits only.
            keep = rdl_map.MASK32 & ~reg.read_mask
            got, want = got & keep, want & keep
        if got != want:
            self.fail(f"{when}: {reg.path} ({reg.addr:#07x}) reads {got:#010x}, expected "
                      f"{want:#010x} (differing bits {got ^ want:#010x})")

    async def check_all_expected(self, when: str) -> None:
        for reg in self.regs:
            await self.check_reg(reg, when)
