"""Scoreboard of the register bus at acg_top: every access the AXI4-Lite monitor observes,
checked against the register description (rtl/regs/acg_regs.rdl through ral.rdl_map) of the
configuration, whoever made it:

* a write with a partial or empty strobe, and a misaligned access, answer SLVERR;
* in a region the description lists, an offset it does not map answers SLVERR (a read with
  data 0), and so does a write to a register without a software-writable field;
* an OKAY read has 0 in every reserved bit and write-only field, the configuration's constant
  in every constant field, and in every configuration field (software-written, never changed
  by the hardware) the value the last OKAY write gave it (its reset value after a reset; unknown
  after a reset of a domain that the description does not say resets it, until written).

Differences are collected and fail the test in the check phase. Regions the description does
not list (a unit not yet described) are not checked."""

from __future__ import annotations

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge
from cocotbext.axi import AxiResp

from ral import rdl_map

OKAY = int(AxiResp.OKAY)
SLVERR = int(AxiResp.SLVERR)
MASK32 = 0xFFFFFFFF


class RegBusScoreboard(pyuvm.uvm_subscriber):
    """ConfigDB: "dut", "tb_cfg" (its name selects the configuration's map)."""

    MAX_ERRORS = 20

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        cfg_name = cdb.get(self, "", "tb_cfg").name
        self.regs = {r.addr: r for r in rdl_map.regs(cfg_name)}
        self.regions = set(rdl_map.regions(list(self.regs.values())))
        self.shadow: dict[int, tuple[int, int]] = {}  # addr -> (known mask, value)
        self.checked = 0
        self.errors: list[str] = []
        self._reset_shadow()

    def _reset_shadow(self) -> None:
        """Every configuration field at its reset value."""
        for addr, reg in self.regs.items():
            mask = reg.mask(lambda f: f.config and f.reset is not None)
            self.shadow[addr] = (mask, reg.reset_value & mask)

    async def run_phase(self):
        # The register file and the windows are reset by the core reset (register page); a
        # bus or port reset alone leaves them, but forgetting is the safe reading there.
        cocotb.start_soon(self._on_reset(self.dut.rst_core_ni, self._reset_shadow))
        cocotb.start_soon(self._on_reset(self.dut.rst_bus_ni, self._forget))

    async def _on_reset(self, signal, action) -> None:
        while True:
            await FallingEdge(signal)
            action()

    def _forget(self) -> None:
        self.shadow = {addr: (0, 0) for addr in self.regs}

    def fail(self, text: str) -> None:
        if len(self.errors) < self.MAX_ERRORS:
            self.logger.error(text)
        self.errors.append(text)

    def write(self, item) -> None:
        """An access from the monitor (AxilItem with its answer)."""
        self.checked += 1
        addr = item.addr & ~3
        kind = "write" if item.write else "read"
        if item.resp is None:
            return
        if item.addr & 3 or (item.write and item.strb != 0xF):
            if item.resp != SLVERR:
                self.fail(f"{kind} {item.addr:#07x} strobe {item.strb:#x}: answered "
                          f"{item.resp}, a misaligned or partial access must be SLVERR")
            return
        if (addr & ~0xFFF) not in self.regions:
            return
        reg = self.regs.get(addr)
        if reg is None:
            if item.resp != SLVERR or (not item.write and item.rdata):
                self.fail(f"{kind} {addr:#07x}: answered {item.resp} data {item.rdata:#x}; "
                          f"the description maps no register there (SLVERR, data 0)")
            return
        if item.write:
            self._write(reg, item)
        else:
            self._read(reg, item)

    def _write(self, reg, item) -> None:
        if item.resp != OKAY:
            return
        if not reg.writable:
            self.fail(f"write {reg.path} ({reg.addr:#07x}) answered OKAY; it has no "
                      "software-writable field (SLVERR)")
            return
        mask = reg.mask(lambda f: f.config)
        known, value = self.shadow[reg.addr]
        self.shadow[reg.addr] = (known | mask, (value & ~mask) | (item.data & mask))

    def _read(self, reg, item) -> None:
        if item.resp != OKAY:
            return
        data = item.rdata
        reserved = MASK32 & ~reg.read_mask
        if data & reserved:
            self.fail(f"read {reg.path} ({reg.addr:#07x}) = {data:#010x}: bits "
                      f"{data & reserved:#010x} are reserved or write-only (read 0)")
        const = reg.mask(lambda f: f.constant and f.reset is not None)
        if (data ^ reg.reset_value) & const:
            self.fail(f"read {reg.path} ({reg.addr:#07x}) = {data:#010x}: constant fields "
                      f"{const:#010x} are {reg.reset_value & const:#010x}")
        known, value = self.shadow[reg.addr]
        if (data ^ value) & known:
            self.fail(f"read {reg.path} ({reg.addr:#07x}) = {data:#010x}: configuration "
                      f"fields {known:#010x} hold {value:#010x} (last written or reset)")

    def report_phase(self):
        self.logger.info(f"register bus: {self.checked} accesses checked against the register "
                         f"description, {len(self.errors)} differences")

    def check_phase(self):
        assert not self.errors, f"register bus: {len(self.errors)} differences from the " \
            f"register description, first: {self.errors[0]}"
